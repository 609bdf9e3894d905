// DAQ record streamer from derandomizer rows to AXI4-Stream words.

module zvj_readout_stream #(
    parameter int ROWS    = 5,   // rows of 256 bits per record
    parameter int DEPTH   = 4,   // row buffer entries
    parameter int COUNT_W = 12
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // ROWS FROM THE DERANDOMIZER
    input  logic               i_row_valid,
    input  logic [      255:0] i_row_data,
    input  logic [COUNT_W-1:0] i_row_count,
    output logic               o_space,
    // AXI4-STREAM
    output logic               o_daq_tvalid,
    input  logic               i_daq_tready,
    output logic [       63:0] o_daq_tdata,
    output logic               o_daq_tlast,
    output logic               o_record_done
);

  localparam int ROW_W = 256;
  localparam int WORD_W = 64;
  localparam int WORDS_PER_ROW = ROW_W / WORD_W;
  localparam int WORDS = 1 + ROWS * WORDS_PER_ROW;
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W:0] FILL_DEPTH = (PTR_W + 1)'(unsigned'(DEPTH));
  localparam logic [7:0] RECORD_MARKER = 8'h5A;
  localparam logic [PTR_W:0] FILL_START = (PTR_W + 1)'(2);
  localparam logic [1:0] LAST_LANE = 2'(unsigned'(WORDS_PER_ROW - 1));
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(WORDS - 1);

  // ROW BUFFER
  logic [  ROW_W-1:0] head_row;
  logic [COUNT_W-1:0] head_count;
  logic               head_valid;
  logic [    PTR_W:0] fill;
  logic               pop;

  zvj_fifo #(
      .WIDTH(ROW_W + COUNT_W),
      .DEPTH(DEPTH)
  ) u_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_row_valid),
      .i_data ({i_row_count, i_row_data}),
      .i_pop  (pop),
      .o_valid(head_valid),
      .o_data ({head_count, head_row}),
      .o_fill (fill)
  );

  // The row arriving now has been counted against the space since its read
  // was issued, so a read is issued only with room for it and this one.
  assign o_space = fill + (PTR_W + 1)'(i_row_valid) < FILL_DEPTH;

  // WORD SELECT
  logic [WORD_INDEX_W-1:0] word_r;
  logic [             1:0] lane;
  logic [      WORD_W-1:0] word_data;
  logic                    load;

  assign lane = word_r[1:0] - 2'd1;

  always_comb begin
    if (word_r == '0) begin
      word_data = {RECORD_MARKER, head_row[47:40], head_count, head_row[11:0], head_row[39:16]};
    end else begin
      word_data = head_row[32'(lane)*unsigned'(WORD_W)+:WORD_W];
    end
  end

  // A record starts with two rows buffered, so a burst of copy writes on
  // the derandomizer port cannot stall it after its fifth word.
  assign load = (word_r == '0 ? fill >= FILL_START : head_valid) && (!o_daq_tvalid || i_daq_tready);
  assign pop = load && word_r != '0 && lane == LAST_LANE;

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r       <= '0;
      o_daq_tvalid <= 1'b0;
      o_daq_tlast  <= 1'b0;
    end else if (load) begin
      word_r       <= (word_r == LAST_WORD) ? '0 : word_r + 1'b1;
      o_daq_tvalid <= 1'b1;
      o_daq_tlast  <= word_r == LAST_WORD;
    end else if (i_daq_tready) begin
      o_daq_tvalid <= 1'b0;
      o_daq_tlast  <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_daq_tdata <= word_data;
    end
  end

  assign o_record_done = o_daq_tvalid && i_daq_tready && o_daq_tlast;

  // ASSERTIONS
  if (WORDS_PER_ROW != 4) begin : g_bad_row
    $error("zvj_readout_stream rows must hold four words");
  end

`ifndef SYNTHESIS
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_tvalid && !i_daq_tready |=> $stable(
      o_daq_tdata
  ) && $stable(
      o_daq_tlast
  ));
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_daq_tvalid && !i_daq_tready |=> o_daq_tvalid);
`endif

endmodule
