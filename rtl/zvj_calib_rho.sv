// Pile-up estimate of one calibrated column.

module zvj_calib_rho
  import zvj_pkg::*;
#(
    parameter int N_PHI = zvj_pkg::N_PHI
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  col_info_t                  i_col_info,
    input  tower_t      [   N_PHI-1:0] i_col_tower,
    input  thresholds_t [EV_DEPTH-1:0] i_snap,
    output col_info_t                  o_rho_info,
    output logic        [   RHO_W-1:0] o_rho
);

  // WIDTHS
  localparam int SUM_W = $clog2(N_PHI * (2 ** TET_W - 1) + 1);
  localparam int COUNT_W = $clog2(N_PHI + 1);
  localparam int RECIP_W = RECIP_SHIFT + 1;
  localparam int PROD_W = SUM_W + RECIP_W;
  localparam int SHIFT = RECIP_SHIFT - RHO_FRAC;
  localparam logic [PROD_W-1:0] ROUND = PROD_W'(1) << (SHIFT - 1);

  // STAGES
  // One cycle selects the towers and one multiplies, and the sum tree takes
  // the rest. The count tree finishes a cycle earlier so that the table read
  // gets its own stage.
  localparam int SUM_LAT = RHO_LAT - 2;
  localparam int COUNT_LAT = SUM_LAT - 1;
  localparam int TREE_LEVELS = (N_PHI > 1) ? $clog2(N_PHI) : 0;

  // RECIPROCAL TABLE
  typedef logic [N_PHI:0][RECIP_W-1:0] recip_table_t;

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    for (int entry = 1; entry <= N_PHI; entry++) begin
      table_value[entry] = RECIP_W'(unsigned'((2 ** (RECIP_SHIFT + 1) + entry) / (2 * entry)));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // TOWER SELECT
  logic [TET_W-1:0]            pu_threshold;
  logic [N_PHI-1:0]            keep;
  logic [N_PHI-1:0]            keep_r;
  logic [N_PHI-1:0][TET_W-1:0] keep_et_r;

  assign pu_threshold = i_snap[i_col_info.tag].pu_threshold;

  always_comb begin
    for (int phi = 0; phi < N_PHI; phi++) begin
      keep[phi] = !i_col_tower[phi].dead && (i_col_tower[phi].et < pu_threshold);
    end
  end

  always_ff @(posedge i_clk) begin
    keep_r <= keep;
    for (int phi = 0; phi < N_PHI; phi++) begin
      keep_et_r[phi] <= keep[phi] ? i_col_tower[phi].et : '0;
    end
  end

  // COUNT AND SUM
  logic [  SUM_W-1:0] sum;
  logic [COUNT_W-1:0] count;
  logic [RECIP_W-1:0] recip_r;

  zvj_add_tree #(
      .N_IN (N_PHI),
      .IN_W (TET_W),
      .OUT_W(SUM_W),
      .LAT  (SUM_LAT)
  ) u_sum_tree (
      .i_clk (i_clk),
      .i_data(keep_et_r),
      .o_sum (sum)
  );

  zvj_add_tree #(
      .N_IN (N_PHI),
      .IN_W (1),
      .OUT_W(COUNT_W),
      .LAT  (COUNT_LAT)
  ) u_count_tree (
      .i_clk (i_clk),
      .i_data(keep_r),
      .o_sum (count)
  );

  always_ff @(posedge i_clk) recip_r <= RECIP[count];

  // SCALE
  logic [RHO_W-1:0] rho_r;

  always_ff @(posedge i_clk) begin
    rho_r <= RHO_W'((PROD_W'(sum) * PROD_W'(recip_r) + ROUND) >> SHIFT);
  end

  assign o_rho = rho_r;

  // COLUMN INFO
  col_info_t info_r[RHO_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_r <= '{default: '0};
    end else begin
      info_r[0] <= i_col_info;
      for (int stage = 1; stage < RHO_LAT; stage++) info_r[stage] <= info_r[stage-1];
    end
  end

  assign o_rho_info = info_r[RHO_LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (SUM_LAT >= 1 && (TREE_LEVELS + SUM_LAT - 1) / SUM_LAT <= 2)
    else $fatal(1, "rho sum tree needs more than two adders per stage");
    assert (COUNT_LAT >= 1 && (TREE_LEVELS + COUNT_LAT - 1) / COUNT_LAT <= 3)
    else $fatal(1, "rho count tree needs more than three adders per stage");
  end

  int cycles_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycles_live <= 0;
    else if (cycles_live < RHO_LAT) cycles_live <= cycles_live + 1;
  end

  // verilog_format: off
  a_rho_info_delay : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycles_live >= RHO_LAT |-> o_rho_info == $past(i_col_info, RHO_LAT));
  // verilog_format: on
`endif

endmodule
