// Sorted object lists of an event, held for the global trigger frame.

module zvj_sort
  import zvj_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int N_ETA = zvj_pkg::N_ETA,
    parameter int N_PHI = zvj_pkg::N_PHI
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  col_info_t                   i_jet_info,
    input  logic      [N_JET_LANES-1:0] i_jet_valid,
    input  jet_t      [N_JET_LANES-1:0] i_jet,
    input  col_info_t                   i_clu_info,
    input  logic      [N_CLU_LANES-1:0] i_eg_valid,
    input  cluster_t  [N_CLU_LANES-1:0] i_eg,
    input  logic      [N_CLU_LANES-1:0] i_tau_valid,
    input  cluster_t  [N_CLU_LANES-1:0] i_tau,
    output jet_t      [      N_JET-1:0] o_jet_list,
    output cluster_t  [       N_EG-1:0] o_eg_list,
    output cluster_t  [      N_TAU-1:0] o_tau_list
);

  // Cycles from the last centre column on the candidate lanes to the list
  // on o_jet_list.
  localparam int CAND_AT = RX_LAT - 1 + CAL_LAT + WIN_LAT;
  localparam int HOLD_LAT = SORT_HOLD - CAND_AT;
  localparam int JET_KEY_W = JET_ET_W + ETA_W + PHI_W;
  localparam int CLU_AT = RX_LAT - 1 + CAL_LAT + CLU_LAT;
  localparam int CLU_HOLD_LAT = SORT_HOLD - CLU_AT;
  localparam int CLU_KEY_W = CLU_ET_W + ETA_W + PHI_W;

  // KEYS
  // Ties in ET go to the lower eta, then to the lower phi. The flags take
  // no part in the order.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [JET_KEY_W-1:0] jet_key_of(jet_t jet);
    return {jet.et, ~jet.eta, ~jet.phi};
  endfunction

  function automatic logic [CLU_KEY_W-1:0] clu_key_of(cluster_t cluster);
    return {cluster.et, ~cluster.eta, ~cluster.phi};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // JETS
  logic [N_JET_LANES-1:0][JET_KEY_W-1:0] jet_key;
  logic [N_JET_LANES-1:0][JET_OBJ_W-1:0] jet_obj;
  logic [      N_JET-1:0][JET_OBJ_W-1:0] jet_list;
  logic                                  jet_load;
  tag_t                                  jet_tag;

  for (genvar lane = 0; lane < N_JET_LANES; lane++) begin : g_jet_key
    assign jet_key[lane] = jet_key_of(i_jet[lane]);
    assign jet_obj[lane] = i_jet[lane];
  end

  zvj_sort_topk #(
      .N_IN   (N_JET_LANES),
      .K      (N_JET),
      .KEY_W  (JET_KEY_W),
      .OBJ_W  (JET_OBJ_W),
      .LATENCY(HOLD_LAT)
  ) u_jet_topk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_info (i_jet_info),
      .i_valid(i_jet_valid),
      .i_key  (jet_key),
      .i_obj  (jet_obj),
      .o_list (jet_list),
      .o_load (jet_load),
      .o_tag  (jet_tag)
  );

  for (genvar index = 0; index < N_JET; index++) begin : g_jet_list
    assign o_jet_list[index] = jet_list[index];
  end

  // E/GAMMA AND TAU
  // Both lists see the same column beats, so one key layout serves both.
  logic [N_CLU_LANES-1:0][CLU_KEY_W-1:0] eg_key;
  logic [N_CLU_LANES-1:0][CLU_KEY_W-1:0] tau_key;
  logic [N_CLU_LANES-1:0][CLU_OBJ_W-1:0] eg_obj;
  logic [N_CLU_LANES-1:0][CLU_OBJ_W-1:0] tau_obj;
  logic [       N_EG-1:0][CLU_OBJ_W-1:0] eg_list;
  logic [      N_TAU-1:0][CLU_OBJ_W-1:0] tau_list;
  logic                                  eg_load;
  logic                                  tau_load;
  tag_t                                  eg_tag;
  tag_t                                  tau_tag;

  for (genvar lane = 0; lane < N_CLU_LANES; lane++) begin : g_clu_key
    assign eg_key[lane]  = clu_key_of(i_eg[lane]);
    assign tau_key[lane] = clu_key_of(i_tau[lane]);
    assign eg_obj[lane]  = i_eg[lane];
    assign tau_obj[lane] = i_tau[lane];
  end

  zvj_sort_topk #(
      .N_IN   (N_CLU_LANES),
      .K      (N_EG),
      .KEY_W  (CLU_KEY_W),
      .OBJ_W  (CLU_OBJ_W),
      .LATENCY(CLU_HOLD_LAT)
  ) u_eg_topk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_info (i_clu_info),
      .i_valid(i_eg_valid),
      .i_key  (eg_key),
      .i_obj  (eg_obj),
      .o_list (eg_list),
      .o_load (eg_load),
      .o_tag  (eg_tag)
  );

  zvj_sort_topk #(
      .N_IN   (N_CLU_LANES),
      .K      (N_TAU),
      .KEY_W  (CLU_KEY_W),
      .OBJ_W  (CLU_OBJ_W),
      .LATENCY(CLU_HOLD_LAT)
  ) u_tau_topk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_info (i_clu_info),
      .i_valid(i_tau_valid),
      .i_key  (tau_key),
      .i_obj  (tau_obj),
      .o_list (tau_list),
      .o_load (tau_load),
      .o_tag  (tau_tag)
  );

  for (genvar index = 0; index < N_EG; index++) begin : g_eg_list
    assign o_eg_list[index] = eg_list[index];
  end

  for (genvar index = 0; index < N_TAU; index++) begin : g_tau_list
    assign o_tau_list[index] = tau_list[index];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (N_ETA == zvj_pkg::N_ETA && N_PHI == zvj_pkg::N_PHI)
    else $fatal(1, "grid parameters differ from zvj_pkg");
    assert (N_EG <= N_JET && N_TAU <= N_JET && CLU_KEY_W <= JET_KEY_W)
    else $fatal(1, "cluster lists do not fit the shape of the list check");
  end

  // Held lists as {present, key} words in the jet list's shape. Shorter
  // lists and keys are padded with zeros, which read as absent.
  localparam int CHECK_W = 1 + JET_KEY_W;

  typedef logic [N_JET-1:0][CHECK_W-1:0] check_list_t;

  function automatic logic keys_sorted(check_list_t list);
    logic ok = 1'b1;
    for (int index = 1; index < N_JET; index++) begin
      if (list[index][CHECK_W-1]) begin
        ok &= list[index-1] > list[index];
      end
    end
    return ok;
  endfunction

  check_list_t jet_check;
  check_list_t eg_check;
  check_list_t tau_check;

  always_comb begin
    jet_check = '0;
    eg_check  = '0;
    tau_check = '0;
    for (int index = 0; index < N_JET; index++) begin
      jet_check[index] = {o_jet_list[index] != '0, jet_key_of(o_jet_list[index])};
    end
    for (int index = 0; index < N_EG; index++) begin
      eg_check[index] = {o_eg_list[index] != '0, JET_KEY_W'(clu_key_of(o_eg_list[index]))};
    end
    for (int index = 0; index < N_TAU; index++) begin
      tau_check[index] = {o_tau_list[index] != '0, JET_KEY_W'(clu_key_of(o_tau_list[index]))};
    end
  end

  // Clusters
  logic [CLU_HOLD_LAT-1:0] clu_last_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clu_last_seen_r <= '0;
    end else begin
      clu_last_seen_r <= {clu_last_seen_r[CLU_HOLD_LAT-2:0], i_clu_info.valid && i_clu_info.last};
    end
  end

  clu_lists_loaded_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eg_load == clu_last_seen_r[CLU_HOLD_LAT-1] && tau_load == eg_load && tau_tag == eg_tag);

  clu_lists_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keys_sorted(eg_check) && keys_sorted(tau_check));

  clu_lists_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !eg_load && $past(i_rst_n) |-> $stable(o_eg_list) && $stable(o_tau_list));

  // Jets
  logic [HOLD_LAT-1:0] last_seen_r;
  tag_t                last_tag_r  [HOLD_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_seen_r <= '0;
    end else begin
      last_seen_r <= {last_seen_r[HOLD_LAT-2:0], i_jet_info.valid && i_jet_info.last};
    end
    last_tag_r[0] <= i_jet_info.tag;
    for (int stage = 1; stage < HOLD_LAT; stage++) last_tag_r[stage] <= last_tag_r[stage-1];
  end

  jet_list_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_sorted(jet_check));

  jet_list_loaded_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jet_load == last_seen_r[HOLD_LAT-1]);

  jet_list_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !jet_load && $past(i_rst_n) |-> $stable(o_jet_list));

  jet_tag_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jet_load |-> jet_tag == last_tag_r[HOLD_LAT-1]);
`endif

endmodule
