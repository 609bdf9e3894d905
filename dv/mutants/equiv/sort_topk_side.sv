// One side of a zvj_sort_topk miter, the formal harness with its outputs held at zero in the reset cycle.

module sort_topk_side
  import zvj_pkg::*;
#(
    parameter int N_IN = 3,
    parameter int K = 2,
    parameter int KEY_W = 4,
    parameter int PAY_W = 2,
    parameter int LATENCY = 9
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  col_info_t                              i_info,
    input  logic      [ N_IN-1:0]                  i_valid,
    input  logic      [ N_IN-1:0][      KEY_W-1:0] i_key,
    input  logic      [ N_IN-1:0][      PAY_W-1:0] i_pay,
    input  logic      [KEY_W-1:0]                  i_chosen_key,
    output logic      [    K-1:0][KEY_W+PAY_W-1:0] o_list,
    output logic                                   o_load
);

  // The reset is applied in the first cycle, so registers that it loads
  // still hold their free initial values, which differ between the sides.
  logic                         started_r = 1'b0;
  logic [K-1:0][KEY_W+PAY_W-1:0] list;
  logic                         load;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  sort_topk_formal #(
      .N_IN          (N_IN),
      .K             (K),
      .KEY_W         (KEY_W),
      .PAY_W         (PAY_W),
      .LATENCY       (LATENCY)
  ) u_harness (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_info      (i_info),
      .i_valid     (i_valid),
      .i_key       (i_key),
      .i_pay       (i_pay),
      .i_chosen_key(i_chosen_key),
      .o_list      (list),
      .o_load      (load)
  );

  always_comb begin
    o_list = list;
    if (!started_r) o_list = '0;
  end

  assign o_load = started_r && load;

endmodule
