// Pile-up subtraction of a jet window from the rho of its nine columns.

module zvj_jet_pileup
  import zvj_pkg::*;
#(
    parameter int WIN_COLS = 9,
    parameter int SUB_W = SUM9_W
) (
    input  logic                i_clk,
    input  logic                i_rho_valid,
    input  tag_t                i_rho_tag,
    input  logic [   RHO_W-1:0] i_rho,
    input  tag_t [WIN_COLS-1:0] i_centre_tag,  // centre of each stage
    output logic [   SUB_W-1:0] o_subtract
);

  // Stage j adds 9 * rho of window column j for the centre in that stage.
  // The chain starts at 8 so the final shift by 16 rounds, and the multiply
  // by nine sits in every stage rather than behind the last rho.
  localparam int ACC_W = SUB_W + RHO_FRAC;
  localparam int ROUND = 8;

  logic [WIN_COLS-1:0][ACC_W-1:0] acc_nxt, acc_r;
  logic [WIN_COLS-1:0][ACC_W-1:0] acc_base;

  // i_rho goes into the adders before any flop of this unit. The rho of the
  // last window column arrives only two cycles before the candidates leave,
  // so the driver must be a flop.
  always_comb begin
    acc_base[0] = ACC_W'(ROUND);
    for (int j = 1; j < WIN_COLS; j++) begin
      acc_base[j] = acc_r[j-1];
    end
    for (int j = 0; j < WIN_COLS; j++) begin
      logic same_event;
      same_event = i_rho_valid && (i_rho_tag == i_centre_tag[j]);
      acc_nxt[j] = acc_base[j];
      if (same_event) begin
        acc_nxt[j] = acc_base[j] + (ACC_W'(i_rho) << 3) + ACC_W'(i_rho);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    acc_r <= acc_nxt;
  end

  assign o_subtract = acc_r[WIN_COLS-1][ACC_W-1:RHO_FRAC];

  // ASSERTIONS
  initial begin
    assert (ACC_W >= $clog2(WIN_COLS * WIN_COLS * (2 ** RHO_W) + ROUND))
    else $fatal(1, "pile-up accumulator too narrow");
  end

endmodule
