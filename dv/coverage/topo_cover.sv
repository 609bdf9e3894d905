// Test plan cover points of zvj_topo, bound into the correlator for coverage builds.

/* verilator lint_off DECLFILENAME */

// COVERAGE DUMP
// The writer of the zvj coverage build is reused, so the data is written by
// the model's own final() call.
module zvj_topo_cover_dump;

  import "DPI-C" function void zvj_cover_dump_write();

  final zvj_cover_dump_write();

endmodule

// CORRELATOR
module zvj_topo_cover
  import zvj_topo_pkg::*;
#(
    parameter  int N_JETS    = FRAME_JETS,
    parameter  int N_EGS     = FRAME_EGS,
    parameter  int N_TAUS    = FRAME_TAUS,
    parameter  int N_ALGO    = N_ALGO_MAX,
    parameter  int N_ETA     = 64,
    parameter  int N_ENGINES = 35,
    localparam int S         = N_JETS + N_EGS + N_TAUS,
    localparam int GAP_W     = $clog2(SPACING + 1),
    localparam int LEFT_W    = $clog2(FRAME_BEATS)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    // PORTS
    input logic                             i_gt_valid,
    input logic                             i_gt_first,
    input logic                             i_psel,
    input logic                             i_penable,
    input logic                             i_pwrite,
    input logic    [      31:0]             i_pwdata,
    input logic                             i_pready,
    input logic                             i_dec_valid,
    input logic    [N_ALGO-1:0]             i_dec_algo,
    // FRAME RECEIVER
    input logic                             i_open,
    input logic                             i_refused,
    input logic                             i_event,
    input object_t [     S-1:0]             i_objects,
    input logic    [ GAP_W-1:0]             i_gap,            // rx gap_r
    input logic    [LEFT_W-1:0]             i_refused_left,   // rx refused_left_r
    input logic                             i_beat_valid,     // rx input register
    input logic                             i_beat_first,
    input logic                             i_beat_last,
    // REGISTERS
    input algo_t   [N_ALGO-1:0]             i_active,
    input logic                             i_commit_set,
    input logic                             i_take,
    input logic                             i_pending,
    input logic                             i_algo_hit,
    input logic                             i_counter_clear,
    input logic    [       3:0]             i_count_inc,
    input logic                             i_write_en,
    input logic                             i_fixed_hit,
    input logic    [       5:0]             i_fixed_index,
    input logic    [       3:0]             i_sticky_strobe,
    input logic    [       3:0]             i_sticky_set,
    // CORE
    input logic                             i_legs_valid,
    input logic    [     S-1:0][N_ALGO-1:0] i_leg_a,
    input logic    [     S-1:0][N_ALGO-1:0] i_leg_b,
    input logic                             i_first,          // sched markers
    input logic                             i_last,
    input limits_t [N_ALGO-1:0]             i_limits          // compare copy
);

  localparam bit FULL_SIZE = N_JETS == FRAME_JETS && N_EGS == FRAME_EGS && N_TAUS == FRAME_TAUS;
  localparam logic [PHI_W-1:0] PHI_LAST = PHI_W'(N_PHI - 1);
  localparam logic [PHI_W-1:0] PHI_END = PHI_W'(N_PHI);
  localparam logic [ETA_W:0] ETA_END = (ETA_W + 1)'(unsigned'(N_ETA));
  localparam logic [DETA_W-1:0] DETA_LAST = DETA_W'(N_ETA - 1);
  localparam logic [DPHI_W-1:0] DPHI_HALF_TURN = DPHI_W'(N_PHI / 2);
  localparam logic [GAP_W-1:0] BEAT_1 = GAP_W'(1);
  localparam logic [GAP_W-1:0] BEAT_3 = GAP_W'(3);
  localparam logic [GAP_W-1:0] BEAT_LAST = GAP_W'(FRAME_BEATS - 1);
  localparam logic [3:0] SINCE_NEVER = 4'hF;
  localparam int TO_DECISION = DECISION_LAT - OBJ_LAT - 1;  // cycles from F + 6 to the decision
  localparam logic [5:0] WORD_STICKY = 6'h05;  // 0x014

  function automatic logic saturated(object_t object);
    return object.list == LIST_JET ? object.et == '1 : object.et == ET_W'(10'h3FF);
  endfunction

  // EVENT CONTENTS
  // Read with i_event, when the object array first shows the frame.
  logic       all_present;
  logic       single_object;
  logic       list_empty;
  logic       phi_first;
  logic       phi_last;
  logic       equal_lists;
  logic [2:0] eta_range;  // by list
  logic [2:0] phi_range;

  always_comb begin
    int         count;
    logic [2:0] filled;
    count       = 0;
    filled      = '0;
    phi_first   = 1'b0;
    phi_last    = 1'b0;
    equal_lists = 1'b0;
    eta_range   = '0;
    phi_range   = '0;
    for (int s = 0; s < S; s++) begin
      if (i_objects[s].present) begin
        count++;
        filled[int'(i_objects[s].list)] = 1'b1;
        if (i_objects[s].phi == '0) phi_first = 1'b1;
        if (i_objects[s].phi == PHI_LAST) phi_last = 1'b1;
        if ({1'b0, i_objects[s].eta} >= ETA_END) eta_range[int'(i_objects[s].list)] = 1'b1;
        if (i_objects[s].phi >= PHI_END) phi_range[int'(i_objects[s].list)] = 1'b1;
        for (int t = s + 1; t < S; t++) begin
          if (i_objects[t].present && i_objects[t].list != i_objects[s].list
              && i_objects[t].eta == i_objects[s].eta && i_objects[t].phi == i_objects[s].phi)
            equal_lists = 1'b1;
        end
      end
    end
    all_present   = count == S;
    single_object = count == 1;
    list_empty    = filled != '0 && filled != 3'b111;
  end

  // FULL RATE
  logic [3:0] since_event_r;  // cycles since the last event, stops at SINCE_NEVER
  logic       full_r;  // the last event had every slot present

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_event_r <= SINCE_NEVER;
      full_r        <= 1'b0;
    end else if (i_event) begin
      since_event_r <= 4'd1;
      full_r        <= all_present;
    end else if (since_event_r != SINCE_NEVER) begin
      since_event_r <= since_event_r + 4'd1;
    end
  end

  // RANK LIMIT
  // An object that meets every other term of a leg of an enabled algorithm
  // and is cut by a rank limit other than zero.
  function automatic logic rank_cuts(leg_t leg, object_t object);
    logic iso_ok;
    iso_ok = !leg.iso || (object.list != LIST_JET && object.iso);
    return object.present && leg.list == object.list && object.et >= leg.et_min
        && object.eta >= leg.eta_min && object.eta <= leg.eta_max && iso_ok
        && leg.rank != '0 && object.rank >= leg.rank;
  endfunction

  logic rank_cut;

  always_comb begin
    rank_cut = 1'b0;
    for (int a = 0; a < N_ALGO; a++) begin
      for (int s = 0; s < S; s++) begin
        if (i_active[a].enable && rank_cuts(i_active[a].leg_a, i_objects[s])) rank_cut = 1'b1;
        if (i_active[a].enable && rank_cuts(i_active[a].leg_b, i_objects[s])) rank_cut = 1'b1;
      end
    end
  end

  // LEG FLAGS
  logic              saturated_leg;
  logic [N_ALGO-1:0] one_list;  // both legs on one list
  logic [N_ALGO-1:0] one_way;  // some pair meets the legs in one order only
  logic [N_ALGO-1:0] both_ways;

  always_comb begin
    logic [N_ALGO-1:0] enabled;
    for (int a = 0; a < N_ALGO; a++) begin
      enabled[a]  = i_active[a].enable;
      one_list[a] = i_active[a].leg_a.list == i_active[a].leg_b.list;
    end
    saturated_leg = 1'b0;
    one_way       = '0;
    both_ways     = '0;
    for (int s = 0; s < S; s++) begin
      if (saturated(i_objects[s]) && ((i_leg_a[s] | i_leg_b[s]) & enabled) != '0)
        saturated_leg = 1'b1;
      for (int t = s + 1; t < S; t++) begin
        one_way |= (i_leg_a[s] & i_leg_b[t]) ^ (i_leg_a[t] & i_leg_b[s]);
        both_ways |= i_leg_a[s] & i_leg_b[t] & i_leg_a[t] & i_leg_b[s];
      end
    end
  end

  // Algorithms with both legs on one list whose every meeting pair meets the
  // legs in one order only, carried from the flags in F + 6 to the decision
  // in F + 32. Legs on two lists would meet in one order by their lists.
  logic [     N_ALGO-1:0]             one_way_only;
  logic [TO_DECISION-1:0][N_ALGO-1:0] one_way_r;

  assign one_way_only = i_legs_valid ? one_list & one_way & ~both_ways : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      one_way_r <= '0;
    end else begin
      one_way_r[0] <= one_way_only;
      for (int k = 1; k < TO_DECISION; k++) one_way_r[k] <= one_way_r[k-1];
    end
  end

  // PAIR RESULTS
  // Results, their delayed match bits and the hits are read in the slices,
  // and count only in the eleven result cycles of a frame that has not met
  // a reset. The slices have no reset, so outside these cycles they may
  // hold values from before a reset or from power-up.
  pair_t [N_ENGINES-1:0]             pair;
  logic  [N_ENGINES-1:0][N_ALGO-1:0] pair_match;
  logic  [N_ENGINES-1:0][N_ALGO-1:0] pair_hit;

  for (genvar e = 0; e < N_ENGINES; e++) begin : g_engine
    assign pair[e]       = zvj_topo.g_engine[e].u_slice.pair;
    assign pair_match[e] = zvj_topo.g_engine[e].u_slice.match_r[PAIR_LAT-1];
    assign pair_hit[e]   = zvj_topo.g_engine[e].u_slice.hit;
  end

  logic [PAIR_LAT-1:0] first_line_r;  // schedule markers, delayed to the results
  logic [PAIR_LAT-1:0] last_line_r;
  logic                results_r;
  logic                results;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_line_r <= '0;
      last_line_r  <= '0;
      results_r    <= 1'b0;
    end else begin
      first_line_r <= {first_line_r[PAIR_LAT-2:0], i_first};
      last_line_r  <= {last_line_r[PAIR_LAT-2:0], i_last};
      if (last_line_r[PAIR_LAT-1]) results_r <= 1'b0;
      else if (first_line_r[PAIR_LAT-1]) results_r <= 1'b1;
    end
  end

  assign results = first_line_r[PAIR_LAT-1] || results_r;

  logic dphi_half_turn;
  logic deta_last;
  logic [3:0][1:0] at_bound;  // DETA, DPHI, DR2, MASS by minimum and maximum

  // A bound at the end of its field is left out, as open windows have it.
  always_comb begin
    windows_t windows;
    dphi_half_turn = 1'b0;
    deta_last      = 1'b0;
    at_bound       = '0;
    for (int e = 0; e < N_ENGINES; e++) begin
      if (pair_match[e] != '0) begin
        if (pair[e].dphi == DPHI_HALF_TURN) dphi_half_turn = 1'b1;
        if (pair[e].deta == DETA_LAST) deta_last = 1'b1;
      end
      for (int a = 0; a < N_ALGO; a++) begin
        windows = i_limits[a].windows;
        if (pair_hit[e][a]) begin
          if (windows.deta_min != '0 && pair[e].deta == windows.deta_min) at_bound[0][0] = 1'b1;
          if (windows.deta_max != '1 && pair[e].deta == windows.deta_max) at_bound[0][1] = 1'b1;
          if (windows.dphi_min != '0 && pair[e].dphi == windows.dphi_min) at_bound[1][0] = 1'b1;
          if (windows.dphi_max != '1 && pair[e].dphi == windows.dphi_max) at_bound[1][1] = 1'b1;
          if (windows.dr2_min != '0 && pair[e].dr2 == windows.dr2_min) at_bound[2][0] = 1'b1;
          if (windows.dr2_max != '1 && pair[e].dr2 == windows.dr2_max) at_bound[2][1] = 1'b1;
          if (windows.mass_min != '0 && pair[e].mass == windows.mass_min) at_bound[3][0] = 1'b1;
          if (windows.mass_max != '1 && pair[e].mass == windows.mass_max) at_bound[3][1] = 1'b1;
        end
      end
    end
  end

  // FRAME ERRORS
  // The receiver's input register holds beat i_gap of the opened frame.
  logic in_frame;
  logic valid_low;
  logic first_inside;
  logic last_early;
  logic last_missing;

  assign in_frame = i_gap >= BEAT_1 && i_gap <= BEAT_LAST;
  assign valid_low = in_frame && !i_beat_valid;
  assign first_inside = in_frame && i_beat_valid && i_beat_first;
  assign last_early = i_beat_valid && i_beat_last && (i_open || (i_gap >= BEAT_1 && i_gap <= BEAT_3));
  assign last_missing = i_gap == BEAT_LAST && i_beat_valid && !i_beat_last;

  // REGISTER RACES
  logic commit_r;
  logic sticky_write;

  assign sticky_write = i_write_en && i_fixed_hit && i_fixed_index == WORD_STICKY;

  always_ff @(posedge i_clk) begin
    commit_r <= i_commit_set;
  end

  // RESETS
  // up_r starts low, so the power-up reset counts as no reset start.
  logic                   up_r;  // i_rst_n of the cycle before
  logic                   reset_start;
  logic                   after_reset;
  logic [TO_DECISION-1:0] flight_r;  // events of the frames still in the core

  initial up_r = 1'b0;

  always @(posedge i_clk) begin
    up_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= {flight_r[TO_DECISION-2:0], i_event};
    end
  end

  assign reset_start = !i_rst_n && up_r;
  assign after_reset = i_rst_n && !up_r;

  // COVER POINTS
`ifndef SYNTHESIS
  // Event contents
  cp_topo_all_slots_full_rate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      FULL_SIZE && i_event && all_present && full_r && int'(since_event_r) == SPACING);
  cp_topo_phi_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && phi_first && phi_last);
  cp_topo_equal_positions_lists :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && equal_lists);
  cp_topo_list_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && list_empty);
  cp_topo_single_object :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && single_object);
  cp_topo_eta_range_jet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && eta_range[LIST_JET]);
  cp_topo_eta_range_eg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && eta_range[LIST_EG]);
  cp_topo_eta_range_tau :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && eta_range[LIST_TAU]);
  cp_topo_phi_range_jet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && phi_range[LIST_JET]);
  cp_topo_phi_range_eg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && phi_range[LIST_EG]);
  cp_topo_phi_range_tau :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && phi_range[LIST_TAU]);

  // Legs
  cp_topo_rank_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && rank_cut);
  cp_topo_saturated_leg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_legs_valid && saturated_leg);
  cp_topo_asymmetric_fire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && (i_dec_algo & one_way_r[TO_DECISION-1]) != '0);

  // Pair results
  cp_topo_dphi_36 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && dphi_half_turn);
  cp_topo_deta_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && deta_last);
  cp_topo_deta_min_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[0][0]);
  cp_topo_deta_max_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[0][1]);
  cp_topo_dphi_min_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[1][0]);
  cp_topo_dphi_max_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[1][1]);
  cp_topo_dr2_min_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[2][0]);
  cp_topo_dr2_max_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[2][1]);
  cp_topo_mass_min_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[3][0]);
  cp_topo_mass_max_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) results && at_bound[3][1]);

  // Frame errors
  cp_topo_valid_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) valid_low);
  cp_topo_first_inside :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_inside);
  cp_topo_last_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) last_early);
  cp_topo_last_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) last_missing);

  // Refused frames, by the cycles from the last opened first beat
  cp_topo_refused_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 1);
  cp_topo_refused_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 2);
  cp_topo_refused_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 3);
  cp_topo_refused_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 4);
  cp_topo_refused_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 5);
  cp_topo_refused_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 6);
  cp_topo_refused_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 7);
  cp_topo_refused_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 8);
  cp_topo_refused_9 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 9);
  cp_topo_refused_10 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && int'(i_gap) == 10);
  cp_topo_refused_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_open && i_refused_left != '0);

  // Register races
  cp_topo_commit_same_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && commit_r);
  cp_topo_commit_next_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_set && i_open);
  cp_topo_staging_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pready && i_pwrite && i_pending && i_algo_hit);
  cp_topo_clear_meets_increment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_counter_clear && (i_count_inc != '0 || (i_dec_valid && i_dec_algo != '0)));
  cp_topo_sticky_set_meets_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sticky_write && (i_pwdata[3:0] & i_sticky_strobe & i_sticky_set) != '0);

  // Resets, which the points below must see, so they are not disabled by it
  cp_topo_reset_mid_frame :
  cover property (@(posedge i_clk) reset_start && in_frame);
  cp_topo_reset_mid_pipeline :
  cover property (@(posedge i_clk) reset_start && flight_r != '0);
  cp_topo_first_beat_after_reset :
  cover property (@(posedge i_clk) after_reset && i_gt_valid && i_gt_first);
  cp_topo_apb_after_reset :
  cover property (@(posedge i_clk) after_reset && i_psel && i_penable);
`endif

endmodule

// BINDS
bind zvj_topo zvj_topo_cover_dump u_cover_dump ();

bind zvj_topo zvj_topo_cover #(
    .N_JETS   (N_JETS),
    .N_EGS    (N_EGS),
    .N_TAUS   (N_TAUS),
    .N_ALGO   (N_ALGO),
    .N_ETA    (N_ETA),
    .N_ENGINES(N_ENGINES)
) u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_gt_valid     (i_gt_valid),
    .i_gt_first     (i_gt_first),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_pwdata       (i_pwdata),
    .i_pready       (o_pready),
    .i_dec_valid    (o_dec_valid),
    .i_dec_algo     (o_dec_algo),
    .i_open         (open),
    .i_refused      (refused),
    .i_event        (event_valid),
    .i_objects      (objects),
    .i_gap          (u_rx.gap_r),
    .i_refused_left (u_rx.refused_left_r),
    .i_beat_valid   (u_rx.gt_valid_r),
    .i_beat_first   (u_rx.gt_first_r),
    .i_beat_last    (u_rx.gt_last_r),
    .i_active       (active),
    .i_commit_set   (u_regs.commit_set),
    .i_take         (u_regs.take),
    .i_pending      (u_regs.pending_r),
    .i_algo_hit     (u_regs.algo_hit),
    .i_counter_clear(u_regs.counter_clear),
    .i_count_inc    (u_regs.count_inc),
    .i_write_en     (u_regs.write_en),
    .i_fixed_hit    (u_regs.fixed_hit),
    .i_fixed_index  (u_regs.fixed_index),
    .i_sticky_strobe(u_regs.strobe_mask[3:0]),
    .i_sticky_set   (u_regs.sticky_set),
    .i_legs_valid   (legs_valid),
    .i_leg_a        (leg_a),
    .i_leg_b        (leg_b),
    .i_first        (schedule_first),
    .i_last         (schedule_last),
    .i_limits       (limits)
);

/* verilator lint_on DECLFILENAME */
