// Five-beat global trigger frame of every event, at a fixed latency.

module zvj_frame_tx
  import zvj_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // TIMING REFERENCE
    /* verilator lint_off UNUSEDSIGNAL */
    // Only valid and last mark the event, the rest of the beat is not needed.
    input  col_info_t               i_col_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // EVENT INFO QUEUE
    input  logic                    i_evq_valid,
    input  event_info_t             i_evq_info,
    output logic                    o_evq_pop,
    // EVENT SATURATION
    input  logic                    i_event_sat_valid,
    input  logic                    i_event_sat,
    input  tag_t                    i_event_sat_tag,
    // LISTS AND SUMS
    input  jet_t        [N_JET-1:0] i_jet_list,
    input  cluster_t    [ N_EG-1:0] i_eg_list,
    input  cluster_t    [N_TAU-1:0] i_tau_list,
    input  sums_t                   i_sums,
    // GLOBAL TRIGGER FRAME
    output logic                    o_gt_valid,
    output logic                    o_gt_first,
    output logic                    o_gt_last,
    output logic        [    255:0] o_gt_data
);

  // TIMING
  // The last column leaves link_rx in cycle T + RX_LAT - 1. Its strobe walks
  // down a delay line, one tap per beat, so frames of back-to-back events
  // can overlap in the line.
  localparam int BEAT_W = 256;
  localparam int HEADER_TAP = FRAME_FIRST - RX_LAT - 1;
  localparam int LINE_LEN = HEADER_TAP + FRAME_BEATS;
  localparam int LIST_W = 3 * BEAT_W;
  localparam int JET_AT = 0;
  localparam int EG_AT = JET_AT + N_JET * JET_OBJ_W;
  localparam int TAU_AT = EG_AT + N_EG * CLU_OBJ_W;
  localparam int FLAG_AT = 40;
  localparam int HDR_MASK_AT = 48;
  localparam int TRL_MASK_AT = HDR_MASK_AT + LANES_MAX;

  logic [LINE_LEN-1:0]    start_r;
  logic [FRAME_BEATS-1:0] beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
    end else begin
      start_r <= {start_r[LINE_LEN-2:0], i_col_info.valid && i_col_info.last};
    end
  end

  assign beat = start_r[LINE_LEN-1:HEADER_TAP];

  // SAT FLAGS BY TAG
  logic [EV_DEPTH-1:0] sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else if (i_event_sat_valid) begin
      sat_r[i_event_sat_tag] <= i_event_sat;
    end
  end

  // HEADER
  logic [BEAT_W-1:0] header;

  always_comb begin
    header = '0;
    header[11:0] = i_evq_info.bx;
    header[39:16] = i_evq_info.evnum;
    header[FLAG_AT+FLAG_LINK_ERROR] = i_evq_info.link_error;
    header[FLAG_AT+FLAG_SAT] = sat_r[i_evq_info.tag];
    header[FLAG_AT+FLAG_BX_SPLIT] = i_evq_info.bx_split;
    header[FLAG_AT+FLAG_LOST_VALID] = i_evq_info.lost_valid;
    header[FLAG_AT+FLAG_TRAILER] = |i_evq_info.trl_err_mask;
    header[HDR_MASK_AT+:LANES_MAX] = i_evq_info.hdr_err_mask;
    header[TRL_MASK_AT+:LANES_MAX] = i_evq_info.trl_err_mask;
  end

  // LISTS
  logic [LIST_W-1:0] lists;

  always_comb begin
    lists = '0;
    for (int index = 0; index < N_JET; index++) begin
      lists[JET_AT+index*JET_OBJ_W+:JET_OBJ_W] = i_jet_list[index];
    end
    for (int index = 0; index < N_EG; index++) begin
      lists[EG_AT+index*CLU_OBJ_W+:CLU_OBJ_W] = i_eg_list[index];
    end
    for (int index = 0; index < N_TAU; index++) begin
      lists[TAU_AT+index*CLU_OBJ_W+:CLU_OBJ_W] = i_tau_list[index];
    end
  end

  // BEAT SELECT
  logic [BEAT_W-1:0] data_nxt;

  always_comb begin
    data_nxt = '0;
    if (beat[0]) data_nxt = header;
    for (int index = 1; index <= 3; index++) begin
      if (beat[index]) data_nxt = lists[(index-1)*BEAT_W+:BEAT_W];
    end
    if (beat[4]) data_nxt[$bits(sums_t)-1:0] = i_sums;
  end

  // OUTPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gt_valid <= 1'b0;
      o_gt_first <= 1'b0;
      o_gt_last  <= 1'b0;
      o_evq_pop  <= 1'b0;
    end else begin
      o_gt_valid <= |beat;
      o_gt_first <= beat[0];
      o_gt_last  <= beat[FRAME_BEATS-1];
      o_evq_pop  <= beat[0];
    end
  end

  always_ff @(posedge i_clk) o_gt_data <= data_nxt;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (FRAME_BEATS == 5 && TAU_AT + N_TAU * CLU_OBJ_W <= LIST_W && $bits(sums_t) <= BEAT_W)
    else $fatal(1, "frame layout does not fit the beats");
  end

  queue_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat[0] |-> i_evq_valid);

  lists_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |beat[3:1] |-> $stable(
      i_jet_list
  ) && $stable(
      i_eg_list
  ) && $stable(
      i_tau_list
  ));

  beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(beat) <= 1);

  frame_starts_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gt_first |-> o_gt_valid && !o_gt_last && !($past(
      o_gt_valid
  ) && !$past(
      o_gt_last
  )));

  frame_middle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gt_valid && !o_gt_first |-> $past(
      o_gt_valid
  ) && !$past(
      o_gt_last
  ));

  frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gt_last |-> o_gt_valid && $past(
      o_gt_first, FRAME_BEATS - 1
  ));

  pop_with_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evq_pop == o_gt_first);
`endif

endmodule
