// Pipelined signed adder tree with a fixed latency.

module zvj_sums_tree #(
    parameter int N_IN  = 36,
    parameter int IN_W  = 33,
    parameter int OUT_W = 39,
    parameter int LAT   = 3    // register stages, input to o_sum
) (
    input  logic                              i_clk,
    input  logic        [ N_IN-1:0][IN_W-1:0] i_data,  // two's complement
    output logic signed [OUT_W-1:0]           o_sum
);

  // TREE SHAPE
  localparam int LEVELS = (N_IN > 1) ? $clog2(N_IN) : 0;
  localparam int REG_LEVELS = (LAT < LEVELS) ? LAT : LEVELS;
  localparam int PAD = LAT - REG_LEVELS;

  function automatic int count_at(int level);
    int count = N_IN;
    for (int step = 0; step < level; step++) count = (count + 1) / 2;
    return count;
  endfunction

  // Widths stop growing at OUT_W. The sums are then taken modulo 2^OUT_W,
  // which is exact because the caller sizes OUT_W for the final result.
  function automatic int width_at(int level);
    return (IN_W + level < OUT_W) ? IN_W + level : OUT_W;
  endfunction

  function automatic bit registered_at(int level);
    return (level * REG_LEVELS) / LEVELS != ((level - 1) * REG_LEVELS) / LEVELS;
  endfunction

  // LEVELS
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = count_at(level);
    localparam int W = width_at(level);

    logic [COUNT-1:0][W-1:0] node;

    if (level == 0) begin : g_in
      assign node = i_data;
    end else begin : g_add
      localparam int PREV_COUNT = count_at(level - 1);
      localparam int PREV_W = width_at(level - 1);

      logic [PREV_COUNT-1:0][W-1:0] operand;
      logic [COUNT-1:0][W-1:0] sum;

      if (W > PREV_W) begin : g_operand_extend
        for (genvar index = 0; index < PREV_COUNT; index++) begin : g_operand
          logic [PREV_W-1:0] value;

          assign value = g_level[level-1].node[index];
          assign operand[index] = {value[PREV_W-1], value};
        end
      end else begin : g_operand_same
        assign operand = g_level[level-1].node;
      end

      for (genvar index = 0; index < COUNT; index++) begin : g_node
        if (2 * index + 1 < PREV_COUNT) begin : g_pair
          assign sum[index] = operand[2*index] + operand[2*index+1];
        end else begin : g_single
          assign sum[index] = operand[2*index];
        end
      end

      if (registered_at(level)) begin : g_reg
        always_ff @(posedge i_clk) node <= sum;
      end else begin : g_comb
        assign node = sum;
      end
    end
  end

  // OUTPUT PADDING
  localparam int LAST_W = width_at(LEVELS);

  logic [LAST_W-1:0] root;
  logic [ OUT_W-1:0] pad_r[PAD+1];

  assign root = g_level[LEVELS].node[0];

  if (LAST_W < OUT_W) begin : g_out_extend
    assign pad_r[0] = {{(OUT_W - LAST_W) {root[LAST_W-1]}}, root};
  end else begin : g_out_full
    assign pad_r[0] = root;
  end

  for (genvar stage = 1; stage <= PAD; stage++) begin : g_pad
    always_ff @(posedge i_clk) pad_r[stage] <= pad_r[stage-1];
  end

  assign o_sum = signed'(pad_r[PAD]);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LAT >= 1 || LEVELS == 0)
    else $fatal(1, "zvj_sums_tree needs at least one stage for %0d inputs", N_IN);
    assert (OUT_W >= IN_W)
    else $fatal(1, "zvj_sums_tree output narrower than its inputs");
  end
`endif

endmodule
