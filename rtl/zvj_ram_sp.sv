// Single-port RAM with one read or one write per cycle.

module zvj_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

`ifdef ZVJ_ASAP7_MACROS

  // ASAP7 FAKERAM
  localparam int MACRO_W = 256;
  localparam int SMALL_DEPTH = 64;
  localparam int SMALL_ADDR_W = 6;
  localparam int LARGE_DEPTH = 256;
  localparam int LARGE_ADDR_W = 8;

  if (WIDTH != MACRO_W) begin : g_bad_width
    $error("zvj_ram_sp: no ASAP7 macro of this width");
  end

  if (DEPTH <= SMALL_DEPTH) begin : g_small
    logic [SMALL_ADDR_W-1:0] addr_small;

    always_comb begin
      addr_small = '0;
      addr_small[$clog2(DEPTH)-1:0] = i_addr;
    end

    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(addr_small),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_large
    localparam int TILES = (DEPTH + LARGE_DEPTH - 1) / LARGE_DEPTH;
    localparam int TILE_W = (TILES > 1) ? $clog2(TILES) : 1;

    logic [TILE_W+LARGE_ADDR_W-1:0]            addr_wide;
    logic [             TILE_W-1:0]            tile;
    logic [             TILE_W-1:0]            read_tile_r;
    logic [              TILES-1:0][WIDTH-1:0] tile_rdata;

    always_comb begin
      addr_wide = '0;
      addr_wide[$clog2(DEPTH)-1:0] = i_addr;
    end

    assign tile = addr_wide[TILE_W+LARGE_ADDR_W-1:LARGE_ADDR_W];

    for (genvar index = 0; index < TILES; index++) begin : g_tile
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en && tile == TILE_W'(unsigned'(index))),
          .we_in  (i_we),
          .addr_in(addr_wide[LARGE_ADDR_W-1:0]),
          .wd_in  (i_wdata),
          .rd_out (tile_rdata[index])
      );
    end

    // The output of a tile that was not read is undefined, so the read
    // data is taken from the tile that was enabled in the previous cycle.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_tile_r <= tile;
      end
    end

    assign o_rdata = tile_rdata[read_tile_r];
  end

`else

  // BEHAVIOURAL ARRAY
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end

`endif

  // ASSERTIONS
  // The wrapper has no reset, so the address and written-row checks sit in
  // the user, where commands before the first reset can be ignored.
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "zvj_ram_sp size out of range");
  end
`endif

endmodule
