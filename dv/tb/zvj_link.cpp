#include <algorithm>

#include "zvj_tb.h"

namespace zvj_tb {

// LANE WORDS

uint16_t crc16_word(uint16_t crc, uint32_t word) {
  for (int bit = 23; bit >= 0; --bit) {
    const bool feedback = ((word >> bit) & 1) != ((crc >> 15) & 1);
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

uint32_t header_word(uint32_t bx, uint32_t reserved) {
  return (kHeaderMarker << 16) | ((reserved & 0xF) << 12) | (bx & 0xFFF);
}

// TRAFFIC

static uint32_t idle_word(Rng& rng) {
  uint32_t word = static_cast<uint32_t>(rng()) & 0xFFFFFF;
  if ((word >> 16) == kHeaderMarker) word ^= 0x010000;
  return word;
}

void Traffic::extend(uint64_t cycles) {
  while (length() < cycles) {
    for (int lane = 0; lane < kNPhi; ++lane) {
      valid_.push_back(0);
      data_.push_back(idle_word(rng_));
    }
  }
}

void Traffic::release(uint64_t cycle) {
  if (cycle <= base_) return;
  const uint64_t count = (std::min(cycle, length()) - base_) * kNPhi;
  valid_.erase(valid_.begin(), valid_.begin() + static_cast<std::ptrdiff_t>(count));
  data_.erase(data_.begin(), data_.begin() + static_cast<std::ptrdiff_t>(count));
  base_ += count / kNPhi;
  crossings_.erase(crossings_.begin(), crossings_.lower_bound(base_));
}

std::optional<uint64_t> Traffic::crossing(uint64_t start) const {
  const auto found = crossings_.find(start);
  if (found == crossings_.end()) return std::nullopt;
  return found->second;
}

void Traffic::set(uint64_t cycle, int lane, bool valid, uint32_t data) {
  if (cycle < base_) return;
  extend(cycle + 1);
  valid_[(cycle - base_) * kNPhi + lane] = valid;
  data_[(cycle - base_) * kNPhi + lane] = data & 0xFFFFFF;
}

bool Traffic::valid(uint64_t cycle, int lane) const {
  return cycle >= base_ && cycle < length() && valid_[(cycle - base_) * kNPhi + lane];
}

uint32_t Traffic::data(uint64_t cycle, int lane) const {
  return cycle >= base_ && cycle < length() ? data_[(cycle - base_) * kNPhi + lane] : 0;
}

void Traffic::garbage(uint64_t start, uint64_t cycles, int lane) {
  for (uint64_t cycle = start; cycle < start + cycles; ++cycle) set(cycle, lane, true, idle_word(rng_));
}

uint64_t Traffic::place(const FramePlan& plan, uint64_t start) {
  static const LaneFault kNoFault;
  std::array<uint32_t, kSlots> words{};

  for (int lane = 0; lane < kNPhi; ++lane) {
    const auto found = plan.faults.find(lane);
    const LaneFault& fault = found == plan.faults.end() ? kNoFault : found->second;

    // Frame words
    const uint32_t reserved = plan.random_reserved ? static_cast<uint32_t>(rng_()) : 0;
    words[0] = header_word(fault.bx.value_or(plan.bx ^ fault.bx_flip), reserved);
    if (fault.bad_header_marker) words[0] ^= 0x400000;
    words[0] ^= static_cast<uint32_t>(fault.header_marker_flip) << 16;
    for (int eta = 0; eta < kNEta; ++eta) {
      uint32_t word = plan.towers[lane * kNEta + eta] & 0xFFFFFF;
      if (plan.random_reserved) word |= (static_cast<uint32_t>(rng_()) & 0xF) << 20;
      words[eta + 1] = word;
    }
    uint16_t crc = 0xFFFF;
    for (int slot = 0; slot < kTrailerSlot; ++slot) crc = crc16_word(crc, words[slot]);
    crc ^= fault.crc_flip;
    const uint32_t marker = (fault.bad_trailer_marker ? kTrailerMarker ^ 0x01 : kTrailerMarker) ^ fault.trailer_marker_flip;
    words[kTrailerSlot] = (marker << 16) | crc;

    // Valid pattern
    for (int slot = 0; slot < kSlots; ++slot) {
      bool valid = !fault.silent;
      if (fault.drop_from >= 0 && slot >= fault.drop_from &&
          (fault.drop_count == 0 || slot < fault.drop_from + fault.drop_count))
        valid = false;
      if (slot == fault.drop_again) valid = false;
      const uint64_t cycle = start + slot + fault.delay;
      set(cycle, lane, valid, valid || fault.keep_words ? words[slot] : idle_word(rng_));
    }
  }
  crossings_[start] = plan.crossing;
  placed_end_ = std::max(placed_end_, start + kSlots);
  return start + kSlots;
}

// LINK MODEL

bool LinkModel::step(uint64_t cycle, bool rst_n, const Traffic& traffic, RegModel& regs,
                     LinkEvent& closed) {
  if (!rst_n) {
    reset();
    return false;
  }

  // Frame opening
  if (!open_) {
    if (!regs.enable()) return false;
    int enabled = 0;
    int headers = 0;
    std::array<int, 12> ones{};
    for (int lane = 0; lane < kNPhi; ++lane) {
      if (!regs.lane_enabled(lane)) continue;
      ++enabled;
      const uint32_t word = traffic.data(cycle, lane);
      if (!traffic.valid(cycle, lane) || (word >> 16) != kHeaderMarker) continue;
      ++headers;
      for (int bit = 0; bit < 12; ++bit) ones[bit] += (word >> bit) & 1;
    }
    // Header words with valid low, and valid words with a marker one bit off
    int markers = 0, valids = 0;
    std::array<int, 12> marker_ones{}, valid_ones{};
    for (int lane = 0; lane < kNPhi; ++lane) {
      if (!regs.lane_enabled(lane)) continue;
      const uint32_t word = traffic.data(cycle, lane);
      const uint32_t wrong = (word >> 16) ^ kHeaderMarker;
      const bool marker = wrong == 0;
      const bool valid = traffic.valid(cycle, lane) && !(wrong & (wrong - 1));  // marker at most one bit off
      markers += marker;
      valids += valid;
      for (int bit = 0; bit < 12; ++bit) {
        marker_ones[bit] += marker && ((word >> bit) & 1);
        valid_ones[bit] += valid && ((word >> bit) & 1);
      }
    }
    if (enabled == 0 || 2 * headers <= enabled) {
      if (enabled && 2 * markers > enabled) ++corners_[static_cast<int>(LinkCorner::kNoOpenWithoutValid)];
      if (enabled && 2 * valids > enabled) ++corners_[static_cast<int>(LinkCorner::kNoOpenWrongMarker)];
      return false;
    }

    uint32_t reference = 0, marker_vote = 0, valid_vote = 0;
    for (int bit = 0; bit < 12; ++bit) {
      if (2 * ones[bit] > headers) reference |= 1u << bit;
      if (2 * marker_ones[bit] > markers) marker_vote |= 1u << bit;
      if (2 * valid_ones[bit] > valids) valid_vote |= 1u << bit;
    }
    if (marker_vote != reference) ++corners_[static_cast<int>(LinkCorner::kVoteWithoutValid)];
    if (valid_vote != reference) ++corners_[static_cast<int>(LinkCorner::kVoteWrongMarker)];

    event_ = LinkEvent();
    event_.in.init(kNEta, kNPhi);
    event_.in.bx = static_cast<uint16_t>(reference);
    event_.in.evnum = evnum_;
    event_.in.thr = regs.thresholds();
    event_.open_cycle = cycle;
    event_.crossing = traffic.crossing(cycle);
    crc_.assign(kNPhi, 0xFFFF);
    data_crc_.assign(kNPhi, 0xFFFF);
    tower_valid_.assign(kNPhi, std::vector<uint8_t>(kNEta, 0));
    header_valid_.assign(kNPhi, 0);

    int matching = 0;
    for (int lane = 0; lane < kNPhi; ++lane) {
      zvj::LaneStatus& status = event_.in.lane[lane];
      const uint32_t word = traffic.data(cycle, lane);
      data_crc_[lane] = crc16_word(0xFFFF, word);
      header_valid_[lane] = traffic.valid(cycle, lane);
      if (!regs.lane_enabled(lane)) {
        status.state = zvj::LaneState::kDisabled;
      } else if (traffic.valid(cycle, lane) && (word >> 16) == kHeaderMarker &&
                 (word & 0xFFF) == reference) {
        status.state = zvj::LaneState::kLive;
        crc_[lane] = crc16_word(0xFFFF, word);
        ++matching;
      } else {
        status.state = zvj::LaneState::kHeaderError;
        regs.count_header_error(lane, cycle);
        if ((word >> 16) == kHeaderMarker && (word & 0xFFF) == reference && !traffic.valid(cycle, lane))
          ++corners_[static_cast<int>(LinkCorner::kHeaderWithoutValid)];
        if ((word >> 16) != kHeaderMarker && (word & 0xFFF) == reference && traffic.valid(cycle, lane))
          ++corners_[static_cast<int>(LinkCorner::kBadMarkerMatchingBx)];
        const uint32_t wrong = (word >> 16) ^ kHeaderMarker;
        if (traffic.valid(cycle, lane) && wrong && !(wrong & (wrong - 1))) {
          header_marker_bits_ |= wrong;
          corners_[static_cast<int>(LinkCorner::kHeaderMarkerBits)] = header_marker_bits_ == 0xFF;
        }
      }
    }
    event_.in.bx_split = 2 * matching <= enabled;
    if (2 * matching == enabled) ++corners_[static_cast<int>(LinkCorner::kSplitAtHalf)];
    if (2 * matching == enabled + 2 || 2 * matching == enabled + 1)
      ++corners_[static_cast<int>(LinkCorner::kOneAboveHalf)];

    regs.count_open();
    open_ = true;
    slot_ = 0;
    return false;
  }

  // Tower slots
  ++slot_;
  if (slot_ <= kNEta) {
    const int eta = slot_ - 1;
    for (int lane = 0; lane < kNPhi; ++lane) {
      zvj::LaneStatus& status = event_.in.lane[lane];
      const uint32_t word = traffic.data(cycle, lane);
      event_.in.at(eta, lane) = word;
      data_crc_[lane] = crc16_word(data_crc_[lane], word);
      tower_valid_[lane][eta] = traffic.valid(cycle, lane);
      if (status.state != zvj::LaneState::kLive) continue;
      if (!traffic.valid(cycle, lane)) {
        status.state = zvj::LaneState::kLostValid;
        status.lost_column = eta;
        regs.count_lost_valid(lane, cycle);
      } else {
        crc_[lane] = crc16_word(crc_[lane], word);
      }
    }
    return false;
  }

  // Trailer slot
  note_corners(traffic, cycle);
  for (int lane = 0; lane < kNPhi; ++lane) {
    zvj::LaneStatus& status = event_.in.lane[lane];
    if (status.state != zvj::LaneState::kLive) continue;
    const uint32_t word = traffic.data(cycle, lane);
    if (!traffic.valid(cycle, lane) || (word >> 16) != kTrailerMarker || (word & 0xFFFF) != crc_[lane]) {
      status.state = zvj::LaneState::kTrailerError;
      regs.count_trailer_error(lane, cycle);
    }
  }
  event_.trailer_cycle = cycle;
  closed = event_;
  regs.flag_event(closed);

  // Fault kinds by lane, for the corners of the next event
  previous_ = event_.in.lane;
  previous_evnum_ = evnum_;
  open_ = false;
  evnum_ = (evnum_ + 1) & 0xFFFFFF;
  return true;
}

// LINK CORNERS

const char* link_corner_name(LinkCorner corner) {
  static const char* const kNames[kLinkCorners] = {
      "header word without valid", "bad marker with the reference BX ID", "trailer word without valid",
      "tower words without valid", "header error then lost valid", "valid lost twice",
      "lost valid and a failing trailer", "neighbouring lanes failing differently", "first and last lane failing",
      "a lane failing differently in consecutive events", "no frame from header words without valid",
      "no frame from valid words with a wrong marker", "BX ID vote turned by header words without valid",
      "BX ID vote turned by valid words with a wrong marker", "header marker wrong in each single bit",
      "trailer marker wrong in each single bit", "BX_SPLIT with exactly half the lanes matching",
      "no BX_SPLIT with one lane more than half matching"};
  return kNames[static_cast<int>(corner)];
}

// Called in the trailer slot, before the trailer decides
void LinkModel::note_corners(const Traffic& traffic, uint64_t trailer) {
  const auto count = [this](LinkCorner corner) { ++corners_[static_cast<int>(corner)]; };
  std::vector<int> kind(kNPhi, 0);  // 0 none, 1 header, 2 lost valid, 3 trailer
  for (int lane = 0; lane < kNPhi; ++lane) {
    const zvj::LaneStatus& status = event_.in.lane[lane];
    const uint32_t word = traffic.data(trailer, lane);
    const bool valid = traffic.valid(trailer, lane);
    const std::vector<uint8_t>& towers = tower_valid_[lane];
    int drops = 0;
    bool any_valid = false;
    for (int eta = 0; eta < kNEta; ++eta) {
      any_valid |= towers[eta] != 0;
      if (!towers[eta] && (eta == 0 || towers[eta - 1])) ++drops;
    }

    switch (status.state) {
      case zvj::LaneState::kHeaderError:
        kind[lane] = 1;
        if (header_valid_[lane] && drops > 0 && any_valid) count(LinkCorner::kHeaderThenLost);
        break;
      case zvj::LaneState::kLostValid:
        kind[lane] = 2;
        if (drops > 1) count(LinkCorner::kLostTwice);
        if (!valid || (word >> 16) != kTrailerMarker || (word & 0xFFFF) != data_crc_[lane]) {
          count(LinkCorner::kLostThenTrailer);
        } else {
          // The frame words were on the data throughout, the trailer CRC shows it
          count(LinkCorner::kTowerWithoutValid);
        }
        break;
      case zvj::LaneState::kLive: {
        if (!valid && (word >> 16) == kTrailerMarker && (word & 0xFFFF) == crc_[lane])
          count(LinkCorner::kTrailerWithoutValid);
        const uint32_t wrong = (word >> 16) ^ kTrailerMarker;
        if (valid && wrong && !(wrong & (wrong - 1))) {
          trailer_marker_bits_ |= wrong;
          corners_[static_cast<int>(LinkCorner::kTrailerMarkerBits)] = trailer_marker_bits_ == 0xFF;
        }
        if (!valid || (word >> 16) != kTrailerMarker || (word & 0xFFFF) != crc_[lane]) kind[lane] = 3;
        break;
      }
      default:
        break;
    }
  }

  for (int lane = 0; lane < kNPhi; ++lane) {
    const int next = kind[(lane + 1) % kNPhi];
    if (kind[lane] && next && next != kind[lane]) {
      count(LinkCorner::kNeighbours);
      break;
    }
  }
  if (kind[0] && kind[kNPhi - 1]) count(LinkCorner::kEdgeLanes);
  if (!previous_.empty() && ((previous_evnum_ + 1) & 0xFFFFFF) == evnum_) {
    for (int lane = 0; lane < kNPhi; ++lane) {
      const zvj::LaneState before = previous_[lane].state;
      if (kind[lane] && before != zvj::LaneState::kLive && before != zvj::LaneState::kDisabled) {
        const int before_kind = before == zvj::LaneState::kHeaderError ? 1 : before == zvj::LaneState::kLostValid ? 2 : 3;
        if (before_kind != kind[lane]) {
          count(LinkCorner::kConsecutive);
          break;
        }
      }
    }
  }
}

}  // namespace zvj_tb
