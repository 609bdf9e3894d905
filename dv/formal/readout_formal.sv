// Reference model of the L1A match around zvj_readout, with one tracked L1A.

module readout_formal
  import zvj_pkg::*;
#(
    parameter int SLOTS          = 128,
    parameter int EVENTS         = 12,
    parameter int EXPIRY         = 8448,
    parameter int REFUSED        = 8,
    parameter int START_BOUND    = 24,    // cycles an owed record may wait for its first word
    parameter int BUSY_REACTION  = 16,    // cycles upstream may still send L1As after o_busy
    parameter bit CONTROL_CHECKS = 1'b1,
    parameter bit CONTENT_CHECKS = 1'b1,
    parameter bit SPARSE_DATA    = 1'b0,  // frame data zero outside the header and the picked word
    parameter int BX_IDS         = 4096,  // BX IDs used by the formal run
    parameter bit INVARIANTS     = 1'b1,
    parameter bit REACTION_CHECK = 1'b1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_frame_valid,
    input  logic         i_frame_first,
    input  logic         i_frame_last,
    input  logic [255:0] i_frame_data,
    input  logic [  4:0] i_word_pick,       // record word compared in full, taken at the first beat
    input  logic         i_l1a_valid,
    input  logic [ 11:0] i_l1a_bx,
    input  logic         i_track,           // follow this L1A
    input  logic         i_daq_tready,
    input  logic [  3:0] i_busy_threshold,
    output logic         o_daq_tvalid,
    output logic [ 63:0] o_daq_tdata,
    output logic         o_daq_tlast
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int AGE_W = $clog2(EXPIRY + 2);
  localparam int FILL_W = $clog2(EVENTS + 1);
  localparam int WORDS = 21;
  localparam int L1A_GAP = 11;
  localparam int FRAME_GAP = N_SLOT - FRAME_BEATS;  // idle cycles between frames
  localparam int WAIT_W = $clog2(START_BOUND + 2);
  localparam int RUN_W = $clog2(BUSY_REACTION + 1);
  // L1As that upstream may still send once o_busy has risen, three cycles
  // after the L1A that took the entry
  localparam int REACTION_ENTRIES = (BUSY_REACTION + 2) / L1A_GAP;
  localparam logic [7:0] RECORD_MARKER = 8'h5A;
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(EVENTS);
  localparam logic [AGE_W-1:0] AGE_GONE = AGE_W'(EXPIRY + 1);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(BUSY_REACTION);

  // TRACKED L1A STATES
  localparam logic [1:0] TRACK_IDLE = 2'd0;
  localparam logic [1:0] TRACK_ASKED = 2'd1;  // L1A seen, decision pending
  localparam logic [1:0] TRACK_OWED = 2'd2;  // matched, record not yet sent

  // COUNT PULSES
  localparam int INC_RECEIVED = 0;
  localparam int INC_MATCHED = 1;
  localparam int INC_UNMATCHED = 2;
  localparam int INC_DUPLICATE = 3;
  localparam int INC_TOO_OLD = 4;
  localparam int INC_OVERFLOW = 5;
  localparam int INC_SENT = 6;
  localparam int INC_BUSY = 7;

  typedef struct packed {
    logic [47:0] header;
    logic [11:0] count;
    logic [4:0]  pick;
    logic [63:0] word;    // the picked word
  } record_t;

  // DESIGN
  logic       busy;
  logic [7:0] count_inc;
  logic       derand_overflow;

  zvj_readout #(
      .SLOTS  (SLOTS),
      .EVENTS (EVENTS),
      .EXPIRY (EXPIRY),
      .REFUSED(REFUSED)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_frame_valid    (i_frame_valid),
      .i_frame_first    (i_frame_first),
      .i_frame_last     (i_frame_last),
      .i_frame_data     (i_frame_data),
      .i_l1a_valid      (i_l1a_valid),
      .i_l1a_bx         (i_l1a_bx),
      .o_daq_tvalid     (o_daq_tvalid),
      .i_daq_tready     (i_daq_tready),
      .o_daq_tdata      (o_daq_tdata),
      .o_daq_tlast      (o_daq_tlast),
      .o_busy           (busy),
      .i_busy_threshold (i_busy_threshold),
      .o_count_inc      (count_inc),
      .o_derand_overflow(derand_overflow)
  );

  // INPUT TRACKING
  logic       in_frame_r;
  logic [2:0] beat_r;
  logic [7:0] frame_idle_r;
  logic [7:0] l1a_idle_r;
  logic [2:0] beat_now;

  assign beat_now = i_frame_first ? 3'd0 : beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r   <= 1'b0;
      beat_r       <= '0;
      frame_idle_r <= '1;
      l1a_idle_r   <= '1;
    end else begin
      if (i_frame_valid) begin
        in_frame_r   <= !i_frame_last;
        beat_r       <= beat_now + 3'd1;
        frame_idle_r <= '0;
      end else if (frame_idle_r != '1) begin
        frame_idle_r <= frame_idle_r + 1'b1;
      end
      if (i_l1a_valid) begin
        l1a_idle_r <= '0;
      end else if (l1a_idle_r != '1) begin
        l1a_idle_r <= l1a_idle_r + 1'b1;
      end
    end
  end

  // FRAME CAPTURE
  logic [47:0] header_r;
  logic        split_r;
  logic [ 4:0] pick_r;
  logic [ 4:0] pick_now;
  logic [ 4:0] pick_index;
  logic [63:0] picked_r;
  logic [63:0] picked_now;

  assign pick_now   = i_frame_first ? i_word_pick : pick_r;
  assign pick_index = pick_now - 5'd1;

  always_comb begin
    picked_now = picked_r;
    if (i_frame_valid && {2'b00, beat_now} == pick_index >> 2) begin
      picked_now = i_frame_data[pick_index[1:0]*64+:64];
    end
  end

  // With SPARSE_DATA every record word is known, and a word routed to the
  // wrong place shows up as a nonzero word where zero is due.
  logic [255:0] data_kept;

  always_comb begin
    data_kept = '0;
    if (beat_now == 3'd0) data_kept[47:0] = '1;
    if ({2'b00, beat_now} == pick_index >> 2) data_kept[pick_index[1:0]*64+:64] = '1;
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_valid && i_frame_first) begin
      header_r <= i_frame_data[47:0];
      split_r  <= i_frame_data[40+FLAG_BX_SPLIT];
      pick_r   <= i_word_pick;
    end
    picked_r <= picked_now;
  end

  // SLOT MODEL
  // Frame n goes to slot n modulo SLOTS. A slot is matchable from the cycle
  // after its last beat until EXPIRY cycles after that beat, unless a later
  // frame of the same BX ID has ended or its slot is being rewritten.
  logic    [SLOT_W-1:0]            write_slot_r;
  logic    [ SLOTS-1:0]            valid_r;
  logic    [ SLOTS-1:0]            accepted_r;
  logic    [ SLOTS-1:0][     11:0] bx_r;
  logic    [ SLOTS-1:0][AGE_W-1:0] age_r;  // cycles since the last beat, held at EXPIRY + 1
  record_t [ SLOTS-1:0]            slot_record_r;

  // L1A LOOKUP, in the L1A cycle
  logic    [ SLOTS-1:0]            hit;
  logic    [SLOT_W-1:0]            hit_slot;
  logic                            hit_refused;
  logic                            hit_expired;  // only a slot past its age holds the BX ID

  always_comb begin
    hit         = '0;
    hit_slot    = '0;
    hit_expired = 1'b0;
    for (int index = 0; index < SLOTS; index++) begin
      if (valid_r[index] && bx_r[index] == i_l1a_bx && age_r[index] != AGE_GONE) begin
        hit[index] = 1'b1;
        hit_slot   = hit_slot | SLOT_W'(index);
      end
      if (valid_r[index] && bx_r[index] == i_l1a_bx && age_r[index] == AGE_GONE) begin
        hit_expired = 1'b1;
      end
    end
    hit_refused = SLOT_W'(hit_slot - write_slot_r) < SLOT_W'(REFUSED);
  end

  // L1A DECISION, two cycles later
  logic              ask_r;
  logic              decide_r;
  logic [ SLOTS-1:0] ask_hit_r;
  logic [ SLOTS-1:0] decide_hit_r;
  logic              ask_refused_r;
  logic              decide_refused_r;
  logic [SLOT_W-1:0] ask_slot_r;
  logic [SLOT_W-1:0] decide_slot_r;
  logic [      11:0] l1a_count_r;
  logic [FILL_W-1:0] occupied_r;
  logic [FILL_W-1:0] occupied_nxt;
  logic              record_done;
  logic              derand_full;
  logic              decide_any;
  logic              decide_accepted;
  logic              model_matched;
  logic              model_unmatched;
  logic              model_duplicate;
  logic              model_too_old;
  logic              model_overflow;
  logic              model_busy;

  assign record_done = o_daq_tvalid && i_daq_tready && o_daq_tlast;
  assign derand_full = occupied_r == FILL_FULL && !record_done;
  assign decide_any = decide_hit_r != '0;
  assign decide_accepted = (decide_hit_r & accepted_r) != '0;

  assign model_unmatched = decide_r && !decide_any;
  assign model_too_old = decide_r && decide_any && decide_refused_r;
  assign model_duplicate = decide_r && decide_any && !decide_refused_r && decide_accepted;
  assign model_overflow  = decide_r && decide_any && !decide_refused_r && !decide_accepted && derand_full;
  assign model_matched   = decide_r && decide_any && !decide_refused_r && !decide_accepted && !derand_full;

  assign occupied_nxt = occupied_r + FILL_W'(model_matched) - FILL_W'(record_done);
  assign model_busy = EVENTS - int'(occupied_nxt) <= int'(i_busy_threshold);

  always_ff @(posedge i_clk) begin
    ask_hit_r        <= hit;
    ask_refused_r    <= hit_refused;
    ask_slot_r       <= hit_slot;
    decide_hit_r     <= ask_hit_r;
    decide_refused_r <= ask_refused_r;
    decide_slot_r    <= ask_slot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
      valid_r      <= '0;
      accepted_r   <= '0;
      ask_r        <= 1'b0;
      decide_r     <= 1'b0;
      l1a_count_r  <= '0;
    end else begin
      ask_r    <= i_l1a_valid;
      decide_r <= ask_r;
      if (i_l1a_valid) l1a_count_r <= l1a_count_r + 12'd1;
      if (model_matched) accepted_r <= accepted_r | decide_hit_r;
      if (i_frame_valid && i_frame_first) begin
        valid_r[write_slot_r]    <= 1'b0;
        accepted_r[write_slot_r] <= 1'b0;
      end
      if (i_frame_valid && i_frame_last) begin
        for (int index = 0; index < SLOTS; index++) begin
          if (bx_r[index] == header_r[11:0]) valid_r[index] <= 1'b0;
        end
        valid_r[write_slot_r] <= !split_r;
        write_slot_r <= write_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < SLOTS; index++) begin
      if (age_r[index] != AGE_GONE) age_r[index] <= age_r[index] + 1'b1;
    end
    if (i_frame_valid && i_frame_last) begin
      bx_r[write_slot_r] <= header_r[11:0];
      age_r[write_slot_r] <= AGE_W'(1);
      slot_record_r[write_slot_r] <= '{
          header: header_r,
          count: '0,
          pick: pick_r,
          word: picked_now
      };
    end
  end

  // TRACKED L1A
  // The tracked record is the one with ahead_r records before it, so every
  // record that leaves earlier moves it one place up.
  logic    [       1:0] track_r;
  logic    [FILL_W-1:0] ahead_r;
  record_t              track_record_r;
  record_t              pushed;
  logic                 track_now;  // the record on the stream is the tracked one
  logic    [       4:0] word_r;

  always_comb begin
    pushed       = slot_record_r[decide_slot_r];
    pushed.count = l1a_count_r;
  end

  assign track_now = track_r == TRACK_OWED && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= TRACK_IDLE;
      ahead_r <= '0;
    end else begin
      case (track_r)
        TRACK_IDLE: if (i_l1a_valid && i_track) track_r <= TRACK_ASKED;
        TRACK_ASKED:
        if (decide_r) begin
          track_r <= model_matched ? TRACK_OWED : TRACK_IDLE;
          ahead_r <= occupied_r - FILL_W'(record_done);
        end
        default:
        if (record_done) begin
          if (ahead_r == '0) track_r <= TRACK_IDLE;
          else ahead_r <= ahead_r - 1'b1;
        end
      endcase
    end
  end

  logic [SLOT_W-1:0] track_slot_r;
  logic [       7:0] track_entry_r;  // derandomizer entry the design gave it

  always_ff @(posedge i_clk) begin
    if (track_r == TRACK_ASKED && decide_r) begin
      track_record_r <= pushed;
      track_slot_r   <= decide_slot_r;
      track_entry_r  <= 8'(u_dut.alloc_entry_r);
    end
  end

  // STREAM AND STATUS
  logic [WAIT_W-1:0] wait_r;
  logic              waiting;
  logic              stalled_r;
  logic [      63:0] tdata_r;
  logic              tlast_r;
  logic [      63:0] word0;
  logic [       7:0] inc_r;
  logic              busy_r;
  logic [ RUN_W-1:0] busy_run_r;  // cycles o_busy has been high, up to BUSY_REACTION
  logic              honoured_r;  // upstream has respected o_busy since reset

  assign waiting = occupied_r != '0 && word_r == '0 && !o_daq_tvalid;
  assign word0 = {
    RECORD_MARKER,
    track_record_r.header[47:40],
    track_record_r.count,
    track_record_r.header[11:0],
    track_record_r.header[39:16]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r <= '0;
      word_r     <= '0;
      wait_r     <= '0;
      stalled_r  <= 1'b0;
      inc_r      <= '0;
      busy_r     <= 1'b0;
      busy_run_r <= '0;
      honoured_r <= 1'b1;
    end else begin
      occupied_r <= occupied_nxt;
      if (o_daq_tvalid && i_daq_tready) word_r <= o_daq_tlast ? '0 : word_r + 5'd1;
      wait_r               <= !waiting ? '0 : (wait_r == WAIT_MAX) ? wait_r : wait_r + 1'b1;
      stalled_r            <= o_daq_tvalid && !i_daq_tready;

      inc_r[INC_RECEIVED]  <= ask_r;
      inc_r[INC_MATCHED]   <= model_matched;
      inc_r[INC_UNMATCHED] <= model_unmatched;
      inc_r[INC_DUPLICATE] <= model_duplicate;
      inc_r[INC_TOO_OLD]   <= model_too_old;
      inc_r[INC_OVERFLOW]  <= model_overflow;
      inc_r[INC_SENT]      <= record_done;
      inc_r[INC_BUSY]      <= model_busy;
      busy_r               <= model_busy;

      busy_run_r           <= !busy ? '0 : (busy_run_r == RUN_MAX) ? busy_run_r : busy_run_r + 1'b1;
      if ((i_l1a_valid && busy_run_r == RUN_MAX) || int'(i_busy_threshold) < REACTION_ENTRIES) begin
        honoured_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tdata_r <= o_daq_tdata;
    tlast_r <= o_daq_tlast;
  end

  // DELAYED SLOT MODEL
  // The design takes frame beats one cycle later, so its slot table follows
  // this copy. The induction compares the two.
  localparam int DUT_TIME_W = $clog2(EXPIRY) + 1;

  logic    [SLOT_W-1:0]                 write_slot_d_r;
  logic    [ SLOTS-1:0]                 valid_d_r;
  logic    [ SLOTS-1:0][          11:0] bx_d_r;
  logic    [ SLOTS-1:0][     AGE_W-1:0] age_d_r;
  logic    [ SLOTS-1:0][DUT_TIME_W-1:0] time_left;
  logic    [ SLOTS-1:0][DUT_TIME_W-1:0] time_due;

  logic    [ SLOTS-1:0]                 filled_r;  // slot holds a whole frame
  logic    [ SLOTS-1:0]                 filled_d_r;
  record_t [ SLOTS-1:0]                 slot_record_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_d_r <= '0;
      valid_d_r      <= '0;
      filled_r       <= '0;
      filled_d_r     <= '0;
    end else begin
      write_slot_d_r <= write_slot_r;
      valid_d_r      <= valid_r;
      if (i_frame_valid && i_frame_first) filled_r[write_slot_r] <= 1'b0;
      if (i_frame_valid && i_frame_last) filled_r[write_slot_r] <= 1'b1;
      filled_d_r <= filled_r;
    end
    bx_d_r          <= bx_r;
    age_d_r         <= age_r;
    slot_record_d_r <= slot_record_r;
  end

  // Frame row as stored, for sparse frames
  function automatic logic [255:0] sparse_row(record_t record, int row);
    logic [255:0] data = '0;
    int           pick_row = (int'(record.pick) - 1) / 4;
    int           pick_lane = (int'(record.pick) - 1) % 4;
    if (row == 0) data[47:0] = record.header;
    if (row == pick_row) data[pick_lane*64+:64] = record.word;
    return data;
  endfunction

  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      time_left[index] = u_dut.u_match.expire_at_r[index] - u_dut.u_match.now_r;
      time_due[index]  = DUT_TIME_W'(EXPIRY) - DUT_TIME_W'(age_d_r[index]);
    end
  end

  // CHECK TERMS
  // Each term is one expression, so the formal run and the SVA run read the
  // same rule.
  logic input_legal;
  logic hold_ok;
  logic data_hold_ok;
  logic last_ok;
  logic whole_ok;
  logic owned_ok;
  logic start_ok;
  logic count_ok;
  logic busy_ok;
  logic reaction_ok;
  logic track_ok;
  logic word0_ok;
  logic picked_ok;
  logic sparse_ok;

  assign input_legal = (!i_frame_first || i_frame_valid) && (!i_frame_last || i_frame_valid) &&
      (!i_frame_valid || i_frame_first || in_frame_r) && (!i_frame_first || !in_frame_r) &&
      (!in_frame_r || i_frame_valid) && (!i_frame_first || frame_idle_r >= 8'(FRAME_GAP)) &&
      (!i_frame_valid || i_frame_last == (beat_now == 3'(FRAME_BEATS - 1))) &&
      (!i_frame_first || (i_word_pick >= 5'd1 && i_word_pick < 5'(WORDS))) &&
      (!i_l1a_valid || l1a_idle_r >= 8'(L1A_GAP - 1)) &&
      (!SPARSE_DATA || !i_frame_valid || (i_frame_data & ~data_kept) == '0);

  // Stream rules and outcome counts
  assign hold_ok = !stalled_r || (o_daq_tvalid && o_daq_tlast == tlast_r);
  assign data_hold_ok = !stalled_r || o_daq_tdata == tdata_r;
  assign last_ok = !o_daq_tvalid || o_daq_tlast == (word_r == 5'(WORDS - 1));
  assign whole_ok = word_r == '0 || o_daq_tvalid;
  assign owned_ok = !o_daq_tvalid || occupied_r != '0;
  assign start_ok = wait_r <= WAIT_W'(START_BOUND);
  assign count_ok = count_inc[INC_SENT:0] == inc_r[INC_SENT:0] &&
      derand_overflow == inc_r[INC_OVERFLOW];
  assign busy_ok = busy == busy_r && count_inc[INC_BUSY] == inc_r[INC_BUSY];
  assign reaction_ok = !(honoured_r && model_overflow);

  // Tracking invariant, the tracked record is still owed
  assign track_ok = track_r != TRACK_OWED || ahead_r < occupied_r;

  // Invariants of the tracking logic and of the design against it, which
  // the induction needs
  logic model_ok;
  logic slots_ok;
  logic pipe_ok;
  logic stream_ok;
  logic entries_ok;
  logic honour_ok;
  logic content_ok;
  int track_entry;  // the tracked entry as placed in the derandomizer queue
  int popped;  // rows of the current record taken by the streamer
  int track_base;  // row buffer place of the tracked record's first row, less its popped rows
  logic same_record;
  record_t partial;  // the frame being sent, as far as it has come
  logic beats_ok;
  int in_flight;  // entries between their last ring read and their last derandomizer write
  int streaming;  // entries with every row read, record not yet sent
  int loaded;  // words of the current record loaded into the output register
  int buffered;  // rows read and not yet taken by the streamer

  always_comb begin
    model_ok = track_r != 2'd3 && (track_r != TRACK_ASKED || ask_r || decide_r) &&
        (!ask_r || l1a_idle_r == '0) && (!decide_r || l1a_idle_r == 8'd1) &&
        occupied_r <= FILL_FULL && busy_run_r <= RUN_MAX && word_r < 5'(WORDS) &&
        beat_r <= 3'd5 && in_frame_r == (beat_r >= 3'd1 && beat_r <= 3'd4) &&
        (!in_frame_r || frame_idle_r == '0) && (beat_r != '0 || frame_idle_r == '1);
    // The pairwise check is left out of the large simulation builds for run time.
    for (int index = 0; index < SLOTS && SLOTS <= 16; index++) begin
      for (int other = 0; other < SLOTS; other++) begin
        if (other != index && valid_r[index] && valid_r[other] && bx_r[index] == bx_r[other]) begin
          model_ok = 1'b0;
        end
      end
    end

    slots_ok = u_dut.u_match.write_slot_r == write_slot_d_r;
    for (int index = 0; index < SLOTS; index++) begin
      if (u_dut.u_match.valid_r[index] != (valid_d_r[index] && age_d_r[index] != AGE_GONE)) begin
        slots_ok = 1'b0;
      end
      if (u_dut.u_match.valid_r[index] &&
          (u_dut.u_match.tag_r[index] != bx_d_r[index] || time_left[index] != time_due[index])) begin
        slots_ok = 1'b0;
      end
      if (u_dut.u_match.window_r[index] !=
          (SLOT_W'(SLOT_W'(index) - u_dut.u_match.write_slot_r) < SLOT_W'(REFUSED))) begin
        slots_ok = 1'b0;
      end
      if (u_dut.u_match.accepted_r[index] != accepted_r[index] &&
          !(u_dut.beat_first_r && SLOT_W'(index) == write_slot_r)) begin
        slots_ok = 1'b0;
      end
    end

    pipe_ok = u_dut.u_match.l1a_valid_r == ask_r && u_dut.u_match.decide_r == decide_r &&
        (!decide_r || (u_dut.u_match.hit_r == decide_hit_r &&
                       (u_dut.u_match.hit_old_r != '0) == (decide_any && decide_refused_r)));

    in_flight = int'(u_dut.copy_read_valid_r && u_dut.copy_read_last_r) +
        int'(u_dut.copy_write_valid_r && u_dut.copy_write_last_r);
    streaming = int'(occupied_r) - int'(u_dut.copy_todo_r) - in_flight - int'(u_dut.ready_r);
    loaded = !o_daq_tvalid ? 0 : (u_dut.u_stream.word_r == '0) ? WORDS : int'(u_dut.u_stream.word_r);
    buffered = int'(u_dut.u_stream.u_rows.fill_r) + int'(u_dut.row_valid_r);
    entries_ok = u_dut.copy_row_r <= 3'd4 && u_dut.read_row_r <= 3'd4 && u_dut.beat_row_r <= 3'd4 &&
        u_dut.u_stream.word_r < 5'(WORDS) && streaming >= 0 && streaming <= 2 &&
        buffered == streaming * FRAME_BEATS + int'(u_dut.read_row_r) - (loaded == 0 ? 0 : (loaded - 1) / 4) &&
        (u_dut.read_row_r == '0 || u_dut.ready_r != '0) &&
        (u_dut.copy_row_r == '0 || u_dut.copy_todo_r != '0) &&
        (!u_dut.copy_write_valid_r || u_dut.copy_write_last_r || u_dut.copy_todo_r != '0 || in_flight != 0) &&
        (!o_daq_tvalid || streaming != 0 || u_dut.ready_r != '0);

    // With one L1A allowed after o_busy rises, o_busy has been high for long
    // enough whenever the derandomizer is one entry short of full or full.
    honour_ok = REACTION_ENTRIES != 1 || !honoured_r ||
        ((int'(occupied_r) < EVENTS - 1 || busy_r) &&
         (int'(occupied_r) != EVENTS - 1 || l1a_idle_r < 8'd2 ||
          int'(busy_run_r) >= (BUSY_REACTION < int'(l1a_idle_r) - 2 ? BUSY_REACTION : int'(l1a_idle_r) - 2)) &&
         (int'(occupied_r) != EVENTS || l1a_idle_r < 8'd2 ||
          int'(busy_run_r) >= (BUSY_REACTION < int'(l1a_idle_r) + 9 ? BUSY_REACTION : int'(l1a_idle_r) + 9)));

    // Contents along the way of the tracked record, for sparse frames
    popped = loaded == 0 ? 0 : (loaded - 1) / 4;
    track_entry = ((int'(u_dut.alloc_entry_r) - int'(occupied_r) + int'(ahead_r)) % EVENTS + EVENTS) % EVENTS;
    track_base = ahead_r == '0 ? -popped : FRAME_BEATS - popped;
    same_record = filled_d_r[track_slot_r] &&
        slot_record_d_r[track_slot_r].header == track_record_r.header &&
        slot_record_d_r[track_slot_r].pick == track_record_r.pick &&
        slot_record_d_r[track_slot_r].word == track_record_r.word;
    partial = '{header: header_r, count: '0, pick: pick_r, word: picked_r};
    content_ok = !SPARSE_DATA ||
        (int'(u_dut.copy_entry_r) == ((int'(u_dut.alloc_entry_r) - int'(u_dut.copy_todo_r)) % EVENTS + EVENTS) % EVENTS &&
         int'(u_dut.read_entry_r) == ((int'(u_dut.copy_entry_r) - in_flight - int'(u_dut.ready_r)) % EVENTS + EVENTS) % EVENTS &&
         u_dut.u_match.l1a_count_r == l1a_count_r - 12'(ask_r));
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int row = 0; row < FRAME_BEATS; row++) begin
        if (SPARSE_DATA && filled_d_r[slot] && u_dut.u_ring.mem[row*SLOTS+slot] != sparse_row(
                slot_record_d_r[slot], row
            )) begin
          content_ok = 1'b0;
        end
      end
    end
    // Frame beats on their way into the ring
    beats_ok = u_dut.beat_valid_r == (frame_idle_r == '0) &&
        u_dut.beat_first_r == (frame_idle_r == '0 && beat_r == 3'd1) &&
        u_dut.beat_last_r == (frame_idle_r == '0 && beat_r == 3'd5) &&
        (frame_idle_r != '0 || u_dut.beat_row_r == beat_r - 3'd1) &&
        (beat_r == '0 || u_dut.beat_first_r ||
         (u_dut.u_match.header_bx_r == header_r[11:0] && u_dut.u_match.header_split_r == split_r));
    for (int index = 0; index < SLOTS; index++) begin
      if (ask_r && ask_hit_r[index] != (u_dut.u_match.valid_r[index] &&
                                        u_dut.u_match.tag_r[index] == u_dut.u_match.l1a_bx_r)) begin
        beats_ok = 1'b0;
      end
    end
    if (SPARSE_DATA && frame_idle_r == '0) begin
      if (u_dut.beat_data_r != sparse_row(partial, int'(beat_r) - 1)) content_ok = 1'b0;
      for (int row = 0; row < FRAME_BEATS; row++) begin
        if (row < int'(beat_r) - 1 &&
            u_dut.u_ring.mem[row*SLOTS+int'(write_slot_d_r)] != sparse_row(
                partial, row
            )) begin
          content_ok = 1'b0;
        end
      end
    end
    if (SPARSE_DATA && track_r == TRACK_OWED) begin
      if (track_entry != int'(track_entry_r) ||
          u_dut.entry_slot_r[track_entry] != track_slot_r ||
          u_dut.entry_count_r[track_entry] != track_record_r.count) begin
        content_ok = 1'b0;
      end
      // Copy not yet complete: the slot still holds the frame
      if (int'(ahead_r) >= streaming + int'(u_dut.ready_r) && !same_record) content_ok = 1'b0;
      // Copy complete: the derandomizer holds it
      if (int'(ahead_r) < streaming + int'(u_dut.ready_r)) begin
        for (int row = 0; row < FRAME_BEATS; row++) begin
          if (u_dut.u_derand.mem[track_entry*FRAME_BEATS+row] != sparse_row(
                  track_record_r, row
              )) begin
            content_ok = 1'b0;
          end
        end
      end
      // Rows in the row buffer
      if (int'(ahead_r) < streaming || (int'(ahead_r) == streaming && ahead_r == '0)) begin
        for (int place = 0; place < 4; place++) begin
          if (place < int'(u_dut.u_stream.u_rows.fill_r) && place - track_base >= 0 &&
              place - track_base < FRAME_BEATS &&
              u_dut.u_stream.u_rows.entry_r[(int'(u_dut.u_stream.u_rows.head_r) + place) % 4] !=
              {track_record_r.count, sparse_row(
                  track_record_r, place - track_base
              )}) begin
            content_ok = 1'b0;
          end
        end
      end
    end

    stream_ok = u_dut.occupied_r == occupied_r &&
        (o_daq_tvalid ? u_dut.u_stream.word_r == (word_r == 5'(WORDS - 1) ? '0 : word_r + 5'd1) :
                        u_dut.u_stream.word_r == word_r);
  end

  // Tracked record contents
  assign word0_ok = !track_now || !o_daq_tvalid || word_r != '0 || o_daq_tdata == word0;
  assign picked_ok = !track_now || !o_daq_tvalid || word_r != track_record_r.pick ||
      o_daq_tdata == track_record_r.word;
  assign sparse_ok = !SPARSE_DATA || !track_now || !o_daq_tvalid || word_r == '0 ||
      word_r == track_record_r.pick ||
      o_daq_tdata == (word_r == 5'd1 ? {16'd0, track_record_r.header} : 64'd0);

  // FORMAL
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    assume (i_rst_n == !init_r);
    if (i_rst_n) assume (input_legal);
    assume (int'(i_l1a_bx) < BX_IDS);
    assume (!i_frame_first || int'(i_frame_data[11:0]) < BX_IDS);
  end

  always_comb begin
    if (i_rst_n) begin
      assert (track_ok);
    end
    if (i_rst_n && INVARIANTS) begin
      assert (model_ok);
      assert (slots_ok);
      assert (pipe_ok);
      assert (stream_ok);
      assert (entries_ok);
    end
    if (i_rst_n && INVARIANTS && REACTION_CHECK) begin
      assert (honour_ok);
    end
    if (i_rst_n && INVARIANTS && CONTENT_CHECKS) begin
      assert (content_ok);
    end
    if (i_rst_n && INVARIANTS) begin
      assert (beats_ok);
    end
    if (i_rst_n && CONTROL_CHECKS) begin
      assert (hold_ok);
      assert (last_ok);
      assert (whole_ok);
      assert (owned_ok);
      assert (start_ok);
      assert (count_ok);
      assert (busy_ok);
    end
    if (i_rst_n && REACTION_CHECK) begin
      assert (reaction_ok);
    end
    if (i_rst_n && CONTENT_CHECKS) begin
      assert (data_hold_ok);
      assert (word0_ok);
      assert (picked_ok);
      assert (sparse_ok);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      cover (track_now && record_done);
      cover (model_overflow);
      cover (model_duplicate);
      cover (model_too_old);
      cover (i_l1a_valid && hit == '0 && hit_expired);
      cover (track_now && record_done && occupied_r == FILL_FULL);
    end
  end
`endif

endmodule
