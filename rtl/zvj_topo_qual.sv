// Leg qualification of every object slot for every algorithm, once per event.

module zvj_topo_qual
  import zvj_topo_pkg::*;
#(
    parameter int N_JETS = 12,
    parameter int N_EGS = 8,
    parameter int N_TAUS = 8,
    parameter int N_ALGO = 8,
    localparam int S = N_JETS + N_EGS + N_TAUS
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_event,    // object array and active set valid
    /* verilator lint_off UNUSEDSIGNAL */
    // List and rank follow from the slot, and fg and sat play no part.
    input  object_t [     S-1:0]             i_objects,
    // Enable and windows are taken by zvj_topo_check.
    input  algo_t   [N_ALGO-1:0]             i_active,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             o_valid,
    output logic    [     S-1:0][N_ALGO-1:0] o_leg_a,
    output logic    [     S-1:0][N_ALGO-1:0] o_leg_b
);

  // SLOT LIST AND RANK
  function automatic list_t list_of(int slot);
    if (slot < N_JETS) return LIST_JET;
    if (slot < N_JETS + N_EGS) return LIST_EG;
    return LIST_TAU;
  endfunction

  function automatic int rank_of(int slot);
    if (slot < N_JETS) return slot;
    if (slot < N_JETS + N_EGS) return slot - N_JETS;
    return slot - N_JETS - N_EGS;
  endfunction

  // LEG MATCH
  // A jet has no isolation bit, so a leg asking for isolation never takes a
  // jet slot, whatever the record carries.
  function automatic logic qualifies(leg_t leg, logic present, logic [ET_W-1:0] et,
                                     logic [ETA_W-1:0] eta, logic iso, list_t list,
                                     logic [RANK_W-1:0] rank);
    logic isolated;
    isolated = (list != LIST_JET) && iso;
    return present && leg.list == list && rank < leg.rank && et >= leg.et_min &&
        eta >= leg.eta_min && eta <= leg.eta_max && (isolated || !leg.iso);
  endfunction

  logic [S-1:0][N_ALGO-1:0] leg_a_nxt;
  logic [S-1:0][N_ALGO-1:0] leg_b_nxt;
  logic [S-1:0][N_ALGO-1:0] leg_a_r;
  logic [S-1:0][N_ALGO-1:0] leg_b_r;
  logic                     valid_r;

  logic [S-1:0]             slot_present;
  logic [S-1:0][  ET_W-1:0] slot_et;
  logic [S-1:0][ ETA_W-1:0] slot_eta;
  logic [S-1:0]             slot_iso;

  for (genvar slot = 0; slot < S; slot++) begin : g_slot
    localparam list_t LIST = list_of(slot);
    localparam logic [RANK_W-1:0] RANK = RANK_W'(rank_of(slot));

    assign slot_present[slot] = i_objects[slot].present;
    assign slot_et[slot] = i_objects[slot].et;
    assign slot_eta[slot] = i_objects[slot].eta;
    assign slot_iso[slot] = i_objects[slot].iso;

    for (genvar algo = 0; algo < N_ALGO; algo++) begin : g_algo
      assign leg_a_nxt[slot][algo] = qualifies(
          i_active[algo].leg_a,
          slot_present[slot],
          slot_et[slot],
          slot_eta[slot],
          slot_iso[slot],
          LIST,
          RANK
      );
      assign leg_b_nxt[slot][algo] = qualifies(
          i_active[algo].leg_b,
          slot_present[slot],
          slot_et[slot],
          slot_eta[slot],
          slot_iso[slot],
          LIST,
          RANK
      );
    end
  end

  // FLAGS
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      leg_a_r <= leg_a_nxt;
      leg_b_r <= leg_b_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_event;
    end
  end

  assign o_valid = valid_r;
  assign o_leg_a = leg_a_r;
  assign o_leg_b = leg_b_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [S-1:0] flagged;

  for (genvar slot = 0; slot < S; slot++) begin : g_flagged
    assign flagged[slot] = o_leg_a[slot] != '0 || o_leg_b[slot] != '0;
  end

  initial begin
    assert (N_JETS <= 2 ** RANK_W && N_EGS <= 2 ** RANK_W && N_TAUS <= 2 ** RANK_W)
    else $fatal(1, "zvj_topo_qual: a list is longer than the rank field");
    assert (N_LEGS == 2)
    else $fatal(1, "zvj_topo_qual: flags are made for legs A and B only");
  end

  flags_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_event |=> $stable(
      {leg_a_r, leg_b_r}
  ));

  flags_only_on_objects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (flagged & ~$past(
      slot_present
  )) == '0);
`endif

endmodule
