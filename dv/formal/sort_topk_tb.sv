// Random event stream for the sort_topk_formal checks.

module sort_topk_tb
  import zvj_pkg::*;
#(
    parameter int N_IN = 3,
    parameter int K = 2,
    parameter int KEY_W = 4,
    parameter int PAY_W = 2,
    parameter int LATENCY = 9,
    parameter int CYCLES = 200000
);

  localparam int KEYS = 2 ** KEY_W - 1;  // key 0 is never used

  logic                                   clk;
  logic                                   rst_n;
  col_info_t                              info;
  logic      [ N_IN-1:0]                  valid;
  logic      [ N_IN-1:0][      KEY_W-1:0] key;
  logic      [ N_IN-1:0][      PAY_W-1:0] pay;
  logic      [KEY_W-1:0]                  chosen;
  // The list is checked inside the harness.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    K-1:0][KEY_W+PAY_W-1:0] list;
  logic                                   load;
  /* verilator lint_on UNUSEDSIGNAL */

  sort_topk_formal #(
      .N_IN    (N_IN),
      .K       (K),
      .KEY_W   (KEY_W),
      .PAY_W   (PAY_W),
      .LATENCY (LATENCY),
      .MAX_COLS(255)
  ) u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_info      (info),
      .i_valid     (valid),
      .i_key       (key),
      .i_pay       (pay),
      .i_chosen_key(chosen),
      .o_list      (list),
      .o_load      (load)
  );

  initial clk = 1'b0;

  always #5 clk = !clk;

  // STIMULUS
  int   pool         [KEYS];
  int   used;
  int   columns_left;
  int   gap_left;
  tag_t tag;
  int   events;
  int   kept;
  int   dropped;

  task automatic shuffle();
    for (int index = 0; index < KEYS; index++) pool[index] = index + 1;
    for (int index = KEYS - 1; index > 0; index--) begin
      int swap = pool[index];
      logic [KEY_W-1:0] other = KEY_W'($urandom_range(index));
      pool[index] = pool[other];
      pool[other] = swap;
    end
    used = 0;
  endtask

  task automatic drive_idle();
    info  = '0;
    valid = N_IN'($urandom);
    key   = {N_IN{KEY_W'($urandom)}};
    pay   = {N_IN{PAY_W'($urandom)}};
  endtask

  task automatic drive_column(logic first, logic last);
    info       = '0;
    info.valid = 1'b1;
    info.first = first;
    info.last  = last;
    info.tag   = tag;
    for (int lane = 0; lane < N_IN; lane++) begin
      valid[lane] = used < KEYS && $urandom_range(3) != 0;
      key[lane]   = valid[lane] ? KEY_W'(pool[used]) : KEY_W'($urandom);
      pay[lane]   = PAY_W'($urandom);
      if (valid[lane]) used++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    drive_idle();
    chosen       = '0;
    tag          = '0;
    columns_left = 0;
    gap_left     = 0;
    events       = 0;
    kept         = 0;
    dropped      = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (columns_left > 0) begin
        drive_column(1'b0, columns_left == 1);
        columns_left--;
        if (columns_left == 0) gap_left = $urandom_range(4);
      end else if (gap_left > 0) begin
        drive_idle();
        gap_left--;
      end else begin
        shuffle();
        tag = tag + 1'b1;
        columns_left = $urandom_range(8, 1);
        chosen = $urandom_range(3) == 0 ? KEY_W'($urandom) : KEY_W'(pool[$urandom_range(2*N_IN)]);
        drive_column(1'b1, 1'b0);
        events++;
      end
      @(negedge clk);
      if (u_harness.due.valid && u_harness.chosen_kept) kept++;
      if (u_harness.due.valid && u_harness.due.present && !u_harness.chosen_kept) dropped++;
    end

    $display("sort_topk_tb: %0d events, chosen key kept %0d, dropped %0d", events, kept, dropped);
    if (kept == 0 || dropped == 0) $fatal(1, "sort_topk_tb: a check never fired");
    $finish;
  end

endmodule
