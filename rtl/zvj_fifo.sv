// Synchronous FIFO with the head entry and the fill count on its outputs.

module zvj_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4   // a power of two
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push,
    input  logic [      WIDTH-1:0] i_data,
    input  logic                   i_pop,
    output logic                   o_valid,
    output logic [      WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH):0] o_fill
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W:0] FILL_FULL = (PTR_W + 1)'(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [PTR_W-1:0]            head_r;
  logic [PTR_W-1:0]            tail_r;
  logic [  PTR_W:0]            fill_r;
  logic                        empty;
  logic                        full;
  logic                        do_push;
  logic                        do_pop;

  assign empty   = fill_r == '0;
  assign full    = fill_r == FILL_FULL;
  assign do_push = i_push && !full;
  assign do_pop  = i_pop && !empty;

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      fill_r <= '0;
    end else begin
      if (do_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (do_pop) begin
        head_r <= head_r + 1'b1;
      end
      fill_r <= fill_r + (PTR_W + 1)'(do_push) - (PTR_W + 1)'(do_pop);
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (do_push) begin
      entry_r[tail_r] <= i_data;
    end
  end

  assign o_valid = !empty;
  assign o_data  = entry_r[head_r];
  assign o_fill  = fill_r;

  // ASSERTIONS
  if (DEPTH < 2 || DEPTH != 2 ** PTR_W || WIDTH < 1) begin : g_bad_size
    $error("zvj_fifo depth must be a power of two, at least 2");
  end

`ifndef SYNTHESIS
  logic [PTR_W-1:0] span;

  assign span = tail_r - head_r;

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full);
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty);
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_FULL);
  a_fill_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r == {1'b0, span} || (full && span == '0));
`endif

endmodule
