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
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  col_info_t                                                  i_col_info,
    input  tower_t      [       N_PHI-1:0]                             i_col_tower,
    input  thresholds_t [    EV_DEPTH-1:0]                             i_snap,
    input  col_info_t                                                  i_sum9_info,
    input  logic        [       N_PHI-1:0][     SUM9_W-1:0]            i_sum9_et,
    input  logic        [       N_PHI-1:0][    NSAT9_W-1:0]            i_sum9_nsat,
    input  logic        [ISO_ETA_BINS-1:0][ISO_ET_BINS-1:0][ISO_W-1:0] i_eg_iso_lut,
    input  logic        [ISO_ETA_BINS-1:0][ISO_ET_BINS-1:0][ISO_W-1:0] i_tau_iso_lut,
    output col_info_t                                                  o_cand_info,
    output logic        [ N_CLU_LANES-1:0]                             o_eg_valid,
    output cluster_t    [ N_CLU_LANES-1:0]                             o_eg,
    output logic        [ N_CLU_LANES-1:0]                             o_tau_valid,
    output cluster_t    [ N_CLU_LANES-1:0]                             o_tau
);

  localparam int WIN_COLS = 7;
  localparam int CENTRE = WIN_COLS / 2;
  localparam int LANE_PHIS = 2;
  localparam int EM_W = 9;
  localparam int EM3_W = EM_W + 2;
  localparam int ET3_W = TET_W + 2;
  localparam int ET7_W = TET_W + 3;
  localparam int NSAT3_W = 2;
  localparam int NSAT7_W = 3;
  localparam int CORE_ET_W = TET_W + 4;
  localparam int CORE_NSAT_W = 4;
  localparam int ROW_W = $clog2(ISO_ETA_BINS);
  localparam int BIN_W = $clog2(ISO_ET_BINS);
  localparam int BIN_SHIFT = 4;  // ET bins are 16 counts wide
  localparam int ETA_CODES = 2 ** ETA_W;

  // PIPELINE STAGES, cycles after the column is on i_col_*
  localparam int STRIP_LAT = 3;  // strip outputs, window age 0
  localparam int CENTRE_LAT = STRIP_LAT + CENTRE;  // window complete, masks in use
  localparam int FOUND_LAT = CENTRE_LAT + 3;  // clusters per phi
  localparam int LANE_LAT = FOUND_LAT + 1;
  localparam int LIMIT_LAT = LANE_LAT + 1;  // table entries read
  localparam int SUM9_LAT = LIMIT_LAT + 1;  // e/gamma iso bit, sum9 at the input

  typedef logic [CLU_ET_W-1:0] clu_et_t;
  typedef logic [ISO_W-1:0] iso_t;
  typedef logic [ISO_ET_BINS-1:0][ISO_W-1:0] iso_row_t;

  // Eta bin of the isolation tables for every eta code, so no divider is
  // built. Codes past the grid never carry a valid column.
  function automatic logic [ETA_CODES-1:0][ROW_W-1:0] eta_bins();
    logic [ETA_CODES-1:0][ROW_W-1:0] table_bins;
    for (int e = 0; e < ETA_CODES; e++) begin
      if (e < N_ETA) begin
        table_bins[e] = ROW_W'(unsigned'(e * ISO_ETA_BINS / N_ETA));
      end else begin
        table_bins[e] = ROW_W'(unsigned'(ISO_ETA_BINS - 1));
      end
    end
    return table_bins;
  endfunction

  localparam logic [ETA_CODES-1:0][ROW_W-1:0] ETA_BIN = eta_bins();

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

  // ISOLATION TABLE ROWS
  // Every centre of a column shares one eta bin, so one row per table is
  // read per column.
  iso_row_t eg_row_r;
  iso_row_t tau_row_r;

  always_ff @(posedge i_clk) begin
    eg_row_r  <= i_eg_iso_lut[ETA_BIN[info_pipe[FOUND_LAT].eta]];
    tau_row_r <= i_tau_iso_lut[ETA_BIN[info_pipe[FOUND_LAT].eta]];
  end

  // LANE SELECT
  // Seeds of one kind are at least two apart in phi, so a lane sees at most
  // one and an AND-OR mux is enough.
  logic [N_CLU_LANES-1:0] eg_lane_valid_nxt, eg_lane_valid_r;
  logic [N_CLU_LANES-1:0] tau_lane_valid_nxt, tau_lane_valid_r;
  clu_et_t [N_CLU_LANES-1:0] eg_lane_et_nxt, eg_lane_et_r;
  clu_et_t [N_CLU_LANES-1:0] tau_lane_et_nxt, tau_lane_et_r;
  iso_t [N_CLU_LANES-1:0] eg_lane_iso_nxt, eg_lane_iso_r;
  logic [N_CLU_LANES-1:0][CORE_ET_W-1:0] tau_lane_core_et_nxt, tau_lane_core_et_r;
  logic [N_CLU_LANES-1:0][CORE_NSAT_W-1:0] tau_lane_core_nsat_nxt, tau_lane_core_nsat_r;
  logic [N_CLU_LANES-1:0] eg_lane_fg_nxt, eg_lane_fg_r;
  logic [N_CLU_LANES-1:0] tau_lane_fg_nxt, tau_lane_fg_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] eg_lane_phi_nxt, eg_lane_phi_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] tau_lane_phi_nxt, tau_lane_phi_r;

  always_comb begin
    eg_lane_valid_nxt      = '0;
    eg_lane_et_nxt         = '0;
    eg_lane_iso_nxt        = '0;
    eg_lane_fg_nxt         = '0;
    eg_lane_phi_nxt        = '0;
    tau_lane_valid_nxt     = '0;
    tau_lane_et_nxt        = '0;
    tau_lane_core_et_nxt   = '0;
    tau_lane_core_nsat_nxt = '0;
    tau_lane_fg_nxt        = '0;
    tau_lane_phi_nxt       = '0;
    for (int p = 0; p < N_PHI; p++) begin
      if (eg_found[p]) begin
        eg_lane_valid_nxt[p/LANE_PHIS] = 1'b1;
        eg_lane_et_nxt[p/LANE_PHIS] |= eg_et[p];
        eg_lane_iso_nxt[p/LANE_PHIS] |= eg_iso[p];
        eg_lane_fg_nxt[p/LANE_PHIS] |= found_fg[p][0];
        eg_lane_phi_nxt[p/LANE_PHIS] |= PHI_W'(unsigned'(p));
      end
      if (tau_found[p]) begin
        tau_lane_valid_nxt[p/LANE_PHIS] = 1'b1;
        tau_lane_et_nxt[p/LANE_PHIS] |= tau_et[p];
        tau_lane_core_et_nxt[p/LANE_PHIS] |= tau_core_et[p];
        tau_lane_core_nsat_nxt[p/LANE_PHIS] |= tau_core_nsat[p];
        tau_lane_fg_nxt[p/LANE_PHIS] |= found_fg[p][1];
        tau_lane_phi_nxt[p/LANE_PHIS] |= PHI_W'(unsigned'(p));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_lane_valid_r  <= '0;
      tau_lane_valid_r <= '0;
    end else begin
      eg_lane_valid_r  <= eg_lane_valid_nxt;
      tau_lane_valid_r <= tau_lane_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    eg_lane_et_r         <= eg_lane_et_nxt;
    eg_lane_iso_r        <= eg_lane_iso_nxt;
    eg_lane_fg_r         <= eg_lane_fg_nxt;
    eg_lane_phi_r        <= eg_lane_phi_nxt;
    tau_lane_et_r        <= tau_lane_et_nxt;
    tau_lane_core_et_r   <= tau_lane_core_et_nxt;
    tau_lane_core_nsat_r <= tau_lane_core_nsat_nxt;
    tau_lane_fg_r        <= tau_lane_fg_nxt;
    tau_lane_phi_r       <= tau_lane_phi_nxt;
  end

  // ISOLATION ET BINS
  // ET above the last bin reads the last bin.
  logic [N_CLU_LANES-1:0][BIN_W-1:0] eg_bin;
  logic [N_CLU_LANES-1:0][BIN_W-1:0] tau_bin;

  always_comb begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      if (eg_lane_et_r[l][CLU_ET_W-1:BIN_SHIFT+BIN_W] != '0) begin
        eg_bin[l] = '1;
      end else begin
        eg_bin[l] = eg_lane_et_r[l][BIN_SHIFT+BIN_W-1:BIN_SHIFT];
      end
      if (tau_lane_et_r[l][CLU_ET_W-1:BIN_SHIFT+BIN_W] != '0) begin
        tau_bin[l] = '1;
      end else begin
        tau_bin[l] = tau_lane_et_r[l][BIN_SHIFT+BIN_W-1:BIN_SHIFT];
      end
    end
  end

  // TABLE ENTRIES
  iso_t [N_CLU_LANES-1:0] eg_limit_r;
  iso_t [N_CLU_LANES-1:0] tau_limit_r;
  logic [N_CLU_LANES-1:0] eg_limit_valid_r;
  logic [N_CLU_LANES-1:0] tau_limit_valid_r;
  clu_et_t [N_CLU_LANES-1:0] eg_limit_et_r;
  clu_et_t [N_CLU_LANES-1:0] tau_limit_et_r;
  iso_t [N_CLU_LANES-1:0] eg_limit_iso_r;
  logic [N_CLU_LANES-1:0][CORE_ET_W-1:0] tau_limit_core_et_r;
  logic [N_CLU_LANES-1:0][CORE_NSAT_W-1:0] tau_limit_core_nsat_r;
  logic [N_CLU_LANES-1:0] eg_limit_fg_r;
  logic [N_CLU_LANES-1:0] tau_limit_fg_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] eg_limit_phi_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] tau_limit_phi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_limit_valid_r  <= '0;
      tau_limit_valid_r <= '0;
    end else begin
      eg_limit_valid_r  <= eg_lane_valid_r;
      tau_limit_valid_r <= tau_lane_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      eg_limit_r[l]  <= eg_row_r[eg_bin[l]];
      tau_limit_r[l] <= tau_row_r[tau_bin[l]];
    end
    eg_limit_et_r         <= eg_lane_et_r;
    eg_limit_iso_r        <= eg_lane_iso_r;
    eg_limit_fg_r         <= eg_lane_fg_r;
    eg_limit_phi_r        <= eg_lane_phi_r;
    tau_limit_et_r        <= tau_lane_et_r;
    tau_limit_core_et_r   <= tau_lane_core_et_r;
    tau_limit_core_nsat_r <= tau_lane_core_nsat_r;
    tau_limit_fg_r        <= tau_lane_fg_r;
    tau_limit_phi_r       <= tau_lane_phi_r;
  end

  // E/GAMMA ISOLATION BIT
  logic [N_CLU_LANES-1:0] eg_valid_r;
  cluster_t [N_CLU_LANES-1:0] eg_cluster_nxt, eg_cluster_r;

  always_comb begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      eg_cluster_nxt[l].fg  = eg_limit_fg_r[l];
      eg_cluster_nxt[l].iso = (eg_limit_iso_r[l] <= eg_limit_r[l]);
      eg_cluster_nxt[l].phi = eg_limit_phi_r[l];
      eg_cluster_nxt[l].eta = info_pipe[SUM9_LAT-1].eta;
      eg_cluster_nxt[l].et  = eg_limit_et_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_valid_r <= '0;
    end else begin
      eg_valid_r <= eg_limit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    eg_cluster_r <= eg_cluster_nxt;
  end

  // TAU ISOLATION BOUND
  // The 9 x 9 sums arrive one cycle before the output, which leaves room for
  // a single compare. The test is turned around to sum9 <= limit + core ET,
  // and the bound is added here while sum9 is still on its way.
  logic [N_CLU_LANES-1:0] tau_valid_r;
  logic [N_CLU_LANES-1:0][SUM9_W-1:0] tau_bound_nxt, tau_bound_r;
  logic [N_CLU_LANES-1:0] tau_open_r;  // all-ones table entry
  logic [N_CLU_LANES-1:0][CORE_NSAT_W-1:0] tau_core_nsat_r;
  cluster_t [N_CLU_LANES-1:0] tau_cluster_nxt, tau_cluster_r;

  always_comb begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      tau_bound_nxt[l]       = SUM9_W'(tau_limit_r[l]) + SUM9_W'(tau_limit_core_et_r[l]);
      tau_cluster_nxt[l].fg  = tau_limit_fg_r[l];
      tau_cluster_nxt[l].iso = 1'b0;  // decided in the last stage
      tau_cluster_nxt[l].phi = tau_limit_phi_r[l];
      tau_cluster_nxt[l].eta = info_pipe[SUM9_LAT-1].eta;
      tau_cluster_nxt[l].et  = tau_limit_et_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tau_valid_r <= '0;
    end else begin
      tau_valid_r <= tau_limit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      tau_open_r[l] <= (tau_limit_r[l] == '1);
    end
    tau_bound_r     <= tau_bound_nxt;
    tau_core_nsat_r <= tau_limit_core_nsat_r;
    tau_cluster_r   <= tau_cluster_nxt;
  end

  // TAU ISOLATION BIT
  // A saturated tower outside the core clamps the isolation to 0xFFFF, which
  // passes only an all-ones entry. An unsaturated difference above 0xFFFF
  // always fails the bound, so it needs no test of its own.
  cluster_t [N_CLU_LANES-1:0] tau_out_nxt;

  always_comb begin
    tau_out_nxt = tau_cluster_r;
    for (int l = 0; l < N_CLU_LANES; l++) begin
      logic [ SUM9_W-1:0] sum9;
      logic [NSAT9_W-1:0] nsat9;
      if (tau_cluster_r[l].phi[0]) begin
        sum9  = i_sum9_et[LANE_PHIS*l+1];
        nsat9 = i_sum9_nsat[LANE_PHIS*l+1];
      end else begin
        sum9  = i_sum9_et[LANE_PHIS*l];
        nsat9 = i_sum9_nsat[LANE_PHIS*l];
      end
      tau_out_nxt[l].iso = tau_open_r[l]
                         || ((nsat9 <= NSAT9_W'(tau_core_nsat_r[l])) && (sum9 <= tau_bound_r[l]));
    end
  end

  // OUTPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eg_valid  <= '0;
      o_tau_valid <= '0;
    end else begin
      o_eg_valid  <= eg_valid_r;
      o_tau_valid <= tau_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eg  <= eg_cluster_r;
    o_tau <= tau_out_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (N_CLU_LANES * LANE_PHIS == N_PHI)
    else $fatal(1, "N_PHI must be even for two phis per cluster lane");
    assert (SUM9_LAT == WIN_LAT && SUM9_LAT + 1 == CLU_LAT)
    else $fatal(1, "e/gamma and tau pipeline does not add up to CLU_LAT");
    assert (N_ETA >= WIN_COLS && N_ETA <= ETA_CODES)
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

  for (genvar l = 0; l < N_CLU_LANES; l++) begin : g_lane_check
    a_eg_one_per_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        eg_found[LANE_PHIS*l+:LANE_PHIS]
    ));

    a_tau_one_per_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        tau_found[LANE_PHIS*l+:LANE_PHIS]
    ));

    a_eg_phi_in_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eg_valid[l] |-> (int'(o_eg[l].phi) / LANE_PHIS == l));

    a_tau_phi_in_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tau_valid[l] |-> (int'(o_tau[l].phi) / LANE_PHIS == l));

    a_eg_et_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eg_valid[l] |-> (o_eg[l].et != '0));

    a_tau_et_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tau_valid[l] |-> (o_tau[l].et != '0));
  end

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
