// Lane receiver: frame alignment, lane checks, column stream and event info.

module zvj_link_rx
  import zvj_pkg::*;
#(
    parameter int N_ETA = zvj_pkg::N_ETA,
    parameter int N_PHI = zvj_pkg::N_PHI
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // LANES
    input  logic        [   N_PHI-1:0]             i_lane_valid,
    input  logic        [   N_PHI-1:0][WORD_W-1:0] i_lane_data,
    // CONFIGURATION
    input  logic                                   i_enable,
    input  logic        [   N_PHI-1:0]             i_lane_enable,
    input  thresholds_t                            i_thresholds,
    // COLUMN STREAM
    output col_info_t                              o_col_info,
    output raw_tower_t  [   N_PHI-1:0]             o_col_tower,
    output thresholds_t [EV_DEPTH-1:0]             o_snap,
    // EVENT INFO QUEUE
    output logic                                   o_evq_valid,
    output event_info_t                            o_evq_info,
    input  logic                                   i_evq_pop,
    // STATUS
    output logic                                   o_frame_open,
    output logic                                   o_event_open,
    output logic                                   o_link_error,
    output logic                                   o_bx_split,
    output logic        [   N_PHI-1:0]             o_hdr_err_inc,
    output logic        [   N_PHI-1:0]             o_trl_err_inc
);

  localparam int BX_W = 12;
  localparam int CRC_W = 16;
  localparam int MARKER_LSB = WORD_W - 8;
  localparam int TOWER_W = $bits(raw_tower_t) - 1;  // tower word bits below dead
  localparam int COUNT_W = $clog2(N_PHI + 1);
  localparam int SLOT_W = $clog2(N_ETA + 2);
  localparam logic [SLOT_W-1:0] SLOT_LAST_COLUMN = SLOT_W'(N_ETA - 1);
  localparam logic [SLOT_W-1:0] SLOT_BEFORE_TRAILER = SLOT_W'(N_ETA);
  localparam logic [SLOT_W-1:0] SLOT_TRAILER = SLOT_W'(N_ETA + 1);
  localparam logic [ETA_W-1:0] LAST_ETA = ETA_W'(N_ETA - 1);
  localparam raw_tower_t DEAD_TOWER = '{dead: 1'b1, fg: '0, had: '0, em: '0};

  // INPUT REGISTERS
  logic        [   N_PHI-1:0]              valid_r1;
  logic        [   N_PHI-1:0][ WORD_W-1:0] data_r1;
  logic        [   N_PHI-1:0]              lane_enable_r1;
  logic                                    enable_r1;
  thresholds_t                             thresholds_r1;
  logic        [   N_PHI-1:0]              header_r1;  // enabled, valid and header marker

  // ALIGNMENT PIPELINE
  logic        [   N_PHI-1:0]              valid_r2;
  logic        [   N_PHI-1:0][ WORD_W-1:0] data_r2;
  logic        [   N_PHI-1:0]              lane_enable_r2;
  logic                                    enable_r2;
  thresholds_t                             thresholds_r2;
  logic        [   N_PHI-1:0]              header_r2;
  logic        [   N_PHI-1:0]              valid_r3;
  logic        [   N_PHI-1:0][ WORD_W-1:0] data_r3;
  logic        [   N_PHI-1:0]              lane_enable_r3;
  logic                                    enable_r3;
  thresholds_t                             thresholds_r3;
  logic        [   N_PHI-1:0]              header_r3;
  logic        [   N_PHI-1:0]              header_r4;
  logic        [   N_PHI-1:0]              lane_enable_r4;
  logic        [   N_PHI-1:0][   BX_W-1:0] bx_r4;

  // LANE COUNTS
  logic        [    BX_W-1:0][  N_PHI-1:0] bx_plane;
  logic        [    BX_W-1:0][COUNT_W-1:0] bx_count;
  logic        [ COUNT_W-1:0]              header_count;
  logic        [ COUNT_W-1:0]              enable_count;
  logic        [ COUNT_W-1:0]              match_count;

  // FRAME SEQUENCING
  logic                                    frame_r;
  logic        [  SLOT_W-1:0]              slot_r;  // slot of the word one stage past the decision
  logic                                    continuing;
  logic                                    open_now;
  logic                                    header_slot;
  logic                                    tower_slot;
  logic                                    trailer_slot;
  logic        [    BX_W-1:0]              reference_nxt;
  logic        [    BX_W-1:0]              reference_r;

  // EVENT STATE
  logic        [        23:0]              evnum_r;
  logic        [        23:0]              ev_evnum_r;
  tag_t                                    ev_tag_r;
  logic        [    BX_W-1:0]              ev_bx_r;
  logic        [ COUNT_W-1:0]              ev_enable_count_r;
  logic                                    bx_split_r;
  logic                                    lost_any_r;
  logic        [   N_PHI-1:0]              hdr_mask_r;
  thresholds_t [EV_DEPTH-1:0]              snap_r;

  // LANE STATE
  logic        [   N_PHI-1:0]              lane_ok;
  logic        [   N_PHI-1:0]              live_prev;
  logic        [   N_PHI-1:0]              live_r;
  logic        [   N_PHI-1:0]              match_r;
  logic        [   N_PHI-1:0]              lost;
  logic        [   N_PHI-1:0]              header_fail;
  logic        [   N_PHI-1:0]              trailer_fail;
  logic        [   N_PHI-1:0][  CRC_W-1:0] crc_in;
  logic        [   N_PHI-1:0][  CRC_W-1:0] crc_nxt;
  logic        [   N_PHI-1:0][  CRC_W-1:0] crc_r;

  // OUTPUT STAGE
  col_info_t                               info_nxt;
  raw_tower_t  [   N_PHI-1:0]              tower_nxt;
  event_info_t                             push_info;

  // INPUT REGISTERS AND ALIGNMENT
  always_comb begin
    for (int l = 0; l < N_PHI; l++) begin
      header_r1[l] = lane_enable_r1[l] && valid_r1[l]
          && data_r1[l][WORD_W-1:MARKER_LSB] == HDR_MARKER;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r1       <= '0;
      lane_enable_r1 <= '0;
      enable_r1      <= 1'b0;
      valid_r2       <= '0;
      lane_enable_r2 <= '0;
      enable_r2      <= 1'b0;
      header_r2      <= '0;
      valid_r3       <= '0;
      lane_enable_r3 <= '0;
      enable_r3      <= 1'b0;
      header_r3      <= '0;
      header_r4      <= '0;
      lane_enable_r4 <= '0;
    end else begin
      valid_r1       <= i_lane_valid;
      lane_enable_r1 <= i_lane_enable;
      enable_r1      <= i_enable;
      valid_r2       <= valid_r1;
      lane_enable_r2 <= lane_enable_r1;
      enable_r2      <= enable_r1;
      header_r2      <= header_r1;
      valid_r3       <= valid_r2;
      lane_enable_r3 <= lane_enable_r2;
      enable_r3      <= enable_r2;
      header_r3      <= header_r2;
      header_r4      <= header_r3;
      lane_enable_r4 <= lane_enable_r3;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r1       <= i_lane_data;
    thresholds_r1 <= i_thresholds;
    data_r2       <= data_r1;
    thresholds_r2 <= thresholds_r1;
    data_r3       <= data_r2;
    thresholds_r3 <= thresholds_r2;
    for (int l = 0; l < N_PHI; l++) begin
      bx_r4[l] <= data_r3[l][BX_W-1:0];
    end
  end

  // LANE COUNTS
  // Counts start from stage 1 and land next to stage 3, where the frame
  // decision is taken.
  always_comb begin
    for (int b = 0; b < BX_W; b++) begin
      for (int l = 0; l < N_PHI; l++) begin
        bx_plane[b][l] = header_r1[l] && data_r1[l][b];
      end
    end
  end

  zvj_lane_count #(
      .WIDTH(N_PHI),
      .RESET(1'b1)
  ) u_header_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (header_r1),
      .o_count(header_count)
  );

  zvj_lane_count #(
      .WIDTH(N_PHI),
      .RESET(1'b1)
  ) u_enable_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (lane_enable_r1),
      .o_count(enable_count)
  );

  for (genvar b = 0; b < BX_W; b++) begin : g_bx_count
    zvj_lane_count #(
        .WIDTH(N_PHI)
    ) u_bx_count (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_bits (bx_plane[b]),
        .o_count(bx_count[b])
    );
  end

  zvj_lane_count #(
      .WIDTH(N_PHI)
  ) u_match_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (match_r),
      .o_count(match_count)
  );

  // FRAME DECISION
  assign continuing = frame_r && slot_r != SLOT_TRAILER;
  assign open_now = !continuing && enable_r3 && {header_count, 1'b0} > {1'b0, enable_count};
  assign header_slot = frame_r && slot_r == '0;
  assign tower_slot = frame_r && slot_r < SLOT_BEFORE_TRAILER;
  assign trailer_slot = frame_r && slot_r == SLOT_BEFORE_TRAILER;

  always_comb begin
    for (int b = 0; b < BX_W; b++) begin
      reference_nxt[b] = {bx_count[b], 1'b0} > {1'b0, header_count};
    end
  end

  always_ff @(posedge i_clk) begin
    reference_r <= reference_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r           <= 1'b0;
      slot_r            <= '0;
      evnum_r           <= '0;
      ev_evnum_r        <= '0;
      ev_tag_r          <= '0;
      ev_enable_count_r <= '0;
    end else begin
      frame_r <= open_now || continuing;
      if (open_now) begin
        slot_r            <= '0;
        evnum_r           <= evnum_r + 1'b1;
        ev_evnum_r        <= evnum_r;
        ev_tag_r          <= tag_t'(evnum_r);
        ev_enable_count_r <= enable_count;
      end else if (continuing) begin
        slot_r <= slot_r + 1'b1;
      end
    end
  end

  // THRESHOLD SNAPSHOT
  always_ff @(posedge i_clk) begin
    if (open_now) begin
      snap_r[tag_t'(evnum_r)] <= thresholds_r3;
    end
  end

  assign o_snap = snap_r;

  // HEADER AND VALID CHECKS
  // The header sits one stage behind column 0, so column 0 takes the fresh
  // compare and later columns the registered live bits.
  always_comb begin
    for (int l = 0; l < N_PHI; l++) begin
      lane_ok[l] = header_r4[l] && bx_r4[l] == reference_r;
    end
    live_prev   = header_slot ? lane_ok : live_r;
    lost        = tower_slot ? live_prev & ~valid_r3 : '0;
    header_fail = header_slot ? lane_enable_r4 & ~lane_ok : '0;
  end

  // TRAILER CHECK
  // Outside a frame every word restarts the CRC, so the word that opens a
  // frame is always covered without waiting for the open decision.
  for (genvar l = 0; l < N_PHI; l++) begin : g_lane_crc
    assign crc_in[l] = continuing ? crc_r[l] : CRC_INIT;

    zvj_crc16 u_crc (
        .i_crc (crc_in[l]),
        .i_word(data_r3[l]),
        .o_crc (crc_nxt[l])
    );
  end

  always_ff @(posedge i_clk) begin
    crc_r <= crc_nxt;
  end

  always_comb begin
    for (int l = 0; l < N_PHI; l++) begin
      trailer_fail[l] = trailer_slot && live_r[l]
          && (!valid_r3[l]
          || data_r3[l][WORD_W-1:MARKER_LSB] != TRL_MARKER
          || data_r3[l][CRC_W-1:0] != crc_r[l]);
    end
  end

  // EVENT STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      match_r    <= '0;
      hdr_mask_r <= '0;
      lost_any_r <= 1'b0;
      ev_bx_r    <= '0;
      bx_split_r <= 1'b0;
    end else begin
      if (tower_slot) begin
        live_r <= live_prev & valid_r3;
      end
      if (header_slot) begin
        match_r    <= lane_ok;
        ev_bx_r    <= reference_r;
        hdr_mask_r <= header_fail | lost;
        lost_any_r <= |lost;
      end else begin
        hdr_mask_r <= hdr_mask_r | lost;
        lost_any_r <= lost_any_r || |lost;
      end
      bx_split_r <= {match_count, 1'b0} <= {1'b0, ev_enable_count_r};
    end
  end

  // EVENT INFO QUEUE
  always_comb begin
    push_info                         = '0;
    push_info.tag                     = ev_tag_r;
    push_info.bx                      = ev_bx_r;
    push_info.evnum                   = ev_evnum_r;
    push_info.hdr_err_mask[N_PHI-1:0] = hdr_mask_r;
    push_info.trl_err_mask[N_PHI-1:0] = trailer_fail;
    push_info.lost_valid              = lost_any_r;
    push_info.bx_split                = bx_split_r;
    push_info.link_error              = bx_split_r || lost_any_r || |trailer_fail;
  end

  zvj_evq #(
      .DEPTH(EV_DEPTH)
  ) u_evq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (trailer_slot),
      .i_info (push_info),
      .i_pop  (i_evq_pop),
      .o_valid(o_evq_valid),
      .o_info (o_evq_info)
  );

  // COLUMN STREAM
  always_comb begin
    info_nxt.valid = tower_slot;
    info_nxt.first = tower_slot && slot_r == '0;
    info_nxt.last  = tower_slot && slot_r == SLOT_LAST_COLUMN;
    info_nxt.eta   = ETA_W'(slot_r);
    info_nxt.tag   = ev_tag_r;
    for (int l = 0; l < N_PHI; l++) begin
      tower_nxt[l] = live_prev[l] && valid_r3[l]
          ? raw_tower_t'({1'b0, data_r3[l][TOWER_W-1:0]}) : DEAD_TOWER;
    end
  end

  always_ff @(posedge i_clk) begin
    o_col_tower <= tower_nxt;
  end

  // OUTPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_info    <= '0;
      o_event_open  <= 1'b0;
      o_link_error  <= 1'b0;
      o_bx_split    <= 1'b0;
      o_hdr_err_inc <= '0;
      o_trl_err_inc <= '0;
    end else begin
      o_col_info    <= info_nxt;
      o_event_open  <= open_now;
      o_link_error  <= trailer_slot && push_info.link_error;
      o_bx_split    <= trailer_slot && bx_split_r;
      o_hdr_err_inc <= header_fail | lost;
      o_trl_err_inc <= trailer_fail;
    end
  end

  assign o_frame_open = frame_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [7:0] LIFE_START = 8'(EV_LIFE);

  logic                            frame_pending_r;
  logic        [EV_DEPTH-1:0][7:0] life_r;
  logic                            beat_valid_r;
  logic                            beat_last_r;
  logic        [   ETA_W-1:0]      beat_eta_r;
  tag_t                            beat_tag_r;
  thresholds_t [EV_DEPTH-1:0]      snap_prev_r;

  // Follow one frame from open to push, and each tag until its event has
  // left the processor.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_pending_r <= 1'b0;
      life_r          <= '0;
      beat_valid_r    <= 1'b0;
      beat_last_r     <= 1'b0;
    end else begin
      if (open_now) begin
        frame_pending_r <= 1'b1;
      end else if (trailer_slot) begin
        frame_pending_r <= 1'b0;
      end
      for (int k = 0; k < EV_DEPTH; k++) begin
        if (open_now && tag_t'(evnum_r) == tag_t'(k)) begin
          life_r[k] <= LIFE_START;
        end else if (life_r[k] != '0) begin
          life_r[k] <= life_r[k] - 1'b1;
        end
      end
      beat_valid_r <= o_col_info.valid;
      beat_last_r  <= o_col_info.last;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_eta_r  <= o_col_info.eta;
    beat_tag_r  <= o_col_info.tag;
    snap_prev_r <= snap_r;
  end

  initial begin
    assert (N_PHI <= LANES_MAX && N_ETA <= 2 ** ETA_W && N_ETA >= 4 && EV_LIFE < 256)
    else $fatal(1, "zvj_link_rx grid out of range");
  end

  // The pipeline is built for these latencies, with the push strobe one
  // cycle before the queue shows the entry.
  initial begin
    assert (RX_LAT == 4 && EVQ_PUSH == RX_LAT)
    else $fatal(1, "zvj_link_rx pipeline does not match RX_LAT or EVQ_PUSH");
  end

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r |-> slot_r <= SLOT_TRAILER);

  a_open_then_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_now |-> ##(N_ETA+1) trailer_slot);

  a_open_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_now |-> !frame_pending_r);

  a_push_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trailer_slot |-> frame_pending_r);

  a_beat_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_info.valid && !beat_valid_r |-> o_col_info.first && o_col_info.eta == '0);

  a_beat_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r && !beat_last_r |-> o_col_info.valid && !o_col_info.first
      && o_col_info.eta == beat_eta_r + 1'b1 && o_col_info.tag == beat_tag_r);

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_info.valid && o_col_info.last |-> o_col_info.eta == LAST_ETA);

  a_beat_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r && beat_last_r |-> !o_col_info.valid);

  a_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_now |-> life_r[tag_t'(evnum_r)] == '0);

  for (genvar k = 0; k < EV_DEPTH; k++) begin : g_snap_check
    a_snap_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        life_r[k] != '0 && life_r[k] != LIFE_START |-> snap_r[k] == snap_prev_r[k]);
  end
`endif

endmodule
