// Pipelined top-K reduction of one column of sort candidates.

module zvj_sort_net #(
    parameter int N_IN = 15,
    parameter int K = 12,
    parameter int CMP_W = 30,  // compare field, top bits of an element
    parameter int ELEM_W = 60,
    parameter int GROUP = 16,  // lanes per leaf sorter, a power of two
    parameter int SIDE_W = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [SIDE_W-1:0]             i_side,
    input  logic [  N_IN-1:0][ELEM_W-1:0] i_lane,
    output logic [SIDE_W-1:0]             o_side,
    output logic [     K-1:0][ELEM_W-1:0] o_list
);

  // SHAPE
  localparam int P = 2 ** $clog2(N_IN);
  localparam int GROUP_LG = $clog2(GROUP);
  localparam int N_GROUP = P / GROUP;
  localparam int LEAF_DEPTH = GROUP_LG * (GROUP_LG + 1) / 2;
  localparam int TREE_LEVELS = $clog2(N_GROUP);
  localparam int DEPTH = LEAF_DEPTH + 2 * TREE_LEVELS;

  function automatic int block_size(int level);
    int count = 0;
    int size = 0;
    for (int a = 1; a <= GROUP_LG; a++) begin
      for (int b = a - 1; b >= 0; b--) begin
        if (count == level) size = 1 << a;
        count++;
      end
    end
    return size;
  endfunction

  function automatic int block_stride(int level);
    int count = 0;
    int stride = 0;
    for (int a = 1; a <= GROUP_LG; a++) begin
      for (int b = a - 1; b >= 0; b--) begin
        if (count == level) stride = 1 << b;
        count++;
      end
    end
    return stride;
  endfunction

  function automatic int list_size(int level);
    int size = (GROUP < K) ? GROUP : K;
    for (int step = 0; step < level; step++) size = (2 * size < K) ? 2 * size : K;
    return size;
  endfunction

  // LANE PADDING
  logic [P-1:0][ELEM_W-1:0] lanes;

  for (genvar index = 0; index < P; index++) begin : g_lane
    if (index < N_IN) begin : g_used
      assign lanes[index] = i_lane[index];
    end else begin : g_pad
      assign lanes[index] = '0;
    end
  end

  // LEAF SORTERS
  // Bitonic sort in the form without direction changes: the first level of
  // every block size compares mirrored positions. The larger element always
  // goes to the lower index, and blocks never cross a group boundary.
  for (genvar level = 0; level <= LEAF_DEPTH; level++) begin : g_leaf
    // The last level keeps only the best K of each group. Synthesis removes
    // the compare-exchanges that feed nothing but the dropped positions.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [P-1:0][ELEM_W-1:0] node;
    /* verilator lint_on UNUSEDSIGNAL */

    if (level == 0) begin : g_in
      assign node = lanes;
    end else begin : g_exchange
      localparam int SIZE = block_size(level - 1);
      localparam int STRIDE = block_stride(level - 1);

      logic [P-1:0][ELEM_W-1:0] prev;
      logic [P-1:0][ELEM_W-1:0] node_nxt;
      logic [P-1:0][ELEM_W-1:0] node_r;

      assign prev = g_leaf[level-1].node;

      for (genvar index = 0; index < P; index++) begin : g_wire
        localparam int PARTNER = (2 * STRIDE == SIZE) ? (index ^ (SIZE - 1)) : (index ^ STRIDE);

        if (index < PARTNER) begin : g_pair
          logic swap;

          assign swap = prev[PARTNER][ELEM_W-1-:CMP_W] > prev[index][ELEM_W-1-:CMP_W];
          assign node_nxt[index] = swap ? prev[PARTNER] : prev[index];
          assign node_nxt[PARTNER] = swap ? prev[index] : prev[PARTNER];
        end
      end

      always_ff @(posedge i_clk) node_r <= node_nxt;

      assign node = node_r;
    end
  end

  // MERGE TREE
  // Each level merges pairs of sorted lists in two stages, a compare matrix
  // and then a select, and keeps the best K.
  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_tree
    localparam int COUNT = N_GROUP >> level;
    localparam int SIZE = list_size(level);

    logic [COUNT-1:0][SIZE-1:0][ELEM_W-1:0] list;

    if (level == 0) begin : g_leaves
      for (genvar group = 0; group < COUNT; group++) begin : g_group
        assign list[group] = g_leaf[LEAF_DEPTH].node[group*GROUP+:SIZE];
      end
    end else begin : g_merge
      localparam int PREV = list_size(level - 1);

      for (genvar group = 0; group < COUNT; group++) begin : g_group
        logic [PREV-1:0][ELEM_W-1:0] a;
        logic [PREV-1:0][ELEM_W-1:0] b;
        logic [PREV-1:0][ CMP_W-1:0] a_key;
        logic [PREV-1:0][ CMP_W-1:0] b_key;
        logic [PREV-1:0][  PREV-1:0] b_ahead;
        logic [PREV-1:0][ELEM_W-1:0] a_r;
        logic [PREV-1:0][ELEM_W-1:0] b_r;
        logic [PREV-1:0][  PREV-1:0] b_ahead_r;
        logic [SIZE-1:0][ELEM_W-1:0] list_nxt;
        logic [SIZE-1:0][ELEM_W-1:0] list_r;

        assign a = g_tree[level-1].list[2*group];
        assign b = g_tree[level-1].list[2*group+1];

        for (genvar index = 0; index < PREV; index++) begin : g_key
          assign a_key[index] = a[index][ELEM_W-1-:CMP_W];
          assign b_key[index] = b[index][ELEM_W-1-:CMP_W];
        end

        zvj_sort_rank #(
            .N_A  (PREV),
            .N_B  (PREV),
            .CMP_W(CMP_W)
        ) u_rank (
            .i_a      (a_key),
            .i_b      (b_key),
            .o_b_ahead(b_ahead)
        );

        always_ff @(posedge i_clk) begin
          a_r       <= a;
          b_r       <= b;
          b_ahead_r <= b_ahead;
        end

        zvj_sort_merge #(
            .N_A   (PREV),
            .N_B   (PREV),
            .N_OUT (SIZE),
            .ELEM_W(ELEM_W)
        ) u_merge (
            .i_a      (a_r),
            .i_b      (b_r),
            .i_b_ahead(b_ahead_r),
            .o_list   (list_nxt)
        );

        always_ff @(posedge i_clk) list_r <= list_nxt;

        assign list[group] = list_r;
      end
    end
  end

  // OUTPUT
  localparam int OUT_SIZE = list_size(TREE_LEVELS);

  if (OUT_SIZE < K) begin : g_out_pad
    assign o_list[OUT_SIZE-1:0] = g_tree[TREE_LEVELS].list[0];
    assign o_list[K-1:OUT_SIZE] = '0;
  end else begin : g_out_full
    assign o_list = g_tree[TREE_LEVELS].list[0];
  end

  // SIDEBAND
  // Valid flags and tags ride here, so they are reset.
  logic [DEPTH-1:0][SIDE_W-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
    end else begin
      side_r[0] <= i_side;
      for (int stage = 1; stage < DEPTH; stage++) side_r[stage] <= side_r[stage-1];
    end
  end

  assign o_side = side_r[DEPTH-1];

  // ASSERTIONS
  initial begin
    assert (GROUP >= 2 && GROUP <= P && 2 ** GROUP_LG == GROUP)
    else $fatal(1, "GROUP must be a power of two from 2 to %0d", P);
  end

endmodule
