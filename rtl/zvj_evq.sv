// Event-info queue between the lane receiver and the frame sender.

module zvj_evq
  import zvj_pkg::*;
#(
    parameter int DEPTH = EV_DEPTH
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_push,
    input  event_info_t i_info,
    input  logic        i_pop,
    output logic        o_valid,
    output event_info_t o_info
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W:0] FILL_FULL = (PTR_W + 1)'(DEPTH);

  event_info_t [DEPTH-1:0] entry_r;
  logic        [PTR_W-1:0] head_r;
  logic        [PTR_W-1:0] tail_r;
  logic        [  PTR_W:0] fill_r;
  logic                    empty;
  logic                    full;
  logic                    do_push;
  logic                    do_pop;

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
      entry_r[tail_r] <= i_info;
    end
  end

  assign o_valid = !empty;
  assign o_info  = entry_r[head_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && DEPTH == 2 ** PTR_W)
    else $fatal(1, "zvj_evq depth must be a power of two");
  end

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full);
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty);
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_FULL);
`endif

endmodule
