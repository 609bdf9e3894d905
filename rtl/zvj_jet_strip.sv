// Nine-tower phi strips of one column: ET sum, saturated count and maxima.

module zvj_jet_strip
  import zvj_pkg::*;
#(
    // The grid parameter shadows the package name on purpose, as in every unit.
    /* verilator lint_off VARHIDDEN */
    parameter int N_PHI = zvj_pkg::N_PHI,
    /* verilator lint_on VARHIDDEN */
    parameter int STRIP_W = TET_W + 4,
    parameter int NSTRIP_W = 4
) (
    input  logic                             i_clk,
    input  tower_t [N_PHI-1:0]               i_col_tower,
    output logic   [N_PHI-1:0][ STRIP_W-1:0] o_strip_et,
    output logic   [N_PHI-1:0][NSTRIP_W-1:0] o_strip_nsat,
    output logic   [N_PHI-1:0][   TET_W-1:0] o_strip_max,
    output logic   [N_PHI-1:0][   TET_W-1:0] o_before_max,
    output logic   [N_PHI-1:0][   TET_W-1:0] o_after_max,
    output logic   [N_PHI-1:0][   TET_W-1:0] o_centre_et
);

  localparam int TRIPLE_W = TET_W + 2;
  localparam int HALF = 4;

  typedef logic [TET_W-1:0] et_t;

  function automatic et_t max2(input et_t a, input et_t b);
    return (a > b) ? a : b;
  endfunction

  // Phi of the neighbour in slot i, slots 0..3 below the centre and 4..7 above.
  function automatic int neighbour(input int p, input int i);
    int offset;
    offset = (i < HALF) ? i - HALF : i - HALF + 1;
    return (p + offset + N_PHI) % N_PHI;
  endfunction

  // INPUT REGISTER
  et_t  [N_PHI-1:0] et_r;
  logic [N_PHI-1:0] sat_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      et_r[p]  <= i_col_tower[p].et;
      sat_r[p] <= i_col_tower[p].sat;
    end
  end

  // TRIPLES, FOUR-WIDE MAXIMA AND HALF-WINDOW PARTIALS
  logic [N_PHI-1:0][TRIPLE_W-1:0] triple_nxt, triple_r;
  logic [N_PHI-1:0][1:0] sat3_nxt, sat3_r;
  et_t [N_PHI-1:0] max4_nxt, max4_r;
  et_t [N_PHI-1:0] et_d;
  et_t [N_PHI-1:0][1:0] before_part_nxt, before_part_r;
  et_t [N_PHI-1:0][1:0] after_part_nxt, after_part_r;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      et_t before_slot[2*HALF];
      et_t after_slot [2*HALF];
      et_t before_pair[  HALF];
      et_t after_pair [  HALF];
      int  lo;
      int  hi;

      lo = (p + N_PHI - 1) % N_PHI;
      hi = (p + 1) % N_PHI;
      triple_nxt[p] = TRIPLE_W'(et_r[lo]) + TRIPLE_W'(et_r[p]) + TRIPLE_W'(et_r[hi]);
      sat3_nxt[p] = 2'(sat_r[lo]) + 2'(sat_r[p]) + 2'(sat_r[hi]);
      max4_nxt[p] =
          max2(max2(et_r[p], et_r[(p+1)%N_PHI]), max2(et_r[(p+2)%N_PHI], et_r[(p+3)%N_PHI]));

      // A neighbour is strict when it comes before the centre in absolute
      // phi, which across the seam is not the same as a negative offset.
      for (int i = 0; i < 2 * HALF; i++) begin
        if (neighbour(p, i) < p) begin
          before_slot[i] = et_r[neighbour(p, i)];
          after_slot[i]  = '0;
        end else begin
          before_slot[i] = '0;
          after_slot[i]  = et_r[neighbour(p, i)];
        end
      end
      for (int i = 0; i < HALF; i++) begin
        before_pair[i] = max2(before_slot[2*i], before_slot[2*i+1]);
        after_pair[i]  = max2(after_slot[2*i], after_slot[2*i+1]);
      end
      for (int i = 0; i < 2; i++) begin
        before_part_nxt[p][i] = max2(before_pair[2*i], before_pair[2*i+1]);
        after_part_nxt[p][i]  = max2(after_pair[2*i], after_pair[2*i+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    triple_r      <= triple_nxt;
    sat3_r        <= sat3_nxt;
    max4_r        <= max4_nxt;
    et_d          <= et_r;
    before_part_r <= before_part_nxt;
    after_part_r  <= after_part_nxt;
  end

  // STRIPS
  logic [N_PHI-1:0][ STRIP_W-1:0] strip_et_nxt;
  logic [N_PHI-1:0][NSTRIP_W-1:0] strip_nsat_nxt;
  et_t  [N_PHI-1:0]               strip_max_nxt;
  et_t  [N_PHI-1:0]               before_max_nxt;
  et_t  [N_PHI-1:0]               after_max_nxt;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      int lo;
      int hi;
      lo = (p + N_PHI - 3) % N_PHI;
      hi = (p + 3) % N_PHI;
      strip_et_nxt[p] = STRIP_W'(triple_r[lo]) + STRIP_W'(triple_r[p]) + STRIP_W'(triple_r[hi]);
      strip_nsat_nxt[p] = NSTRIP_W'(sat3_r[lo]) + NSTRIP_W'(sat3_r[p]) + NSTRIP_W'(sat3_r[hi]);
      strip_max_nxt[p] = max2(max2(max4_r[(p+N_PHI-4)%N_PHI], max4_r[p]), et_d[(p+4)%N_PHI]);
      before_max_nxt[p] = max2(before_part_r[p][0], before_part_r[p][1]);
      after_max_nxt[p] = max2(after_part_r[p][0], after_part_r[p][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    o_strip_et   <= strip_et_nxt;
    o_strip_nsat <= strip_nsat_nxt;
    o_strip_max  <= strip_max_nxt;
    o_before_max <= before_max_nxt;
    o_after_max  <= after_max_nxt;
    o_centre_et  <= et_d;
  end

  // ASSERTIONS
  initial begin
    assert (N_PHI >= 9)
    else $fatal(1, "a phi strip needs at least nine distinct towers");
  end

endmodule
