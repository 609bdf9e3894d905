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

  logic [PTR_W:0] fill;

  zvj_fifo #(
      .WIDTH($bits(event_info_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_info),
      .i_pop  (i_pop),
      .o_valid(o_valid),
      .o_data (o_info),
      .o_fill (fill)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (fill != '0));
`endif

endmodule
