// Per-phi totals of one event and their vector sum in the phi centres.

module zvj_sums_vector
  import zvj_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int N_ETA   = zvj_pkg::N_ETA,
    parameter int N_PHI   = zvj_pkg::N_PHI,
    /* verilator lint_on VARHIDDEN */
    parameter int VALUE_W = TET_W,  // one column of one phi
    parameter int XY_W    = 39,     // holds the largest |X| of an event
    parameter int TOTAL_W = 24
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The eta index of a beat is not needed.
    input  col_info_t                              i_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [  N_PHI-1:0][VALUE_W-1:0] i_value,
    output logic                                   o_valid,
    output tag_t                                   o_tag,
    output logic signed [   XY_W-1:0]              o_x,
    output logic signed [   XY_W-1:0]              o_y,
    output logic        [TOTAL_W-1:0]              o_total
);

  // PARAMETERS
  localparam int LAT = 5;  // last column to o_valid
  localparam int ACC_W = VALUE_W + $clog2(N_ETA);
  localparam int FOLD_W = ACC_W + 2;
  localparam int GROUPS = N_PHI / 4;
  localparam int HALF = N_PHI / 2;
  localparam int SIXTH = N_PHI / 6;  // phi bins in 60 degrees
  localparam int CONST_W = 15;  // |C| and |S| below 2^15
  localparam int CONST_LOW_W = 8;
  localparam int TERM_W = FOLD_W + CONST_W;
  localparam int TERMS = 2 * GROUPS;
  localparam int TREE_LAT = 2;
  localparam int TOTAL_LAT = LAT - 1;
  localparam real PI = 3.14159265358979323846;

  // PHI CENTRE CONSTANTS
  function automatic int round_away(real value);
    return (value < 0.0) ? -$rtoi(-value + 0.5) : $rtoi(value + 0.5);
  endfunction

  // Only the cosines of the first 60 degrees are rounded. The rest come from
  // identities of the exact cosines, so a pattern that is symmetric under a
  // third of a turn sums to exactly zero.
  function automatic int rounded_cos(int phi);
    return round_away(32768.0 * $cos((real'(phi) + 0.5) * 2.0 * PI / real'(N_PHI)));
  endfunction

  function automatic int cos_const(int phi);
    int index = phi % N_PHI;
    int sign = 1;
    int value;
    if (index < 0) index += N_PHI;
    if (index >= 3 * SIXTH) begin
      index -= 3 * SIXTH;
      sign = -1;
    end
    if (index < SIXTH) value = rounded_cos(index);
    else if (index < 2 * SIXTH)
      value = rounded_cos(index - SIXTH) - rounded_cos(2 * SIXTH - 1 - index);
    else value = -rounded_cos(3 * SIXTH - 1 - index);
    return sign * value;
  endfunction

  function automatic int sin_const(int phi);
    return cos_const(N_PHI / 4 - 1 - phi);
  endfunction

  function automatic bit constants_close();
    bit close = 1'b1;
    for (int phi = 0; phi < N_PHI; phi++) begin
      real angle = (real'(phi) + 0.5) * 2.0 * PI / real'(N_PHI);
      real cos_error = real'(cos_const(phi)) - 32768.0 * $cos(angle);
      real sin_error = real'(sin_const(phi)) - 32768.0 * $sin(angle);
      close &= cos_error > -1.0 && cos_error < 1.0;
      close &= sin_error > -1.0 && sin_error < 1.0;
    end
    return close;
  endfunction

  // Lanes g, HALF-1-g, HALF+g and N_PHI-1-g have the same |C| and |S|, so
  // their totals are combined with the signs below before one multiply.
  function automatic bit fold_exact();
    bit exact = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      exact &= cos_const(g) > 0 && sin_const(g) > 0;
      exact &= cos_const(HALF - 1 - g) == -cos_const(g);
      exact &= cos_const(HALF + g) == -cos_const(g);
      exact &= cos_const(N_PHI - 1 - g) == cos_const(g);
      exact &= sin_const(HALF - 1 - g) == sin_const(g);
      exact &= sin_const(HALF + g) == -sin_const(g);
      exact &= sin_const(N_PHI - 1 - g) == -sin_const(g);
    end
    return exact;
  endfunction

  // EVENT PIPELINE
  logic [LAT-1:0] event_valid_r;
  tag_t           event_tag_r   [LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= '0;
      for (int stage = 0; stage < LAT; stage++) event_tag_r[stage] <= '0;
    end else begin
      event_valid_r  <= {event_valid_r[LAT-2:0], i_info.valid && i_info.last};
      event_tag_r[0] <= i_info.tag;
      for (int stage = 1; stage < LAT; stage++) event_tag_r[stage] <= event_tag_r[stage-1];
    end
  end

  assign o_valid = event_valid_r[LAT-1];
  assign o_tag   = event_tag_r[LAT-1];

  // PER-PHI TOTALS
  // acc_r holds the complete totals in the cycle after the last column and
  // keeps them until the first column of the next event.
  logic [N_PHI-1:0][ACC_W-1:0] acc_r;

  always_ff @(posedge i_clk) begin
    for (int phi = 0; phi < N_PHI; phi++) begin
      if (i_info.valid) begin
        acc_r[phi] <= (i_info.first ? '0 : acc_r[phi]) + ACC_W'(i_value[phi]);
      end
    end
  end

  // FOLD
  logic signed [FOLD_W-1:0] fold_x_r[GROUPS];
  logic signed [FOLD_W-1:0] fold_y_r[GROUPS];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      fold_x_r[g] <= signed'((FOLD_W'(acc_r[HALF-1-g]) + FOLD_W'(acc_r[HALF+g]))
                           - (FOLD_W'(acc_r[g]) + FOLD_W'(acc_r[N_PHI-1-g])));
      fold_y_r[g] <= signed'((FOLD_W'(acc_r[HALF+g]) + FOLD_W'(acc_r[N_PHI-1-g]))
                           - (FOLD_W'(acc_r[g]) + FOLD_W'(acc_r[HALF-1-g])));
    end
  end

  // PRODUCTS
  // Each constant is split into its high and low byte, so a stage holds a
  // fold times an 8-bit constant. Both halves go to the adder tree.
  logic [TERMS-1:0][TERM_W-1:0] term_x_r;
  logic [TERMS-1:0][TERM_W-1:0] term_y_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_product
    localparam int COS = cos_const(g);
    localparam int SIN = sin_const(g);
    localparam int COS_LOW_INT = COS % (2 ** CONST_LOW_W);
    localparam int SIN_LOW_INT = SIN % (2 ** CONST_LOW_W);
    localparam logic signed [TERM_W-1:0] COS_HIGH = TERM_W'(COS - COS_LOW_INT);
    localparam logic signed [TERM_W-1:0] COS_LOW = TERM_W'(COS_LOW_INT);
    localparam logic signed [TERM_W-1:0] SIN_HIGH = TERM_W'(SIN - SIN_LOW_INT);
    localparam logic signed [TERM_W-1:0] SIN_LOW = TERM_W'(SIN_LOW_INT);

    logic signed [TERM_W-1:0] fold_x;
    logic signed [TERM_W-1:0] fold_y;

    assign fold_x = TERM_W'(fold_x_r[g]);
    assign fold_y = TERM_W'(fold_y_r[g]);

    always_ff @(posedge i_clk) begin
      term_x_r[2*g]   <= unsigned'(fold_x * COS_HIGH);
      term_x_r[2*g+1] <= unsigned'(fold_x * COS_LOW);
      term_y_r[2*g]   <= unsigned'(fold_y * SIN_HIGH);
      term_y_r[2*g+1] <= unsigned'(fold_y * SIN_LOW);
    end
  end

  // SUMS
  zvj_sums_tree #(
      .N_IN (TERMS),
      .IN_W (TERM_W),
      .OUT_W(XY_W),
      .LAT  (TREE_LAT)
  ) u_tree_x (
      .i_clk (i_clk),
      .i_data(term_x_r),
      .o_sum (o_x)
  );

  zvj_sums_tree #(
      .N_IN (TERMS),
      .IN_W (TERM_W),
      .OUT_W(XY_W),
      .LAT  (TREE_LAT)
  ) u_tree_y (
      .i_clk (i_clk),
      .i_data(term_y_r),
      .o_sum (o_y)
  );

  zvj_add_tree #(
      .N_IN (N_PHI),
      .IN_W (ACC_W),
      .OUT_W(TOTAL_W),
      .LAT  (TOTAL_LAT)
  ) u_tree_total (
      .i_clk (i_clk),
      .i_data(acc_r),
      .o_sum (o_total)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (N_PHI % 4 == 0)
    else $fatal(1, "zvj_sums_vector folds four lanes and needs N_PHI divisible by 4");
    assert (N_PHI % 6 == 0)
    else
      $fatal(
          1, "zvj_sums_vector derives its constants from 60 degrees and needs N_PHI divisible by 6"
      );
    assert (constants_close())
    else
      $fatal(
          1,
          "zvj_sums_vector phi constants are more than 1 LSB from the cosines at N_PHI=%0d",
          N_PHI
      );
    assert (fold_exact())
    else $fatal(1, "zvj_sums_vector phi constants are not symmetric at N_PHI=%0d", N_PHI);
    assert (XY_W >= TERM_W && TOTAL_W >= ACC_W)
    else $fatal(1, "zvj_sums_vector output widths too small");
    assert (LAT == 3 + TREE_LAT)
    else $fatal(1, "zvj_sums_vector stages do not add up to its latency");
  end
`endif

endmodule
