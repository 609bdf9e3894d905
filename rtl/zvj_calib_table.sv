// Gain and tower-mask tables of the calibration stage.

module zvj_calib_table
  import zvj_pkg::*;
#(
    parameter  int N_ETA       = zvj_pkg::N_ETA,
    parameter  int N_PHI       = zvj_pkg::N_PHI,
    localparam int ETA_INDEX_W = (N_ETA > 1) ? $clog2(N_ETA) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // REGISTER PORT
    input  table_req_t                   i_table,
    output logic       [           31:0] o_table_rdata,
    // COLUMN READ
    input  logic       [ETA_INDEX_W-1:0] i_eta_index,
    output logic       [           11:0] o_gain_em,
    output logic       [           11:0] o_gain_had,
    output logic       [      N_PHI-1:0] o_mask
);

  // WIDTHS AND RESET VALUES
  localparam int GAIN_W = 12;
  localparam int MASK_ROW_W = 64;  // two words per lane
  localparam logic [GAIN_W-1:0] GAIN_RESET = 12'h400;
  localparam logic [N_ETA-1:0][GAIN_W-1:0] GAIN_TABLE_RESET = '{default: GAIN_RESET};

  // ADDRESS MAP, word address PADDR[11:2]
  localparam logic [3:0] GAIN_PAGE = 4'b0001;  // PADDR 0x100
  localparam logic [1:0] MASK_PAGE = 2'b01;  // PADDR 0x400

  // STORAGE
  logic [N_ETA-1:0][GAIN_W-1:0] gain_em_r;
  logic [N_ETA-1:0][GAIN_W-1:0] gain_em_nxt;
  logic [N_ETA-1:0][GAIN_W-1:0] gain_had_r;
  logic [N_ETA-1:0][GAIN_W-1:0] gain_had_nxt;
  logic [N_PHI-1:0][ N_ETA-1:0] mask_r;
  logic [N_PHI-1:0][ N_ETA-1:0] mask_nxt;
  logic [     31:0]             rdata_r;

  // DECODE
  logic [      5:0]             gain_index;
  logic [      6:0]             mask_lane;
  logic                         mask_half;
  logic                         gain_hit;
  logic                         mask_hit;

  assign gain_index = i_table.addr[5:0];
  assign mask_lane  = i_table.addr[7:1];
  assign mask_half  = i_table.addr[0];
  assign gain_hit   = i_table.addr[9:6] == GAIN_PAGE && int'(gain_index) < N_ETA;
  assign mask_hit   = i_table.addr[9:8] == MASK_PAGE && int'(mask_lane) < N_PHI;

  // BYTE STROBES
  logic [GAIN_W-1:0] em_strobe;
  logic [GAIN_W-1:0] had_strobe;
  logic [ N_ETA-1:0] mask_write_bits;  // eta bits of the addressed half under a strobe
  logic [ N_ETA-1:0] mask_write_data;

  always_comb begin
    em_strobe  = {{4{i_table.wstrb[1]}}, {8{i_table.wstrb[0]}}};
    had_strobe = {{4{i_table.wstrb[3]}}, {8{i_table.wstrb[2]}}};

    for (int eta = 0; eta < N_ETA; eta++) begin
      mask_write_bits[eta] = int'(mask_half) == eta / 32 && i_table.wstrb[(eta%32)/8];
      mask_write_data[eta] = i_table.wdata[eta%32];
    end
  end

  // WRITE
  always_comb begin
    gain_em_nxt  = gain_em_r;
    gain_had_nxt = gain_had_r;
    mask_nxt     = mask_r;

    for (int eta = 0; eta < N_ETA; eta++) begin
      if (i_table.write && gain_hit && int'(gain_index) == eta) begin
        gain_em_nxt[eta]  = (gain_em_r[eta] & ~em_strobe) | (i_table.wdata[11:0] & em_strobe);
        gain_had_nxt[eta] = (gain_had_r[eta] & ~had_strobe) | (i_table.wdata[27:16] & had_strobe);
      end
    end

    for (int lane = 0; lane < N_PHI; lane++) begin
      if (i_table.write && mask_hit && int'(mask_lane) == lane) begin
        mask_nxt[lane] = (mask_r[lane] & ~mask_write_bits) | (mask_write_data & mask_write_bits);
      end
    end
  end

  // READ
  logic [MASK_ROW_W-1:0] mask_row;  // zero past N_ETA
  logic [          31:0] read_word;

  always_comb begin
    mask_row  = '0;
    read_word = '0;

    for (int lane = 0; lane < N_PHI; lane++) begin
      if (int'(mask_lane) == lane) mask_row[N_ETA-1:0] = mask_r[lane];
    end

    if (mask_hit) begin
      read_word = mask_half ? mask_row[63:32] : mask_row[31:0];
    end

    for (int eta = 0; eta < N_ETA; eta++) begin
      if (gain_hit && int'(gain_index) == eta) begin
        read_word[11:0]  = gain_em_r[eta];
        read_word[27:16] = gain_had_r[eta];
      end
    end
  end

  // REGISTERS
  // A write still in the port while reset is low is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_em_r  <= GAIN_TABLE_RESET;
      gain_had_r <= GAIN_TABLE_RESET;
      mask_r     <= '0;
      rdata_r    <= '0;
    end else begin
      gain_em_r  <= gain_em_nxt;
      gain_had_r <= gain_had_nxt;
      mask_r     <= mask_nxt;
      if (i_table.read) rdata_r <= read_word;
    end
  end

  assign o_table_rdata = rdata_r;

  // COLUMN READ
  assign o_gain_em = gain_em_r[i_eta_index];
  assign o_gain_had = gain_had_r[i_eta_index];

  always_comb begin
    for (int lane = 0; lane < N_PHI; lane++) o_mask[lane] = mask_r[lane][i_eta_index];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int GAIN_BASE = 'h100;
  localparam int MASK_BASE = 'h400;
  localparam logic [N_ETA-1:0][GAIN_W-1:0] GAIN_MAP_RESET = '{default: 12'h400};
  localparam logic [31:0] GAIN_FIELDS = 32'h0FFF_0FFF;
  localparam logic [MASK_ROW_W-1:0] MASK_FIELDS = {MASK_ROW_W{1'b1}} >> (MASK_ROW_W - N_ETA);

  function automatic logic [31:0] byte_merge(logic [31:0] old_word, logic [31:0] new_word,
                                             logic [3:0] strobe);
    logic [31:0] merged = old_word;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strobe[byte_index]) merged[8*byte_index+:8] = new_word[8*byte_index+:8];
    end
    return merged;
  endfunction

  logic                  rst_n_r;  // the cycle before was out of reset
  logic [N_ETA-1:0]      gain_addressed;
  logic [N_PHI-1:0][1:0] mask_addressed;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // EXPECTED ENTRIES
  // Every entry is rebuilt from the byte addresses of the register map,
  // independently of the decode above, and compared in the cycle after.
  // The expected value is held in a flop because Verilator returns a stale
  // $past of a net declared inside a generate block.
  for (genvar eta = 0; eta < N_ETA; eta++) begin : g_gain_check
    localparam logic [TABLE_ADDR_W-1:0] WORD = TABLE_ADDR_W'((GAIN_BASE + 4 * eta) >> 2);

    logic [ 3:0] strobe;
    logic [31:0] entry;
    logic [31:0] entry_nxt;
    logic [31:0] entry_expect_r;

    assign gain_addressed[eta] = i_table.addr == WORD;
    assign strobe = (i_table.write && gain_addressed[eta]) ? i_table.wstrb : 4'h0;
    assign entry = {4'h0, gain_had_r[eta], 4'h0, gain_em_r[eta]};
    assign entry_nxt = byte_merge(entry, i_table.wdata, strobe) & GAIN_FIELDS;

    always_ff @(posedge i_clk) entry_expect_r <= entry_nxt;

    a_gain_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_r |-> entry == entry_expect_r);
  end

  for (genvar lane = 0; lane < N_PHI; lane++) begin : g_mask_check
    localparam logic [TABLE_ADDR_W-1:0] WORD_LOW = TABLE_ADDR_W'((MASK_BASE + 8 * lane) >> 2);
    localparam logic [TABLE_ADDR_W-1:0] WORD_HIGH = TABLE_ADDR_W'((MASK_BASE + 8 * lane + 4) >> 2);

    logic [           3:0] strobe_low;
    logic [           3:0] strobe_high;
    logic [MASK_ROW_W-1:0] row;
    logic [MASK_ROW_W-1:0] row_nxt;
    logic [MASK_ROW_W-1:0] row_expect_r;

    assign mask_addressed[lane][0] = i_table.addr == WORD_LOW;
    assign mask_addressed[lane][1] = i_table.addr == WORD_HIGH;
    assign strobe_low = (i_table.write && mask_addressed[lane][0]) ? i_table.wstrb : 4'h0;
    assign strobe_high = (i_table.write && mask_addressed[lane][1]) ? i_table.wstrb : 4'h0;

    always_comb begin
      row = '0;
      row[N_ETA-1:0] = mask_r[lane];
      row_nxt = {byte_merge(row[63:32], i_table.wdata, strobe_high),
                 byte_merge(row[31:0], i_table.wdata, strobe_low)} & MASK_FIELDS;
    end

    always_ff @(posedge i_clk) row_expect_r <= row_nxt;

    a_mask_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_r |-> row == row_expect_r);
  end

  // The formatter splits $past arguments over several lines, so the
  // properties are kept out of its reach.
  // verilog_format: off
  a_write_read_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_table.write && i_table.read));

  a_write_mapped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table.write |-> gain_addressed != '0 || mask_addressed != '0);

  a_read_mapped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table.read |-> gain_addressed != '0 || mask_addressed != '0);

  a_rdata_after_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_r && !$past(i_table.read) |-> $stable(o_table_rdata));

  a_reset_values : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rst_n_r |-> gain_em_r == GAIN_MAP_RESET && gain_had_r == GAIN_MAP_RESET
          && mask_r == '0 && o_table_rdata == '0);
  // verilog_format: on
`endif

endmodule
