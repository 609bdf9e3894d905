// Pipelined signed carry-save adder tree with a fixed latency.

module zvj_sums_tree #(
    parameter int N_IN  = 36,
    parameter int IN_W  = 33,
    parameter int OUT_W = 39,
    parameter int LAT   = 2    // register stages, input to o_sum
) (
    input  logic                              i_clk,
    input  logic        [ N_IN-1:0][IN_W-1:0] i_data,  // two's complement
    output logic signed [OUT_W-1:0]           o_sum
);

  // TREE SHAPE
  // Every level turns each group of three vectors into a sum and a carry
  // vector, until two are left for the one carry-propagate add. All vectors
  // are OUT_W wide and taken modulo 2^OUT_W, which is exact because the
  // caller sizes OUT_W for the final result.
  function automatic int count_at(int level);
    int count = N_IN;
    for (int step = 0; step < level; step++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int compress_levels();
    int levels = 0;
    while (count_at(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int LEVELS = compress_levels();
  localparam int REG_LEVELS = (LAT - 1 < LEVELS) ? LAT - 1 : LEVELS;
  localparam int PAD = LAT - 1 - REG_LEVELS;
  localparam int ROOT_COUNT = count_at(LEVELS);

  // The carry-propagate add has a stage of its own. The compression levels
  // share the stages before it evenly.
  function automatic bit registered_at(int level);
    return (level * REG_LEVELS) / LEVELS != ((level - 1) * REG_LEVELS) / LEVELS;
  endfunction

  // COMPRESSION
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = count_at(level);

    logic [COUNT-1:0][OUT_W-1:0] node;

    if (level == 0) begin : g_in
      for (genvar index = 0; index < N_IN; index++) begin : g_extend
        assign node[index] = unsigned'(OUT_W'(signed'(i_data[index])));
      end
    end else begin : g_compress
      localparam int PREV_COUNT = count_at(level - 1);
      localparam int TRIPLES = PREV_COUNT / 3;

      logic [PREV_COUNT-1:0][OUT_W-1:0] operand;
      logic [COUNT-1:0][OUT_W-1:0] reduced;

      assign operand = g_level[level-1].node;

      for (genvar index = 0; index < TRIPLES; index++) begin : g_triple
        logic [OUT_W-1:0] first;
        logic [OUT_W-1:0] second;
        logic [OUT_W-1:0] third;
        logic [OUT_W-1:0] majority;

        assign first = operand[3*index];
        assign second = operand[3*index+1];
        assign third = operand[3*index+2];
        assign majority = (first & second) | (first & third) | (second & third);
        assign reduced[2*index] = first ^ second ^ third;
        assign reduced[2*index+1] = majority << 1;
      end

      for (genvar index = 3 * TRIPLES; index < PREV_COUNT; index++) begin : g_pass
        assign reduced[index-TRIPLES] = operand[index];
      end

      if (registered_at(level)) begin : g_reg
        always_ff @(posedge i_clk) node <= reduced;
      end else begin : g_comb
        assign node = reduced;
      end
    end
  end

  // FINAL ADD
  logic [OUT_W-1:0] root;
  logic [OUT_W-1:0] sum_r[PAD+1];

  if (ROOT_COUNT == 2) begin : g_root_pair
    assign root = g_level[LEVELS].node[0] + g_level[LEVELS].node[1];
  end else begin : g_root_single
    assign root = g_level[LEVELS].node[0];
  end

  always_ff @(posedge i_clk) sum_r[0] <= root;

  for (genvar stage = 1; stage <= PAD; stage++) begin : g_pad
    always_ff @(posedge i_clk) sum_r[stage] <= sum_r[stage-1];
  end

  assign o_sum = signed'(sum_r[PAD]);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LAT >= 1)
    else $fatal(1, "zvj_sums_tree needs at least one stage");
    assert (N_IN >= 1 && OUT_W >= IN_W)
    else $fatal(1, "zvj_sums_tree needs an input and an output at least as wide");
  end
`endif

endmodule
