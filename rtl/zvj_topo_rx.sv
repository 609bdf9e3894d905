// Frame acceptance, frame checks and the held object array of zvj_topo.

module zvj_topo_rx
  import zvj_topo_pkg::*;
#(
    parameter  int N_JETS  = FRAME_JETS,
    parameter  int N_EGS   = FRAME_EGS,
    parameter  int N_TAUS  = FRAME_TAUS,
    parameter  int N_ETA   = 64,
    localparam int N_SLOTS = N_JETS + N_EGS + N_TAUS
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // FRAME STREAM
    input  logic                  i_gt_valid,
    input  logic                  i_gt_first,
    input  logic                  i_gt_last,
    input  logic    [ BEAT_W-1:0] i_gt_data,
    // FRAME STATUS
    output logic                  o_open,
    output logic                  o_refused,
    output logic                  o_stray,
    output logic                  o_event,
    output logic                  o_malformed,
    output logic                  o_index_error,
    // EVENT
    output object_t [N_SLOTS-1:0] o_objects,
    output header_t               o_header
);

  localparam int LIST_W = 3 * BEAT_W;
  localparam int GAP_W = $clog2(SPACING + 1);
  localparam int LEFT_W = $clog2(FRAME_BEATS);
  localparam logic [GAP_W-1:0] GAP_FREE = GAP_W'(SPACING);  // no opened first beat in reach
  localparam logic [GAP_W-1:0] BEAT_1 = GAP_W'(1);
  localparam logic [GAP_W-1:0] BEAT_2 = GAP_W'(2);
  localparam logic [GAP_W-1:0] BEAT_3 = GAP_W'(3);
  localparam logic [GAP_W-1:0] BEAT_LAST = GAP_W'(FRAME_BEATS - 1);
  localparam logic [LEFT_W-1:0] REFUSED_LEFT = LEFT_W'(FRAME_BEATS - 1);

  // HEADER FIELDS
  localparam int BX_AT = 0;
  localparam int BX_W = 12;
  localparam int EVNUM_AT = 16;
  localparam int EVNUM_W = 24;
  localparam int FLAGS_AT = 40;

  // ENTRY FIELDS
  localparam int JET_ETA_AT = 16;
  localparam int JET_PHI_AT = 22;
  localparam int JET_SAT_AT = 29;
  localparam int CLU_ETA_AT = 10;
  localparam int CLU_PHI_AT = 16;
  localparam int CLU_ISO_AT = 23;
  localparam int CLU_FG_AT = 24;
  localparam logic [CLU_ET_W-1:0] CLU_ET_SAT = '1;

  // INDEX RANGE
  localparam logic [ETA_W:0] ETA_END = (ETA_W + 1)'(unsigned'(N_ETA));
  localparam logic [PHI_W-1:0] PHI_END = PHI_W'(unsigned'(N_PHI));

  // INPUT REGISTERS
  logic                  gt_valid_r;
  logic                  gt_first_r;
  logic                  gt_last_r;
  logic    [ BEAT_W-1:0] gt_data_r;

  // ACCEPTANCE
  logic    [  GAP_W-1:0] gap_r;  // cycles from the last opened first beat to the beat in gt_data_r
  logic    [ LEFT_W-1:0] refused_left_r;  // cycles of the refused frame still to come
  logic                  first_beat;
  logic                  open;
  logic                  refused;
  logic                  in_opened;
  logic                  in_refused;
  logic                  stray;
  logic                  last_beat;

  // FRAME CHECKS
  logic                  beat_bad;
  logic                  bad_r;  // beats 0 to 3 of the opened frame
  logic    [N_SLOTS-1:0] index_bad;
  logic                  index_error_r;

  // CAPTURE
  header_t               header_r;
  logic    [ BEAT_W-1:0] beat1_r;
  logic    [ BEAT_W-1:0] beat2_r;
  logic                  load;
  object_t [N_SLOTS-1:0] incoming;
  /* verilator lint_off UNUSEDSIGNAL */
  // Entries past the leading N_JETS, N_EGS and N_TAUS, and the tail of
  // beat 3, are never read. Their flops have no load and are removed.
  logic    [ LIST_W-1:0] list;
  logic    [ LIST_W-1:0] list_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // UNPACK
  function automatic object_t cluster_object(input logic [CLU_FIELD_W-1:0] cluster,
                                             input list_t list_id, input logic [RANK_W-1:0] rank);
    object_t object;

    object.present = cluster[CLU_ET_W-1:0] != '0;
    object.list = list_id;
    object.rank = rank;
    object.et = ET_W'(cluster[CLU_ET_W-1:0]);
    object.eta = cluster[CLU_ETA_AT+:ETA_W];
    object.phi = cluster[CLU_PHI_AT+:PHI_W];
    object.iso = cluster[CLU_ISO_AT];
    object.fg = cluster[CLU_FG_AT];
    object.sat = cluster[CLU_ET_W-1:0] == CLU_ET_SAT;
    return object;
  endfunction

  // Leading entries of the list field, one per slot.
  function automatic object_t [N_SLOTS-1:0] unpack(input logic [LIST_W-1:0] field);
    object_t [    N_SLOTS-1:0] objects;
    logic    [JET_FIELD_W-1:0] jet;

    for (int k = 0; k < N_JETS; k++) begin
      jet = field[k*JET_FIELD_W+:JET_FIELD_W];
      objects[k].present = jet[ET_W-1:0] != '0;
      objects[k].list = LIST_JET;
      objects[k].rank = RANK_W'(unsigned'(k));
      objects[k].et = jet[ET_W-1:0];
      objects[k].eta = jet[JET_ETA_AT+:ETA_W];
      objects[k].phi = jet[JET_PHI_AT+:PHI_W];
      objects[k].iso = 1'b0;
      objects[k].fg = 1'b0;
      objects[k].sat = jet[JET_SAT_AT];
    end
    for (int k = 0; k < N_EGS; k++) begin
      objects[N_JETS+k] =
          cluster_object(field[EG_BASE+k*CLU_FIELD_W+:CLU_FIELD_W], LIST_EG, RANK_W'(unsigned'(k)));
    end
    for (int k = 0; k < N_TAUS; k++) begin
      objects[N_JETS+N_EGS+k] = cluster_object(field[TAU_BASE+k*CLU_FIELD_W+:CLU_FIELD_W], LIST_TAU,
                                               RANK_W'(unsigned'(k)));
    end
    return objects;
  endfunction

  // INPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gt_valid_r <= 1'b0;
      gt_first_r <= 1'b0;
      gt_last_r  <= 1'b0;
    end else begin
      gt_valid_r <= i_gt_valid;
      gt_first_r <= i_gt_first;
      gt_last_r  <= i_gt_last;
    end
  end

  always_ff @(posedge i_clk) gt_data_r <= i_gt_data;

  // ACCEPTANCE
  // The gap counter also places the beat inside an opened frame, since gap
  // 1 to 4 is beat 1 to 4. After reset it reads GAP_FREE, so no frame is
  // remembered.
  assign first_beat = gt_valid_r && gt_first_r;
  assign open = first_beat && gap_r == GAP_FREE;
  assign refused = first_beat && gap_r != GAP_FREE;
  assign in_opened = gap_r <= BEAT_LAST;
  assign in_refused = refused_left_r != '0;
  assign stray = gt_valid_r && !gt_first_r && !in_opened && !in_refused;
  assign last_beat = gap_r == BEAT_LAST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r          <= GAP_FREE;
      refused_left_r <= '0;
    end else begin
      if (open) begin
        gap_r <= BEAT_1;
      end else if (gap_r != GAP_FREE) begin
        gap_r <= gap_r + 1'b1;
      end

      // A refused frame ends early at a first beat that opens a frame.
      if (refused) begin
        refused_left_r <= REFUSED_LEFT;
      end else if (open) begin
        refused_left_r <= '0;
      end else if (in_refused) begin
        refused_left_r <= refused_left_r - 1'b1;
      end
    end
  end

  // FRAME CHECKS
  // Beats 1 to 4 must be valid without first, and only beat 4 has last.
  // First and last count as bad with valid low as well, which is bad anyway.
  always_comb begin
    if (last_beat) begin
      beat_bad = !gt_valid_r || gt_first_r || !gt_last_r;
    end else begin
      beat_bad = !gt_valid_r || gt_first_r || gt_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= 1'b0;
    end else if (open) begin
      bad_r <= gt_last_r;
    end else if (in_opened && !last_beat) begin
      bad_r <= bad_r || beat_bad;
    end
  end

  // CAPTURE
  // Beats 1 and 2 wait in their own registers, and the whole list moves to
  // list_r with beat 3, so the array read by the core changes only with
  // o_event.
  assign load = i_rst_n && gap_r == BEAT_3;
  assign list = {gt_data_r, beat2_r, beat1_r};
  assign incoming = unpack(list);

  always_ff @(posedge i_clk) begin
    if (open) begin
      header_r.bx    <= gt_data_r[BX_AT+:BX_W];
      header_r.evnum <= gt_data_r[EVNUM_AT+:EVNUM_W];
      header_r.flags <= gt_data_r[FLAGS_AT+:N_FLAGS];
    end
    if (gap_r == BEAT_1) begin
      beat1_r <= gt_data_r;
    end
    if (gap_r == BEAT_2) begin
      beat2_r <= gt_data_r;
    end
    if (load) begin
      list_r   <= list;
      o_header <= header_r;
    end
  end

  // INDEX CHECK
  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      index_bad[s] = incoming[s].present
          && ({1'b0, incoming[s].eta} >= ETA_END || incoming[s].phi >= PHI_END);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_error_r <= 1'b0;
    end else if (load) begin
      index_error_r <= |index_bad;
    end
  end

  // OUTPUTS
  // Pulses are held low in reset, so a frame caught by reset is never
  // reported, even in the first cycle of reset.
  assign o_open = i_rst_n && open;
  assign o_refused = i_rst_n && refused;
  assign o_stray = i_rst_n && stray;
  assign o_event = i_rst_n && last_beat;
  assign o_malformed = o_event && (bad_r || beat_bad || index_error_r);
  assign o_index_error = o_event && index_error_r;
  assign o_objects = unpack(list_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (N_JETS >= 1 && N_JETS <= FRAME_JETS && N_EGS >= 1 && N_EGS <= FRAME_EGS
        && N_TAUS >= 1 && N_TAUS <= FRAME_TAUS && N_ETA >= 1 && N_ETA <= 2 ** ETA_W)
    else $fatal(1, "zvj_topo_rx parameters out of range");
  end

  initial begin
    assert (OBJ_LAT - OPEN_LAT == FRAME_BEATS - 1 && SPACING > FRAME_BEATS
        && TAU_BASE + FRAME_TAUS * CLU_FIELD_W <= LIST_W)
    else $fatal(1, "zvj_topo_rx pipeline does not match the frame");
  end

  a_gap_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_r != '0 && gap_r <= GAP_FREE);

  a_refused_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused_left_r <= REFUSED_LEFT);

  a_pulses_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_open && o_refused) && !(o_stray && (o_open || o_refused)));

  a_open_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |=> !o_open [* SPACING - 1]);

  a_open_to_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |-> ##(OBJ_LAT-OPEN_LAT) o_event);

  a_event_from_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event |-> $past(
      o_open, OBJ_LAT - OPEN_LAT
  ));

  a_first_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_gt_valid && i_gt_first
  ) |-> o_open || o_refused);

  a_first_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open || o_refused |-> $past(
      i_gt_valid && i_gt_first
  ));

  a_stray_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stray |-> $past(
      i_gt_valid && !i_gt_first
  ));

  a_opened_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |=> !o_stray [* FRAME_BEATS - 1]);

  a_refused_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refused |=> !o_stray [* FRAME_BEATS - 1]);

  a_status_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_malformed || o_index_error) |-> o_event && (o_malformed || !o_index_error));

  a_last_missing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event && !$past(
      i_gt_valid && i_gt_last
  ) |-> o_malformed);

  for (genvar k = 1; k < FRAME_BEATS; k++) begin : g_beat_check
    a_valid_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event && !$past(
        i_gt_valid, k
    ) |-> o_malformed);

    a_first_inside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event && $past(
        i_gt_valid && i_gt_first, k
    ) |-> o_malformed);

    a_last_early_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event && $past(
        i_gt_valid && i_gt_last, k + 1
    ) |-> o_malformed);
  end

  a_objects_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_event |-> $stable(
      o_objects
  ) && $stable(
      o_header
  ));
`endif

endmodule
