// Two-stage pipelined count of the set bits of a lane vector.

module zvj_lane_count #(
    parameter  int WIDTH   = 72,
    parameter  int GROUP   = 8,
    parameter  bit RESET   = 1'b0,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  WIDTH-1:0] i_bits,
    output logic [COUNT_W-1:0] o_count
);

  localparam int N_GROUP = (WIDTH + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);

  logic [N_GROUP*GROUP-1:0]              padded;
  logic [      N_GROUP-1:0][GROUP_W-1:0] part_nxt;
  logic [      N_GROUP-1:0][GROUP_W-1:0] part_r;
  logic [      COUNT_W-1:0]              count_nxt;
  logic [      COUNT_W-1:0]              count_r;

  // GROUP COUNTS
  always_comb begin
    padded = '0;
    padded[WIDTH-1:0] = i_bits;
    for (int g = 0; g < N_GROUP; g++) begin
      part_nxt[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        part_nxt[g] = part_nxt[g] + GROUP_W'(padded[g*GROUP+i]);
      end
    end
  end

  // TOTAL
  always_comb begin
    count_nxt = '0;
    for (int g = 0; g < N_GROUP; g++) begin
      count_nxt = count_nxt + COUNT_W'(part_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (RESET && !i_rst_n) begin
      part_r  <= '0;
      count_r <= '0;
    end else begin
      part_r  <= part_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked only two cycles into a run, because without RESET the pipeline
  // still holds power-up values in the first cycle after a one-cycle reset.
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !($past(i_rst_n) && $past(i_rst_n, 2)) || o_count == COUNT_W'($unsigned($past($countones(i_bits), 2))));
`endif

endmodule
