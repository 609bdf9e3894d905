// Fully pipelined vectoring CORDIC, magnitude and angle of an (x, y) sum.

module zvj_cordic #(
    parameter  int IN_W    = 42,  // i_x and i_y, 2^-16 GeV
    localparam int MAG_W   = 25,  // 0.125 GeV
    localparam int ANGLE_W = 12   // 2^-12 turn
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    output logic                      o_valid,
    output logic        [  MAG_W-1:0] o_magnitude,
    output logic        [ANGLE_W-1:0] o_angle
);

  // PARAMETERS
  localparam int ITERATIONS = 13;
  localparam int LAT = ITERATIONS + 3;  // fold, iterations, gain, output
  localparam int PRE_SHIFT = 8;  // x0 = X >>> 8, 2^-8 GeV
  localparam int X0_W = IN_W - PRE_SHIFT;
  localparam int W = X0_W + 2;  // room for the CORDIC gain and the fold of -2^(X0_W-1)
  localparam int Z_W = 16;  // angle, 2^-16 turn, kept modulo one turn
  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(32768);
  localparam logic [Z_W-1:0] ANGLE_ROUND = Z_W'(8);
  localparam int GAIN_W = 15;
  localparam logic [GAIN_W-1:0] GAIN = 15'd19898;  // round(32768 / K), K the gain of 13 iterations
  localparam int GAIN_SHIFT = 20;
  localparam logic [GAIN_SHIFT-1:0] GAIN_ROUND = {1'b1, {(GAIN_SHIFT - 1) {1'b0}}};
  localparam int SPLIT = (W - 1) / 2;  // low part of x in the gain multiply
  localparam int HIGH_W = W - 1 - SPLIT;
  localparam int PROD_W = W - 1 + GAIN_W + 1;
  localparam logic [PROD_W-1:0] MAG_MAX = PROD_W'((1 << MAG_W) - 1);
  localparam real PI = 3.14159265358979323846;

  // A[i] = round(65536 atan(2^-i) / (2 pi))
  function automatic int angle_const(int iteration);
    real angle;
    angle = 65536.0 * $atan(2.0 ** real'(-iteration)) / (2.0 * PI);
    return $rtoi(angle + 0.5);
  endfunction

  // VALID PIPELINE
  logic [LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LAT-1];

  // FOLD INTO THE RIGHT HALF PLANE
  logic signed [  W-1:0] x_nxt   [ITERATIONS+1];
  logic signed [  W-1:0] y_nxt   [ITERATIONS+1];
  logic        [Z_W-1:0] z_nxt   [ITERATIONS+1];
  logic signed [  W-1:0] x_r     [ITERATIONS+1];
  logic signed [  W-1:0] y_r     [ITERATIONS+1];
  logic        [Z_W-1:0] z_r     [ITERATIONS+1];
  logic signed [  W-1:0] x_start;
  logic signed [  W-1:0] y_start;

  assign x_start = W'(i_x >>> PRE_SHIFT);
  assign y_start = W'(i_y >>> PRE_SHIFT);

  always_comb begin
    if (x_start < 0) begin
      x_nxt[0] = -x_start;
      y_nxt[0] = -y_start;
      z_nxt[0] = HALF_TURN;
    end else begin
      x_nxt[0] = x_start;
      y_nxt[0] = y_start;
      z_nxt[0] = '0;
    end
  end

  // ITERATIONS
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    localparam logic [Z_W-1:0] ANGLE = Z_W'(angle_const(i));

    logic signed [W-1:0] x_shift;
    logic signed [W-1:0] y_shift;

    assign x_shift = x_r[i] >>> i;
    assign y_shift = y_r[i] >>> i;

    always_comb begin
      if (y_r[i] >= 0) begin
        x_nxt[i+1] = x_r[i] + y_shift;
        y_nxt[i+1] = y_r[i] - x_shift;
        z_nxt[i+1] = z_r[i] + ANGLE;
      end else begin
        x_nxt[i+1] = x_r[i] - y_shift;
        y_nxt[i+1] = y_r[i] + x_shift;
        z_nxt[i+1] = z_r[i] - ANGLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
    y_r <= y_nxt;
    z_r <= z_nxt;
  end

  // GAIN AND ANGLE ROUNDING
  // x never decreases from its folded start, so the final x is not negative
  // and its sign bit is dropped.
  logic [            W-2:0] x_final;
  logic [HIGH_W+GAIN_W-1:0] product_high_r;
  logic [   SPLIT+GAIN_W:0] product_low_r;
  logic [      ANGLE_W-1:0] angle_r;

  assign x_final = x_r[ITERATIONS][W-2:0];

  always_ff @(posedge i_clk) begin
    product_high_r <= (HIGH_W + GAIN_W)'(x_final[W-2:SPLIT]) * (HIGH_W + GAIN_W)'(GAIN);
    product_low_r  <= (SPLIT + GAIN_W + 1)'(x_final[SPLIT-1:0]) * (SPLIT + GAIN_W + 1)'(GAIN)
                    + (SPLIT + GAIN_W + 1)'(GAIN_ROUND);
    angle_r <= ANGLE_W'((z_r[ITERATIONS] + ANGLE_ROUND) >> (Z_W - ANGLE_W));
  end

  // OUTPUT
  logic [PROD_W-1:0] product;
  logic [PROD_W-1:0] scaled;

  assign product = (PROD_W'(product_high_r) << SPLIT) + PROD_W'(product_low_r);
  assign scaled  = product >> GAIN_SHIFT;

  always_ff @(posedge i_clk) begin
    o_magnitude <= (scaled > MAG_MAX) ? MAG_MAX[MAG_W-1:0] : scaled[MAG_W-1:0];
    o_angle     <= angle_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (IN_W > PRE_SHIFT + 2)
    else $fatal(1, "zvj_cordic input width %0d too small", IN_W);
    assert (PROD_W - GAIN_SHIFT >= MAG_W)
    else $fatal(1, "zvj_cordic magnitude product narrower than its output");
  end

  a_x_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ITERATIONS] |-> x_r[ITERATIONS] >= 0);

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_magnitude, o_angle}
  ));
`endif

endmodule
