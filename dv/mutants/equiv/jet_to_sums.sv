// zvj_jet driving zvj_sums as in zvj_top, with the calibrated stream and rho as free inputs.

module jet_to_sums
  import zvj_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  col_info_t                              i_col_info,
    input  tower_t      [   N_PHI-1:0]             i_col_tower,
    input  col_info_t                              i_rho_info,
    input  logic        [   RHO_W-1:0]             i_rho,
    input  thresholds_t [EV_DEPTH-1:0]             i_snap,
    output logic        [   N_PHI-1:0][ SUM9_W-1:0] o_sum9_et,
    output logic        [   N_PHI-1:0][NSAT9_W-1:0] o_sum9_nsat,
    output sums_t                                  o_sums
);

  col_info_t                   jet_info;
  logic      [N_JET_LANES-1:0] jet_cand_valid;
  jet_t      [N_JET_LANES-1:0] jet_cand;

  zvj_jet u_jet (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_col_info  (i_col_info),
      .i_col_tower (i_col_tower),
      .i_rho_info  (i_rho_info),
      .i_rho       (i_rho),
      .i_snap      (i_snap),
      .o_cand_info (jet_info),
      .o_cand_valid(jet_cand_valid),
      .o_cand      (jet_cand),
      .o_sum9_et   (o_sum9_et),
      .o_sum9_nsat (o_sum9_nsat)
  );

  zvj_sums u_sums (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_col_info (i_col_info),
      .i_col_tower(i_col_tower),
      .i_jet_info (jet_info),
      .i_jet_valid(jet_cand_valid),
      .i_jet      (jet_cand),
      .i_snap     (i_snap),
      .o_sums     (o_sums)
  );

endmodule
