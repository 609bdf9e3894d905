// Best K candidates of an event, from a stream of candidate columns.

module zvj_sort_topk
  import zvj_pkg::*;
#(
    parameter int N_IN = 15,
    parameter int K = 12,
    parameter int KEY_W = 29,  // larger key sorts first, unique per event
    parameter int OBJ_W = 30,
    parameter int LATENCY = 19,  // last column beat to its list on o_list
    parameter int GROUP = 0  // lanes per leaf sorter, 0 picks one
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the flags and the tag of the column beat are needed.
    input  col_info_t                       i_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [N_IN-1:0]            i_valid,
    input  logic      [N_IN-1:0][KEY_W-1:0] i_key,
    input  logic      [N_IN-1:0][OBJ_W-1:0] i_obj,
    output logic      [   K-1:0][OBJ_W-1:0] o_list,
    output logic                            o_load,   // first cycle of a new list
    output tag_t                            o_tag
);

  // SHAPE
  localparam int CMP_W = 1 + KEY_W;
  localparam int ELEM_W = CMP_W + OBJ_W;
  localparam int P = 2 ** $clog2(N_IN);
  localparam int K_POW = 2 ** $clog2(K);
  localparam int GROUP_AUTO = (P < K_POW) ? P : K_POW;
  localparam int GROUP_USED = (GROUP == 0) ? GROUP_AUTO : GROUP;
  localparam int GROUP_LG = $clog2(GROUP_USED);
  localparam int NET_DEPTH = GROUP_LG * (GROUP_LG + 1) / 2 + 2 * $clog2(P / GROUP_USED);
  localparam int MIN_LATENCY = NET_DEPTH + 6;
  localparam int SIDE_W = 3 + TAG_W;

  typedef logic [K-1:0][ELEM_W-1:0] list_t;
  typedef logic [K-1:0][CMP_W-1:0] keys_t;
  typedef logic [K-1:0][K-1:0] order_t;
  typedef logic [K-1:0][OBJ_W-1:0] objects_t;

  function automatic keys_t keys_of(list_t list);
    keys_t keys;
    for (int index = 0; index < K; index++) keys[index] = list[index][ELEM_W-1-:CMP_W];
    return keys;
  endfunction

  // INPUT REGISTER
  // An element is {valid, key, object}. Invalid elements are all zero, so
  // they sort last and any OR of them in a merge stays zero.
  logic                        in_valid_r;
  logic                        in_first_r;
  logic                        in_last_r;
  tag_t                        in_tag_r;
  logic [N_IN-1:0][ELEM_W-1:0] lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
      in_last_r  <= 1'b0;
      in_tag_r   <= '0;
    end else begin
      in_valid_r <= i_info.valid;
      in_first_r <= i_info.first;
      in_last_r  <= i_info.last;
      in_tag_r   <= i_info.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < N_IN; lane++) begin
      lane_r[lane] <= (i_info.valid && i_valid[lane]) ? {1'b1, i_key[lane], i_obj[lane]} : '0;
    end
  end

  // COLUMN NETWORK
  logic  [SIDE_W-1:0] side_in;
  logic  [SIDE_W-1:0] side_out;
  logic               col_valid;
  logic               col_first;
  logic               col_last;
  tag_t               col_tag;
  list_t              col_list;

  assign side_in = {in_valid_r, in_first_r, in_last_r, in_tag_r};
  assign {col_valid, col_first, col_last, col_tag} = side_out;

  zvj_sort_net #(
      .N_IN  (N_IN),
      .K     (K),
      .CMP_W (CMP_W),
      .ELEM_W(ELEM_W),
      .GROUP (GROUP_USED),
      .SIDE_W(SIDE_W)
  ) u_net (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_side (side_in),
      .i_lane (lane_r),
      .o_side (side_out),
      .o_list (col_list)
  );

  // RUNNING LISTS
  // Merging a column into a list takes a compare cycle and a select cycle,
  // so columns alternate between two lists by cycle parity. A list starts
  // over on the first column of an event or on a column of another tag,
  // never on a gap in the stream.
  logic         phase_r;
  list_t  [1:0] run_r;
  logic   [1:0] run_live_r;
  tag_t   [1:0] run_tag_r;
  logic   [1:0] clear;
  list_t  [1:0] run_start;
  list_t  [1:0] run_held;
  list_t  [1:0] run_nxt;
  order_t [1:0] col_ahead;

  logic         step_valid_r;
  logic         step_phase_r;
  logic         step_last_r;
  tag_t         step_tag_r;
  logic   [1:0] step_clear_r;
  list_t        step_col_r;
  order_t [1:0] col_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  for (genvar list = 0; list < 2; list++) begin : g_run
    assign clear[list] = col_first || !run_live_r[list] || col_tag != run_tag_r[list];
    assign run_start[list] = clear[list] ? list_t'('0) : run_r[list];

    zvj_sort_rank #(
        .N_A  (K),
        .N_B  (K),
        .CMP_W(CMP_W)
    ) u_rank (
        .i_a      (keys_of(run_start[list])),
        .i_b      (keys_of(col_list)),
        .o_b_ahead(col_ahead[list])
    );

    // The list register is not written between its compare and select
    // cycles, so the select reads it again instead of a copy.
    assign run_held[list] = step_clear_r[list] ? list_t'('0) : run_r[list];

    zvj_sort_merge #(
        .N_A   (K),
        .N_B   (K),
        .N_OUT (K),
        .ELEM_W(ELEM_W)
    ) u_merge (
        .i_a      (run_held[list]),
        .i_b      (step_col_r),
        .i_b_ahead(col_ahead_r[list]),
        .o_list   (run_nxt[list])
    );

    always_ff @(posedge i_clk) begin
      if (step_valid_r && step_phase_r == list) run_r[list] <= run_nxt[list];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        run_live_r[list] <= 1'b0;
        run_tag_r[list]  <= '0;
      end else if (step_valid_r && step_phase_r == list) begin
        run_live_r[list] <= 1'b1;
        run_tag_r[list]  <= step_tag_r;
      end
    end
  end

  // COMPARE TO SELECT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
      step_phase_r <= 1'b0;
      step_last_r  <= 1'b0;
      step_tag_r   <= '0;
      step_clear_r <= '0;
    end else begin
      step_valid_r <= col_valid;
      step_phase_r <= phase_r;
      step_last_r  <= col_last;
      step_tag_r   <= col_tag;
      step_clear_r <= clear;
    end
  end

  always_ff @(posedge i_clk) begin
    step_col_r  <= col_list;
    col_ahead_r <= col_ahead;
  end

  // EVENT MERGE
  // Both lists are complete two cycles after the last column compare. A
  // zero-gap next event writes them no earlier than the end of that cycle.
  logic         fin_go_r;
  tag_t         fin_tag_r;
  list_t  [1:0] fin_in;
  order_t       fin_ahead;
  list_t        fin_a_r;
  list_t        fin_b_r;
  order_t       fin_ahead_r;
  logic         fin_valid_r;
  tag_t         fin_valid_tag_r;
  list_t        final_nxt;
  list_t        final_r;
  logic         final_valid_r;
  tag_t         final_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_go_r        <= 1'b0;
      fin_tag_r       <= '0;
      fin_valid_r     <= 1'b0;
      fin_valid_tag_r <= '0;
      final_valid_r   <= 1'b0;
      final_tag_r     <= '0;
    end else begin
      fin_go_r        <= step_valid_r && step_last_r;
      fin_tag_r       <= step_tag_r;
      fin_valid_r     <= fin_go_r;
      fin_valid_tag_r <= fin_tag_r;
      if (fin_valid_r) begin
        final_valid_r <= 1'b1;
        final_tag_r   <= fin_valid_tag_r;
      end
    end
  end

  for (genvar list = 0; list < 2; list++) begin : g_fin
    assign fin_in[list] = (run_live_r[list] && run_tag_r[list] == fin_tag_r) ? run_r[list] : list_t'('0);
  end

  zvj_sort_rank #(
      .N_A  (K),
      .N_B  (K),
      .CMP_W(CMP_W)
  ) u_fin_rank (
      .i_a      (keys_of(fin_in[0])),
      .i_b      (keys_of(fin_in[1])),
      .o_b_ahead(fin_ahead)
  );

  always_ff @(posedge i_clk) begin
    fin_a_r     <= fin_in[0];
    fin_b_r     <= fin_in[1];
    fin_ahead_r <= fin_ahead;
  end

  zvj_sort_merge #(
      .N_A   (K),
      .N_B   (K),
      .N_OUT (K),
      .ELEM_W(ELEM_W)
  ) u_fin_merge (
      .i_a      (fin_a_r),
      .i_b      (fin_b_r),
      .i_b_ahead(fin_ahead_r),
      .o_list   (final_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (fin_valid_r) final_r <= final_nxt;
  end

  // HOLD
  // The load time comes from a delay line of last-column strobes, not from
  // the merge pipeline, so it is the same for every event and grid.
  logic     [LATENCY-2:0] due_r;
  logic                   load;
  objects_t               hold_r;
  logic                   hold_live_r;
  logic                   load_r;
  tag_t                   hold_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= '0;
    end else begin
      due_r[0] <= i_info.valid && i_info.last;
      for (int stage = 1; stage < LATENCY - 1; stage++) due_r[stage] <= due_r[stage-1];
    end
  end

  assign load = due_r[LATENCY-2];

  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int index = 0; index < K; index++) hold_r[index] <= final_r[index][OBJ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_live_r <= 1'b0;
      load_r      <= 1'b0;
      hold_tag_r  <= '0;
    end else begin
      load_r <= load;
      if (load) begin
        hold_live_r <= 1'b1;
        hold_tag_r  <= final_tag_r;
      end
    end
  end

  assign o_list = hold_live_r ? hold_r : objects_t'('0);
  assign o_load = load_r;
  assign o_tag  = hold_tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic is_sorted(list_t list);
    logic ok = 1'b1;
    for (int index = 0; index < K; index++) begin
      if (!list[index][ELEM_W-1]) ok &= list[index] == '0;
      if (index > 0 && list[index][ELEM_W-1]) begin
        ok &= list[index-1][ELEM_W-1-:CMP_W] > list[index][ELEM_W-1-:CMP_W];
      end
    end
    return ok;
  endfunction

  tag_t due_tag_r[LATENCY-1];

  always_ff @(posedge i_clk) begin
    due_tag_r[0] <= i_info.tag;
    for (int stage = 1; stage < LATENCY - 1; stage++) due_tag_r[stage] <= due_tag_r[stage-1];
  end

  initial begin
    assert (LATENCY >= MIN_LATENCY)
    else
      $fatal(1, "LATENCY %0d is below the %0d cycles of the sort pipeline", LATENCY, MIN_LATENCY);
  end

  column_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_valid |-> is_sorted(col_list));

  for (genvar list = 0; list < 2; list++) begin : g_run_check
    run_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) run_live_r[list] |-> is_sorted(
        run_r[list]
    ));
  end

  final_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_valid_r |-> is_sorted(final_r));

  final_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> final_valid_r && final_tag_r == due_tag_r[LATENCY-2]);

  hold_only_on_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load |=> $stable(hold_r));
`endif

endmodule
