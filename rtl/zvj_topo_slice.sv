// Pair engine and the window checks of its results for every algorithm.

module zvj_topo_slice
  import zvj_topo_pkg::*;
#(
    parameter int N_ALGO = 8
) (
    input  logic                 i_clk,
    input  logic    [  ET_W-1:0] i_et_a,
    input  logic    [ ETA_W-1:0] i_eta_a,
    input  logic    [ PHI_W-1:0] i_phi_a,
    input  logic    [  ET_W-1:0] i_et_b,
    input  logic    [ ETA_W-1:0] i_eta_b,
    input  logic    [ PHI_W-1:0] i_phi_b,
    input  logic    [N_ALGO-1:0] i_match,   // with the operands
    input  limits_t [N_ALGO-1:0] i_limits,  // compare copy of zvj_topo_check
    output logic    [N_ALGO-1:0] o_hit      // PAIR_LAT + 1 after the operands
);

  // PAIR ENGINE
  pair_t pair;

  zvj_topo_pair u_pair (
      .i_clk  (i_clk),
      .i_et_a (i_et_a),
      .i_eta_a(i_eta_a),
      .i_phi_a(i_phi_a),
      .i_et_b (i_et_b),
      .i_eta_b(i_eta_b),
      .i_phi_b(i_phi_b),
      .o_pair (pair)
  );

  // LEG MATCH DELAY
  logic [PAIR_LAT-1:0][N_ALGO-1:0] match_r;

  always_ff @(posedge i_clk) begin
    match_r[0] <= i_match;
    for (int stage = 1; stage < PAIR_LAT; stage++) match_r[stage] <= match_r[stage-1];
  end

  // WINDOWS
  function automatic logic in_windows(pair_t candidate, windows_t windows);
    return candidate.deta >= windows.deta_min && candidate.deta <= windows.deta_max &&
        candidate.dphi >= windows.dphi_min && candidate.dphi <= windows.dphi_max &&
        candidate.dr2 >= windows.dr2_min && candidate.dr2 <= windows.dr2_max &&
        candidate.mass >= windows.mass_min && candidate.mass <= windows.mass_max;
  endfunction

  logic [N_ALGO-1:0] hit;
  logic [N_ALGO-1:0] hit_r;

  for (genvar algo = 0; algo < N_ALGO; algo++) begin : g_algo
    assign hit[algo] = match_r[PAIR_LAT-1][algo] && i_limits[algo].enable && in_windows(
        pair, i_limits[algo].windows
    );
  end

  always_ff @(posedge i_clk) hit_r <= hit;

  assign o_hit = hit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // No flop is reset, so the property starts from the match bit at the
  // input rather than from the delay line.
  for (genvar algo = 0; algo < N_ALGO; algo++) begin : g_check
    hit_needs_match :
    assert property (@(posedge i_clk) !i_match[algo] |-> ##(PAIR_LAT+1) !o_hit[algo]);
  end
`endif

endmodule
