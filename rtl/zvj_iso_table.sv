// One isolation table in flops, with a register-port word access and a row read per column.

module zvj_iso_table
  import zvj_pkg::*;
#(
    parameter int INDEX_W = $clog2(ISO_ETA_BINS * ISO_ET_BINS),
    parameter int ROW_W   = $clog2(ISO_ETA_BINS),
    parameter int STRB_W  = ISO_W / 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // ENTRY WRITE
    input  logic                              i_write,
    input  logic [    INDEX_W-1:0]            i_write_index,
    input  logic [      ISO_W-1:0]            i_write_data,
    input  logic [     STRB_W-1:0]            i_write_strb,
    // ENTRY READ
    input  logic                              i_read,
    input  logic [    INDEX_W-1:0]            i_read_index,
    output logic [      ISO_W-1:0]            o_read_data,
    // ROW READ
    input  logic [      ROW_W-1:0]            i_row,
    output logic [ISO_ET_BINS-1:0][ISO_W-1:0] o_row
);

  localparam int BIN_W = $clog2(ISO_ET_BINS);
  localparam logic [ISO_W-1:0] ENTRY_RESET = 16'hFFFF;

  typedef logic [ISO_W-1:0] iso_t;
  typedef logic [ISO_ET_BINS-1:0][ISO_W-1:0] iso_row_t;
  typedef iso_row_t [ISO_ETA_BINS-1:0] iso_table_t;

  localparam iso_table_t TABLE_RESET = iso_table_t'({(ISO_ETA_BINS * ISO_ET_BINS) {ENTRY_RESET}});

  // INDEX FIELDS
  // An entry index is 16 r + b, so the row is the upper field.
  logic [ROW_W-1:0] write_row;
  logic [BIN_W-1:0] write_bin;
  logic [ROW_W-1:0] read_row;
  logic [BIN_W-1:0] read_bin;

  assign {write_row, write_bin} = i_write_index;
  assign {read_row, read_bin}   = i_read_index;

  // STROBED MERGE
  iso_table_t             table_r;
  logic       [ISO_W-1:0] strobe_mask;
  logic       [ISO_W-1:0] write_merged;

  always_comb begin
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{i_write_strb[byte_index]}};
    end
  end

  assign write_merged = (table_r[write_row][write_bin] & ~strobe_mask)
                      | (i_write_data & strobe_mask);

  // TABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r <= TABLE_RESET;
    end else if (i_write) begin
      table_r[write_row][write_bin] <= write_merged;
    end
  end

  // READS
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      o_read_data <= table_r[read_row][read_bin];
    end
  end

  always_ff @(posedge i_clk) begin
    o_row <= table_r[i_row];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ISO_ETA_BINS == 2 ** ROW_W && ISO_ET_BINS == 2 ** BIN_W && INDEX_W == ROW_W + BIN_W)
    else $fatal(1, "isolation table sides must be powers of two that fill the entry index");
    assert (STRB_W * 8 == ISO_W)
    else $fatal(1, "ISO_W must be whole bytes");
  end

  logic check_live;  // the previous cycle was out of reset
  iso_t read_entry;
  iso_row_t index_row;

  // The selects are made outside the properties because $past of a
  // variable select does not build in Verilator.
  assign read_entry = table_r[read_row][read_bin];
  assign index_row  = table_r[i_row];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_live <= 1'b0;
    end else begin
      check_live <= 1'b1;
    end
  end

  // The formatter splits $past arguments over several lines, so the
  // properties are kept out of its reach.
  // verilog_format: off
  a_write_read_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_write && i_read));

  a_read_data_holds : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_live && !$past(i_read) |-> $stable(o_read_data));

  a_read_word : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read |=> o_read_data == $past(read_entry));

  a_write_merged : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |=> table_r[$past(write_row)][$past(write_bin)] == $past(write_merged));

  a_table_holds : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_write |=> $stable(table_r));

  a_row_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_live |-> o_row == $past(index_row));
  // verilog_format: on
`endif

endmodule
