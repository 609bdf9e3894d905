// Column line buffer, 9 x 9 sums and jet seed decision.

module zvj_jet_window
  import zvj_pkg::*;
#(
    // The grid parameter shadows the package name on purpose, as in every unit.
    /* verilator lint_off VARHIDDEN */
    parameter int N_PHI = zvj_pkg::N_PHI,
    /* verilator lint_on VARHIDDEN */
    parameter int STRIP_W = TET_W + 4,
    parameter int NSTRIP_W = 4,
    parameter int WIN_COLS = 9
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [   N_PHI-1:0][ STRIP_W-1:0] i_strip_et,
    input  logic [   N_PHI-1:0][NSTRIP_W-1:0] i_strip_nsat,
    input  logic [   N_PHI-1:0][   TET_W-1:0] i_strip_max,
    input  logic [   N_PHI-1:0][   TET_W-1:0] i_before_max,
    input  logic [   N_PHI-1:0][   TET_W-1:0] i_after_max,
    input  logic [   N_PHI-1:0][   TET_W-1:0] i_centre_et,
    input  logic [WIN_COLS-1:0]               i_col_mask,        // by age, centre at CENTRE
    input  logic [   TET_W-1:0]               i_seed_threshold,
    output logic [   N_PHI-1:0]               o_seed,
    output logic [   N_PHI-1:0][  SUM9_W-1:0] o_sum9_et,
    output logic [   N_PHI-1:0][ NSAT9_W-1:0] o_sum9_nsat
);

  localparam int CENTRE = WIN_COLS / 2;
  localparam int SIDE_W = STRIP_W + 2;
  localparam int NSIDE_W = NSTRIP_W + 2;

  typedef logic [TET_W-1:0] et_t;

  function automatic et_t max2(input et_t a, input et_t b);
    return (a > b) ? a : b;
  endfunction

  // LINE BUFFER
  // Age 0 is the strip output itself. Entries shift every cycle, valid or
  // not, and the masks decide which ages belong to the centre's event.
  logic [WIN_COLS-1:1][N_PHI-1:0][ STRIP_W-1:0] strip_et_line;
  logic [WIN_COLS-1:1][N_PHI-1:0][NSTRIP_W-1:0] strip_nsat_line;
  logic [WIN_COLS-1:1][N_PHI-1:0][   TET_W-1:0] strip_max_line;
  logic [  CENTRE:1][N_PHI-1:0][   TET_W-1:0] before_max_line;
  logic [  CENTRE:1][N_PHI-1:0][   TET_W-1:0] after_max_line;
  logic [  CENTRE:1][N_PHI-1:0][   TET_W-1:0] centre_et_line;

  always_ff @(posedge i_clk) begin
    strip_et_line[1]   <= i_strip_et;
    strip_nsat_line[1] <= i_strip_nsat;
    strip_max_line[1]  <= i_strip_max;
    before_max_line[1] <= i_before_max;
    after_max_line[1]  <= i_after_max;
    centre_et_line[1]  <= i_centre_et;
    for (int age = 2; age < WIN_COLS; age++) begin
      strip_et_line[age]   <= strip_et_line[age-1];
      strip_nsat_line[age] <= strip_nsat_line[age-1];
      strip_max_line[age]  <= strip_max_line[age-1];
    end
    for (int age = 2; age <= CENTRE; age++) begin
      before_max_line[age] <= before_max_line[age-1];
      after_max_line[age]  <= after_max_line[age-1];
      centre_et_line[age]  <= centre_et_line[age-1];
    end
  end

  logic [WIN_COLS-1:0][N_PHI-1:0][ STRIP_W-1:0] strip_et_age;
  logic [WIN_COLS-1:0][N_PHI-1:0][NSTRIP_W-1:0] strip_nsat_age;
  logic [WIN_COLS-1:0][N_PHI-1:0][   TET_W-1:0] strip_max_age;

  always_comb begin
    strip_et_age[0]   = i_strip_et;
    strip_nsat_age[0] = i_strip_nsat;
    strip_max_age[0]  = i_strip_max;
    for (int age = 1; age < WIN_COLS; age++) begin
      strip_et_age[age]   = strip_et_line[age];
      strip_nsat_age[age] = strip_nsat_line[age];
      strip_max_age[age]  = strip_max_line[age];
    end
  end

  // SIDE SUMS AND MAXIMA
  // Ages above the centre are the columns before it in eta (left side).
  logic [N_PHI-1:0][SIDE_W-1:0] left_et_nxt, left_et_r;
  logic [N_PHI-1:0][SIDE_W-1:0] right_et_nxt, right_et_r;
  logic [N_PHI-1:0][NSIDE_W-1:0] left_nsat_nxt, left_nsat_r;
  logic [N_PHI-1:0][NSIDE_W-1:0] right_nsat_nxt, right_nsat_r;
  et_t [N_PHI-1:0] left_max_nxt, left_max_r;
  et_t [N_PHI-1:0] right_max_nxt, right_max_r;
  logic [N_PHI-1:0][ STRIP_W-1:0] centre_strip_et_r;
  logic [N_PHI-1:0][NSTRIP_W-1:0] centre_strip_nsat_r;
  et_t  [N_PHI-1:0]               centre_et_r;
  et_t  [N_PHI-1:0]               before_max_r;
  et_t  [N_PHI-1:0]               after_max_r;
  logic                           left_any_r;
  logic                           centre_valid_r;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      logic [CENTRE-1:0][ STRIP_W-1:0] left_et;
      logic [CENTRE-1:0][ STRIP_W-1:0] right_et;
      logic [CENTRE-1:0][NSTRIP_W-1:0] left_nsat;
      logic [CENTRE-1:0][NSTRIP_W-1:0] right_nsat;
      et_t  [CENTRE-1:0]               left_max;
      et_t  [CENTRE-1:0]               right_max;

      for (int k = 0; k < CENTRE; k++) begin
        left_et[k]    = i_col_mask[CENTRE+1+k] ? strip_et_age[CENTRE+1+k][p] : '0;
        left_nsat[k]  = i_col_mask[CENTRE+1+k] ? strip_nsat_age[CENTRE+1+k][p] : '0;
        left_max[k]   = i_col_mask[CENTRE+1+k] ? strip_max_age[CENTRE+1+k][p] : '0;
        right_et[k]   = i_col_mask[k] ? strip_et_age[k][p] : '0;
        right_nsat[k] = i_col_mask[k] ? strip_nsat_age[k][p] : '0;
        right_max[k]  = i_col_mask[k] ? strip_max_age[k][p] : '0;
      end

      left_et_nxt[p] = (SIDE_W'(left_et[0]) + SIDE_W'(left_et[1]))
                     + (SIDE_W'(left_et[2]) + SIDE_W'(left_et[3]));
      right_et_nxt[p] = (SIDE_W'(right_et[0]) + SIDE_W'(right_et[1]))
                      + (SIDE_W'(right_et[2]) + SIDE_W'(right_et[3]));
      left_nsat_nxt[p] = (NSIDE_W'(left_nsat[0]) + NSIDE_W'(left_nsat[1]))
                       + (NSIDE_W'(left_nsat[2]) + NSIDE_W'(left_nsat[3]));
      right_nsat_nxt[p] = (NSIDE_W'(right_nsat[0]) + NSIDE_W'(right_nsat[1]))
                        + (NSIDE_W'(right_nsat[2]) + NSIDE_W'(right_nsat[3]));
      left_max_nxt[p] = max2(max2(left_max[0], left_max[1]), max2(left_max[2], left_max[3]));
      right_max_nxt[p] = max2(max2(right_max[0], right_max[1]), max2(right_max[2], right_max[3]));
    end
  end

  always_ff @(posedge i_clk) begin
    left_et_r           <= left_et_nxt;
    right_et_r          <= right_et_nxt;
    left_nsat_r         <= left_nsat_nxt;
    right_nsat_r        <= right_nsat_nxt;
    left_max_r          <= left_max_nxt;
    right_max_r         <= right_max_nxt;
    centre_strip_et_r   <= strip_et_age[CENTRE];
    centre_strip_nsat_r <= strip_nsat_age[CENTRE];
    centre_et_r         <= centre_et_line[CENTRE];
    before_max_r        <= before_max_line[CENTRE];
    after_max_r         <= after_max_line[CENTRE];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_any_r     <= 1'b0;
      centre_valid_r <= 1'b0;
    end else begin
      left_any_r     <= |i_col_mask[WIN_COLS-1:CENTRE+1];
      centre_valid_r <= i_col_mask[CENTRE];
    end
  end

  // SEED AND 9 x 9 SUMS
  logic [N_PHI-1:0]              seed_nxt;
  logic [N_PHI-1:0][ SUM9_W-1:0] sum9_et_nxt;
  logic [N_PHI-1:0][NSAT9_W-1:0] sum9_nsat_nxt;

  // Phi 0 has no strict neighbour in its own column, because every phi of
  // its window comes after it, so its before-maximum is ignored.
  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      logic above_left;
      logic above_before;
      above_left = !left_any_r || (centre_et_r[p] > left_max_r[p]);
      above_before = (p == 0) || (centre_et_r[p] > before_max_r[p]);
      seed_nxt[p]    = centre_valid_r
                     && (centre_et_r[p] >= i_seed_threshold)
                     && above_left
                     && above_before
                     && (centre_et_r[p] >= right_max_r[p])
                     && (centre_et_r[p] >= after_max_r[p]);
      sum9_et_nxt[p] = SUM9_W'(left_et_r[p]) + SUM9_W'(right_et_r[p])
                     + SUM9_W'(centre_strip_et_r[p]);
      sum9_nsat_nxt[p] = NSAT9_W'(left_nsat_r[p]) + NSAT9_W'(right_nsat_r[p])
                       + NSAT9_W'(centre_strip_nsat_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seed <= '0;
    end else begin
      o_seed <= seed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_sum9_et   <= sum9_et_nxt;
    o_sum9_nsat <= sum9_nsat_nxt;
  end

  // ASSERTIONS
  initial begin
    assert (WIN_COLS == 9)
    else $fatal(1, "side trees are written for four columns a side");
  end

endmodule
