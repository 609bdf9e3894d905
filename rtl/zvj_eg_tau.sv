// e/gamma and tau cluster finder over 3 x 3 cores with 7 x 7 and 9 x 9 isolation.

module zvj_eg_tau
  import zvj_pkg::*;
#(
    // The grid parameters shadow the package names on purpose, as in every unit.
    /* verilator lint_off VARHIDDEN */
    parameter int N_ETA = zvj_pkg::N_ETA,
    parameter int N_PHI = zvj_pkg::N_PHI
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  col_info_t                                  i_col_info,
    input  tower_t      [      N_PHI-1:0]              i_col_tower,
    input  thresholds_t [   EV_DEPTH-1:0]              i_snap,
    input  col_info_t                                  i_sum9_info,
    input  logic        [      N_PHI-1:0][ SUM9_W-1:0] i_sum9_et,
    input  logic        [      N_PHI-1:0][NSAT9_W-1:0] i_sum9_nsat,
    input  table_req_t                                 i_table,
    output logic        [      ISO_W-1:0]              o_table_rdata,
    output col_info_t                                  o_cand_info,
    output logic        [N_CLU_LANES-1:0]              o_eg_valid,
    output cluster_t    [N_CLU_LANES-1:0]              o_eg,
    output logic        [N_CLU_LANES-1:0]              o_tau_valid,
    output cluster_t    [N_CLU_LANES-1:0]              o_tau
);

  localparam int WIN_COLS = 7;
  localparam int CENTRE = WIN_COLS / 2;
  localparam int EM_W = 9;
  localparam int EM3_W = EM_W + 2;
  localparam int ET3_W = TET_W + 2;
  localparam int ET7_W = TET_W + 3;
  localparam int NSAT3_W = 2;
  localparam int NSAT7_W = 3;
  localparam int CORE_ET_W = TET_W + 4;
  localparam int CORE_NSAT_W = 4;

  // PIPELINE STAGES, cycles after the column is on i_col_*
  localparam int STRIP_LAT = 3;  // strip outputs, window age 0
  localparam int CENTRE_LAT = STRIP_LAT + CENTRE;  // window complete, masks in use
  localparam int FOUND_LAT = CENTRE_LAT + 3;  // clusters per phi
  localparam int LANE_LAT = FOUND_LAT + 1;
  localparam int LIMIT_LAT = LANE_LAT + 1;  // table entries read
  localparam int SUM9_LAT = LIMIT_LAT + 1;  // e/gamma iso bit, sum9 at the input

  typedef logic [CLU_ET_W-1:0] clu_et_t;
  typedef logic [ISO_W-1:0] iso_t;

  // COLUMN INFO AND EVENT MASKS
  col_info_t [   CLU_LAT:1] info_pipe;
  logic      [WIN_COLS-1:0] col_mask;

  zvj_win_info #(
      .LAT       (CLU_LAT),
      .WIN_COLS  (WIN_COLS),
      .CENTRE_LAT(CENTRE_LAT)
  ) u_info (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_col_info(i_col_info),
      .o_info    (info_pipe),
      .o_col_mask(col_mask)
  );

  assign o_cand_info = info_pipe[CLU_LAT];

  // THRESHOLDS
  // Registered the cycle before the window needs them, as the masks are.
  logic [ EM_W-1:0] eg_threshold_r;
  logic [TET_W-1:0] tau_threshold_r;

  always_ff @(posedge i_clk) begin
    eg_threshold_r  <= i_snap[info_pipe[CENTRE_LAT-1].tag].eg_seed;
    tau_threshold_r <= i_snap[info_pipe[CENTRE_LAT-1].tag].tau_seed;
  end

  // PHI STRIPS
  logic [N_PHI-1:0][  EM3_W-1:0] strip_em3;
  logic [N_PHI-1:0][  ET3_W-1:0] strip_et3;
  logic [N_PHI-1:0][NSAT3_W-1:0] strip_nsat3;
  logic [N_PHI-1:0][   EM_W-1:0] strip_em_max3;
  logic [N_PHI-1:0][  TET_W-1:0] strip_et_max3;
  logic [N_PHI-1:0][  ET7_W-1:0] strip_et7;
  logic [N_PHI-1:0][NSAT7_W-1:0] strip_nsat7;
  logic [N_PHI-1:0][   EM_W-1:0] strip_em;
  logic [N_PHI-1:0][  TET_W-1:0] strip_et;
  logic [N_PHI-1:0][        1:0] strip_fg;

  zvj_eg_tau_strip #(
      .N_PHI  (N_PHI),
      .EM_W   (EM_W),
      .EM3_W  (EM3_W),
      .ET3_W  (ET3_W),
      .ET7_W  (ET7_W),
      .NSAT3_W(NSAT3_W),
      .NSAT7_W(NSAT7_W)
  ) u_strip (
      .i_clk      (i_clk),
      .i_col_tower(i_col_tower),
      .o_em3      (strip_em3),
      .o_et3      (strip_et3),
      .o_nsat3    (strip_nsat3),
      .o_em_max3  (strip_em_max3),
      .o_et_max3  (strip_et_max3),
      .o_et7      (strip_et7),
      .o_nsat7    (strip_nsat7),
      .o_em       (strip_em),
      .o_et       (strip_et),
      .o_fg       (strip_fg)
  );

  // WINDOW
  logic    [N_PHI-1:0]                  eg_found;
  clu_et_t [N_PHI-1:0]                  eg_et;
  iso_t    [N_PHI-1:0]                  eg_iso;
  logic    [N_PHI-1:0]                  tau_found;
  clu_et_t [N_PHI-1:0]                  tau_et;
  logic    [N_PHI-1:0][  CORE_ET_W-1:0] tau_core_et;
  logic    [N_PHI-1:0][CORE_NSAT_W-1:0] tau_core_nsat;
  logic    [N_PHI-1:0][            1:0] found_fg;

  zvj_eg_tau_window #(
      .N_PHI      (N_PHI),
      .EM_W       (EM_W),
      .EM3_W      (EM3_W),
      .ET3_W      (ET3_W),
      .ET7_W      (ET7_W),
      .NSAT3_W    (NSAT3_W),
      .NSAT7_W    (NSAT7_W),
      .CORE_ET_W  (CORE_ET_W),
      .CORE_NSAT_W(CORE_NSAT_W),
      .WIN_COLS   (WIN_COLS)
  ) u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_em3          (strip_em3),
      .i_et3          (strip_et3),
      .i_nsat3        (strip_nsat3),
      .i_em_max3      (strip_em_max3),
      .i_et_max3      (strip_et_max3),
      .i_et7          (strip_et7),
      .i_nsat7        (strip_nsat7),
      .i_em           (strip_em),
      .i_et           (strip_et),
      .i_fg           (strip_fg),
      .i_col_mask     (col_mask),
      .i_eg_threshold (eg_threshold_r),
      .i_tau_threshold(tau_threshold_r),
      .o_eg_valid     (eg_found),
      .o_eg_et        (eg_et),
      .o_eg_iso       (eg_iso),
      .o_tau_valid    (tau_found),
      .o_tau_et       (tau_et),
      .o_tau_core_et  (tau_core_et),
      .o_tau_core_nsat(tau_core_nsat),
      .o_fg           (found_fg)
  );

  // LANES AND ISOLATION
  zvj_eg_tau_iso #(
      .N_ETA      (N_ETA),
      .N_PHI      (N_PHI),
      .CORE_ET_W  (CORE_ET_W),
      .CORE_NSAT_W(CORE_NSAT_W)
  ) u_iso (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_found_eta    (info_pipe[FOUND_LAT].eta),
      .i_eg_found     (eg_found),
      .i_eg_et        (eg_et),
      .i_eg_iso       (eg_iso),
      .i_tau_found    (tau_found),
      .i_tau_et       (tau_et),
      .i_tau_core_et  (tau_core_et),
      .i_tau_core_nsat(tau_core_nsat),
      .i_found_fg     (found_fg),
      .i_cluster_eta  (info_pipe[SUM9_LAT-1].eta),
      .i_sum9_et      (i_sum9_et),
      .i_sum9_nsat    (i_sum9_nsat),
      .i_table        (i_table),
      .o_table_rdata  (o_table_rdata),
      .o_eg_valid     (o_eg_valid),
      .o_eg           (o_eg),
      .o_tau_valid    (o_tau_valid),
      .o_tau          (o_tau)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (SUM9_LAT == WIN_LAT && SUM9_LAT + 1 == CLU_LAT)
    else $fatal(1, "e/gamma and tau pipeline does not add up to CLU_LAT");
    assert (N_ETA >= WIN_COLS && N_ETA <= 2 ** ETA_W)
    else $fatal(1, "N_ETA out of range");
  end

  // Seed spacing within a column, including the phi seam
  for (genvar p = 0; p < N_PHI; p++) begin : g_phi_check
    a_eg_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(eg_found[p] && eg_found[(p+1)%N_PHI]));

    a_tau_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tau_found[p] && tau_found[(p+1)%N_PHI]));
  end

  // Seed spacing against the previous column of the same event
  logic             found_valid_prev;
  tag_t             found_tag_prev;
  logic [N_PHI-1:0] eg_found_prev;
  logic [N_PHI-1:0] tau_found_prev;
  logic [N_PHI-1:0] eg_reach;
  logic [N_PHI-1:0] tau_reach;
  logic             same_event;

  always_ff @(posedge i_clk) begin
    found_valid_prev <= info_pipe[FOUND_LAT].valid;
    found_tag_prev   <= info_pipe[FOUND_LAT].tag;
    eg_found_prev    <= eg_found;
    tau_found_prev   <= tau_found;
  end

  for (genvar p = 0; p < N_PHI; p++) begin : g_reach
    localparam int BELOW = (p + N_PHI - 1) % N_PHI;
    localparam int ABOVE = (p + 1) % N_PHI;
    assign eg_reach[p]  = eg_found_prev[BELOW] || eg_found_prev[p] || eg_found_prev[ABOVE];
    assign tau_reach[p] = tau_found_prev[BELOW] || tau_found_prev[p] || tau_found_prev[ABOVE];
  end

  assign same_event = info_pipe[FOUND_LAT].valid && found_valid_prev
                    && (found_tag_prev == info_pipe[FOUND_LAT].tag);

  a_eg_column_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    same_event |-> ((eg_found & eg_reach) == '0));

  a_tau_column_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    same_event |-> ((tau_found & tau_reach) == '0));

  a_found_needs_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((eg_found != '0) || (tau_found != '0)) |-> info_pipe[FOUND_LAT].valid);

  // Timing against the input streams
  a_cand_needs_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_eg_valid != '0) || (o_tau_valid != '0)) |-> o_cand_info.valid);

  a_sum9_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sum9_info.valid == info_pipe[WIN_LAT].valid)
      && (!i_sum9_info.valid || i_sum9_info == info_pipe[WIN_LAT]));
`endif

endmodule
