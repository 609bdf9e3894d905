// Concurrent form of the readout_formal checks, for the Verilator run.

module readout_sva (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        o_daq_tvalid,
    input logic        i_daq_tready,
    input logic [63:0] o_daq_tdata,
    input logic        o_daq_tlast,
    input logic        input_legal,
    input logic        hold_ok,
    input logic        data_hold_ok,
    input logic        last_ok,
    input logic        whole_ok,
    input logic        owned_ok,
    input logic        word0_ok,
    input logic        picked_ok,
    input logic        sparse_ok,
    input logic        start_ok,
    input logic        count_ok,
    input logic        busy_ok
);

  // STIMULUS
  m_input_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) input_legal);

  // AXI4-STREAM
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_ok);
  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_hold_ok);
  a_hold_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_tvalid && !i_daq_tready |=> o_daq_tvalid && $stable(
      o_daq_tdata
  ) && $stable(
      o_daq_tlast
  ));
  a_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_ok);
  a_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) whole_ok);
  a_whole_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_tvalid && !(i_daq_tready && o_daq_tlast) |=> o_daq_tvalid);

  // RECORDS
  a_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_ok);
  a_word0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word0_ok);
  a_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) picked_ok);
  a_sparse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sparse_ok);
  a_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_ok);

  // STATUS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_ok);

endmodule

bind readout_formal readout_sva u_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_daq_tvalid(o_daq_tvalid),
    .i_daq_tready(i_daq_tready),
    .o_daq_tdata (o_daq_tdata),
    .o_daq_tlast (o_daq_tlast),
    .input_legal (input_legal),
    .hold_ok     (hold_ok),
    .data_hold_ok(data_hold_ok),
    .last_ok     (last_ok),
    .whole_ok    (whole_ok),
    .owned_ok    (owned_ok),
    .word0_ok    (word0_ok),
    .picked_ok   (picked_ok),
    .sparse_ok   (sparse_ok),
    .start_ok    (start_ok),
    .count_ok    (count_ok),
    .busy_ok     (busy_ok)
);
