// Tower calibration, pile-up estimate and event saturation flag.

module zvj_calib
  import zvj_pkg::*;
#(
    parameter int N_ETA = zvj_pkg::N_ETA,
    parameter int N_PHI = zvj_pkg::N_PHI
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // RAW COLUMN STREAM
    input  col_info_t                  i_col_info,
    input  raw_tower_t  [   N_PHI-1:0] i_col_tower,
    input  thresholds_t [EV_DEPTH-1:0] i_snap,
    // TABLE PORT
    input  table_req_t                 i_table,
    output logic        [        31:0] o_table_rdata,
    // CALIBRATED COLUMN STREAM
    output col_info_t                  o_col_info,
    output tower_t      [   N_PHI-1:0] o_col_tower,
    output col_info_t                  o_rho_info,
    output logic        [   RHO_W-1:0] o_rho,
    // EVENT SATURATION
    output logic                       o_event_sat_valid,
    output logic                       o_event_sat,
    output tag_t                       o_event_sat_tag
);

  // WIDTHS
  localparam int GAIN_W = 12;
  localparam int GAIN_FRAC = 10;
  localparam int RAW_W = 9;
  localparam int PROD_W = RAW_W + GAIN_W;
  localparam int SCALED_W = PROD_W - GAIN_FRAC;
  localparam int ETA_INDEX_W = (N_ETA > 1) ? $clog2(N_ETA) : 1;
  localparam logic [PROD_W-1:0] ROUND = PROD_W'(1) << (GAIN_FRAC - 1);
  localparam logic [RAW_W-1:0] CAL_MAX = RAW_W'(RAW_MAX);
  localparam logic [SCALED_W-1:0] SCALED_MAX = SCALED_W'(RAW_MAX);

  // STAGE 1, TABLE READ AND MASK
  logic       [ETA_INDEX_W-1:0] eta_index;
  logic       [     GAIN_W-1:0] gain_em;
  logic       [     GAIN_W-1:0] gain_had;
  logic       [      N_PHI-1:0] col_mask;
  col_info_t                    info1_r;
  logic       [     GAIN_W-1:0] gain_em1_r;
  logic       [     GAIN_W-1:0] gain_had1_r;
  raw_tower_t [      N_PHI-1:0] raw1_nxt;
  raw_tower_t [      N_PHI-1:0] raw1_r;

  assign eta_index = i_col_info.eta[ETA_INDEX_W-1:0];

  zvj_calib_table #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_table      (i_table),
      .o_table_rdata(o_table_rdata),
      .i_eta_index  (eta_index),
      .o_gain_em    (gain_em),
      .o_gain_had   (gain_had),
      .o_mask       (col_mask)
  );

  // A dead tower is zeroed before the gain, so it leaves with em, had, et,
  // fg and sat all clear without further gating.
  always_comb begin
    for (int phi = 0; phi < N_PHI; phi++) begin
      raw1_nxt[phi].dead = i_col_tower[phi].dead || col_mask[phi];
      raw1_nxt[phi].em   = raw1_nxt[phi].dead ? '0 : i_col_tower[phi].em;
      raw1_nxt[phi].had  = raw1_nxt[phi].dead ? '0 : i_col_tower[phi].had;
      raw1_nxt[phi].fg   = raw1_nxt[phi].dead ? '0 : i_col_tower[phi].fg;
    end
  end

  always_ff @(posedge i_clk) begin
    raw1_r      <= raw1_nxt;
    gain_em1_r  <= gain_em;
    gain_had1_r <= gain_had;
  end

  // STAGE 2, GAIN
  col_info_t                           info2_r;
  logic      [N_PHI-1:0][SCALED_W-1:0] scaled_em2_r;
  logic      [N_PHI-1:0][SCALED_W-1:0] scaled_had2_r;
  logic      [N_PHI-1:0]               full_em2_r;  // raw value at 511
  logic      [N_PHI-1:0]               full_had2_r;
  logic      [N_PHI-1:0][         3:0] fg2_r;
  logic      [N_PHI-1:0]               dead2_r;

  always_ff @(posedge i_clk) begin
    for (int phi = 0; phi < N_PHI; phi++) begin
      scaled_em2_r[phi] <= SCALED_W'((PROD_W'(raw1_r[phi].em) * PROD_W'(gain_em1_r) + ROUND)
                                     >> GAIN_FRAC);
      scaled_had2_r[phi] <= SCALED_W'((PROD_W'(raw1_r[phi].had) * PROD_W'(gain_had1_r) + ROUND)
                                      >> GAIN_FRAC);
      full_em2_r[phi] <= raw1_r[phi].em == CAL_MAX;
      full_had2_r[phi] <= raw1_r[phi].had == CAL_MAX;
      fg2_r[phi] <= raw1_r[phi].fg;
      dead2_r[phi] <= raw1_r[phi].dead;
    end
  end

  // STAGE 3, CLAMP AND TOWER ET
  col_info_t             info3_r;
  logic      [N_PHI-1:0] em_top;  // clamped or already at 511
  logic      [N_PHI-1:0] had_top;
  tower_t    [N_PHI-1:0] tower3_nxt;
  tower_t    [N_PHI-1:0] tower3_r;

  always_comb begin
    for (int phi = 0; phi < N_PHI; phi++) begin
      em_top[phi] = full_em2_r[phi] || scaled_em2_r[phi] >= SCALED_MAX;
      had_top[phi] = full_had2_r[phi] || scaled_had2_r[phi] >= SCALED_MAX;

      tower3_nxt[phi].em = em_top[phi] ? CAL_MAX : scaled_em2_r[phi][RAW_W-1:0];
      tower3_nxt[phi].had = had_top[phi] ? CAL_MAX : scaled_had2_r[phi][RAW_W-1:0];
      tower3_nxt[phi].et = TET_W'(tower3_nxt[phi].em) + TET_W'(tower3_nxt[phi].had);
      tower3_nxt[phi].sat = em_top[phi] || had_top[phi];
      tower3_nxt[phi].fg = fg2_r[phi];
      tower3_nxt[phi].dead = dead2_r[phi];
    end
  end

  always_ff @(posedge i_clk) tower3_r <= tower3_nxt;

  // COLUMN INFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info1_r <= '0;
      info2_r <= '0;
      info3_r <= '0;
    end else begin
      info1_r <= i_col_info;
      info2_r <= info1_r;
      info3_r <= info2_r;
    end
  end

  assign o_col_info  = info3_r;
  assign o_col_tower = tower3_r;

  // PILE-UP ESTIMATE
  zvj_calib_rho #(
      .N_PHI(N_PHI)
  ) u_rho (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_col_info (info3_r),
      .i_col_tower(tower3_r),
      .i_snap     (i_snap),
      .o_rho_info (o_rho_info),
      .o_rho      (o_rho)
  );

  // EVENT SATURATION
  logic column_sat;
  logic column_sat_r;
  logic sat_valid_r;
  logic sat_first_r;
  logic sat_last_r;
  tag_t sat_tag_r;
  logic event_sat_nxt;
  logic event_sat_acc_r;
  logic event_sat_valid_r;
  logic event_sat_r;
  tag_t event_sat_tag_r;

  always_comb begin
    column_sat = 1'b0;
    for (int phi = 0; phi < N_PHI; phi++) column_sat = column_sat || tower3_r[phi].sat;
  end

  assign event_sat_nxt = (sat_first_r ? 1'b0 : event_sat_acc_r) || column_sat_r;

  // The accumulator restarts on the first column and the result leaves
  // through its own register, so the next event can start while the pulse of
  // the previous one is still in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_sat_r      <= 1'b0;
      sat_valid_r       <= 1'b0;
      sat_first_r       <= 1'b0;
      sat_last_r        <= 1'b0;
      sat_tag_r         <= '0;
      event_sat_acc_r   <= 1'b0;
      event_sat_valid_r <= 1'b0;
      event_sat_r       <= 1'b0;
      event_sat_tag_r   <= '0;
    end else begin
      column_sat_r      <= column_sat;
      sat_valid_r       <= info3_r.valid;
      sat_first_r       <= info3_r.first;
      sat_last_r        <= info3_r.last;
      sat_tag_r         <= info3_r.tag;
      event_sat_valid_r <= sat_valid_r && sat_last_r;

      if (sat_valid_r) event_sat_acc_r <= event_sat_nxt;

      if (sat_valid_r && sat_last_r) begin
        event_sat_r     <= event_sat_nxt;
        event_sat_tag_r <= sat_tag_r;
      end
    end
  end

  assign o_event_sat_valid = event_sat_valid_r;
  assign o_event_sat       = event_sat_r;
  assign o_event_sat_tag   = event_sat_tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int CHECK_DEPTH = CAL_LAT + RHO_LAT + SAT_LAT;

  int cycles_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycles_live <= 0;
    else if (cycles_live < CHECK_DEPTH) cycles_live <= cycles_live + 1;
  end

  // The formatter splits $past arguments over several lines, so the
  // properties are kept out of its reach.
  // verilog_format: off
  a_col_delay : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycles_live >= CAL_LAT |-> o_col_info.valid == $past(i_col_info.valid, CAL_LAT));

  a_col_fields : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycles_live >= CAL_LAT && o_col_info.valid
      |-> o_col_info.eta == $past(i_col_info.eta, CAL_LAT)
          && o_col_info.tag == $past(i_col_info.tag, CAL_LAT)
          && o_col_info.first == $past(i_col_info.first, CAL_LAT)
          && o_col_info.last == $past(i_col_info.last, CAL_LAT));

  a_rho_delay : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycles_live >= RHO_LAT
      |-> o_rho_info.valid == $past(o_col_info.valid, RHO_LAT)
          && (!o_rho_info.valid || o_rho_info == $past(o_col_info, RHO_LAT)));

  a_sat_pulse : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycles_live >= SAT_LAT
      |-> o_event_sat_valid == $past(o_col_info.valid && o_col_info.last, SAT_LAT));

  a_sat_tag : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycles_live >= SAT_LAT && o_event_sat_valid
      |-> o_event_sat_tag == $past(o_col_info.tag, SAT_LAT));
  // verilog_format: on

  logic [N_PHI-1:0] dead_not_clear;

  always_comb begin
    for (int phi = 0; phi < N_PHI; phi++) begin
      dead_not_clear[phi] = o_col_tower[phi].dead
          && {o_col_tower[phi].sat, o_col_tower[phi].fg, o_col_tower[phi].et,
              o_col_tower[phi].had, o_col_tower[phi].em} != '0;
    end
  end

  a_dead_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_info.valid |-> dead_not_clear == '0);
`endif

endmodule
