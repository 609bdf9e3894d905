// Reference model of the L1A match and record queue around zvj_readout.

module readout_formal
  import zvj_pkg::*;
#(
    parameter int MODEL_SLOTS = 128,  // slots kept by the model, a power of two, 128 is exact
    parameter int START_BOUND = 24,  // cycles an owed record may wait for its first word
    parameter bit CONTROL_CHECKS = 1'b1,
    parameter bit CONTENT_CHECKS = 1'b1,
    parameter bit SPARSE_DATA = 1'b0  // frame data zero outside the header and the picked word
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_frame_valid,
    input  logic         i_frame_first,
    input  logic         i_frame_last,
    input  logic [255:0] i_frame_data,
    input  logic [  4:0] i_word_pick,       // record word compared in full, taken at the first beat
    input  logic         i_l1a_valid,
    input  logic [ 11:0] i_l1a_bx,
    input  logic         i_daq_tready,
    input  logic [  3:0] i_busy_threshold,
    output logic         o_daq_tvalid,
    output logic [ 63:0] o_daq_tdata,
    output logic         o_daq_tlast
);

  localparam int SLOT_W = 7;
  localparam int REFUSED = 8;
  localparam int EXPIRY = 8448;
  localparam int EVENTS = 12;
  localparam int WORDS = 21;
  localparam int L1A_GAP = 11;
  localparam int FRAME_GAP = N_SLOT - FRAME_BEATS;  // idle cycles between frames
  localparam int MODEL_W = (MODEL_SLOTS > 1) ? $clog2(MODEL_SLOTS) : 1;
  localparam int QUEUE_W = $clog2(EVENTS);
  localparam int FILL_W = $clog2(EVENTS + 1);
  localparam int WAIT_W = $clog2(START_BOUND + 2);
  localparam logic [7:0] RECORD_MARKER = 8'h5A;
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(EVENTS);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  // COUNT PULSES
  localparam int INC_RECEIVED = 0;
  localparam int INC_MATCHED = 1;
  localparam int INC_UNMATCHED = 2;
  localparam int INC_DUPLICATE = 3;
  localparam int INC_TOO_OLD = 4;
  localparam int INC_OVERFLOW = 5;
  localparam int INC_SENT = 6;
  localparam int INC_BUSY = 7;

  typedef struct packed {
    logic [47:0] header;
    logic [11:0] count;
    logic [4:0]  pick;
    logic [63:0] word;    // the picked word
  } record_t;

  // DESIGN
  logic       busy;
  logic [7:0] count_inc;
  logic       derand_overflow;

  zvj_readout u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_frame_valid    (i_frame_valid),
      .i_frame_first    (i_frame_first),
      .i_frame_last     (i_frame_last),
      .i_frame_data     (i_frame_data),
      .i_l1a_valid      (i_l1a_valid),
      .i_l1a_bx         (i_l1a_bx),
      .o_daq_tvalid     (o_daq_tvalid),
      .i_daq_tready     (i_daq_tready),
      .o_daq_tdata      (o_daq_tdata),
      .o_daq_tlast      (o_daq_tlast),
      .o_busy           (busy),
      .i_busy_threshold (i_busy_threshold),
      .o_count_inc      (count_inc),
      .o_derand_overflow(derand_overflow)
  );

  // INPUT TRACKING
  logic [31:0] now_r;
  logic        in_frame_r;
  logic [ 2:0] beat_r;
  logic [ 7:0] frame_idle_r;
  logic [ 7:0] l1a_idle_r;
  logic [31:0] frames_r;  // frames started since reset
  logic [ 2:0] beat_now;

  assign beat_now = i_frame_first ? 3'd0 : beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r        <= '0;
      in_frame_r   <= 1'b0;
      beat_r       <= '0;
      frame_idle_r <= '1;
      l1a_idle_r   <= '1;
      frames_r     <= '0;
    end else begin
      now_r <= now_r + 1;
      if (i_frame_valid) begin
        in_frame_r   <= !i_frame_last;
        beat_r       <= beat_now + 3'd1;
        frame_idle_r <= '0;
      end else if (frame_idle_r != '1) begin
        frame_idle_r <= frame_idle_r + 1'b1;
      end
      if (i_frame_valid && i_frame_first) frames_r <= frames_r + 1;
      if (i_l1a_valid) begin
        l1a_idle_r <= '0;
      end else if (l1a_idle_r != '1) begin
        l1a_idle_r <= l1a_idle_r + 1'b1;
      end
    end
  end

  // FRAME CAPTURE
  logic [47:0] header_r;
  logic        split_r;
  logic [ 4:0] pick_r;
  logic [ 4:0] pick_now;
  logic [ 4:0] pick_index;
  logic [63:0] picked_r;
  logic [63:0] picked_now;

  assign pick_now   = i_frame_first ? i_word_pick : pick_r;
  assign pick_index = pick_now - 5'd1;

  always_comb begin
    picked_now = picked_r;
    if (i_frame_valid && {2'b00, beat_now} == pick_index >> 2) begin
      picked_now = i_frame_data[pick_index[1:0]*64+:64];
    end
  end

  // With SPARSE_DATA every record word is known, and a word routed to the
  // wrong place shows up as a nonzero word where zero is due.
  logic [255:0] data_kept;

  always_comb begin
    data_kept = '0;
    if (beat_now == 3'd0) data_kept[47:0] = '1;
    if ({2'b00, beat_now} == pick_index >> 2) data_kept[pick_index[1:0]*64+:64] = '1;
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_valid && i_frame_first) begin
      header_r <= i_frame_data[47:0];
      split_r  <= i_frame_data[40+FLAG_BX_SPLIT];
      pick_r   <= i_word_pick;
    end
    picked_r <= picked_now;
  end

  // SLOT MODEL
  // Slot n holds frame n modulo 128. A slot is matchable from the cycle
  // after its last beat until EXPIRY cycles after that beat, unless a later
  // frame of the same BX ID has ended or its slot is being rewritten.
  function automatic logic [MODEL_W-1:0] model_index(logic [SLOT_W-1:0] slot);
    return MODEL_W'(slot);
  endfunction

  logic    [     SLOT_W-1:0]       write_slot_r;
  logic    [MODEL_SLOTS-1:0]       valid_r;
  logic    [MODEL_SLOTS-1:0]       accepted_r;
  logic    [MODEL_SLOTS-1:0][11:0] bx_r;
  logic    [MODEL_SLOTS-1:0][31:0] last_at_r;
  record_t [MODEL_SLOTS-1:0]       slot_record_r;

  // L1A LOOKUP, in the L1A cycle
  logic    [MODEL_SLOTS-1:0]       hit;
  logic    [     SLOT_W-1:0]       hit_slot;
  logic                            hit_refused;

  always_comb begin
    hit      = '0;
    hit_slot = '0;
    for (int index = 0; index < MODEL_SLOTS; index++) begin
      if (valid_r[index] && bx_r[index] == i_l1a_bx && now_r - last_at_r[index] <= EXPIRY) begin
        hit[index] = 1'b1;
        hit_slot   = hit_slot | SLOT_W'(index);
      end
    end
    hit_refused = SLOT_W'(hit_slot - write_slot_r) < SLOT_W'(REFUSED);
  end

  // L1A DECISION, two cycles later
  logic                   ask_r;
  logic                   decide_r;
  logic [MODEL_SLOTS-1:0] ask_hit_r;
  logic [MODEL_SLOTS-1:0] decide_hit_r;
  logic                   ask_refused_r;
  logic                   decide_refused_r;
  logic [     SLOT_W-1:0] ask_slot_r;
  logic [     SLOT_W-1:0] decide_slot_r;
  logic [           11:0] l1a_count_r;
  logic [     FILL_W-1:0] occupied_r;
  logic [     FILL_W-1:0] occupied_nxt;
  logic                   record_done;
  logic                   derand_full;
  logic                   decide_any;
  logic                   decide_accepted;
  logic                   model_matched;
  logic                   model_unmatched;
  logic                   model_duplicate;
  logic                   model_too_old;
  logic                   model_overflow;

  assign record_done = o_daq_tvalid && i_daq_tready && o_daq_tlast;
  assign derand_full = occupied_r == FILL_FULL && !record_done;
  assign decide_any = decide_hit_r != '0;
  assign decide_accepted = (decide_hit_r & accepted_r) != '0;

  assign model_unmatched = decide_r && !decide_any;
  assign model_too_old = decide_r && decide_any && decide_refused_r;
  assign model_duplicate = decide_r && decide_any && !decide_refused_r && decide_accepted;
  assign model_overflow  = decide_r && decide_any && !decide_refused_r && !decide_accepted && derand_full;
  assign model_matched   = decide_r && decide_any && !decide_refused_r && !decide_accepted && !derand_full;

  assign occupied_nxt = occupied_r + FILL_W'(model_matched) - FILL_W'(record_done);

  always_ff @(posedge i_clk) begin
    ask_hit_r        <= hit;
    ask_refused_r    <= hit_refused;
    ask_slot_r       <= hit_slot;
    decide_hit_r     <= ask_hit_r;
    decide_refused_r <= ask_refused_r;
    decide_slot_r    <= ask_slot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
      valid_r      <= '0;
      accepted_r   <= '0;
      ask_r        <= 1'b0;
      decide_r     <= 1'b0;
      l1a_count_r  <= '0;
    end else begin
      ask_r    <= i_l1a_valid;
      decide_r <= ask_r;
      if (i_l1a_valid) l1a_count_r <= l1a_count_r + 12'd1;
      if (model_matched) accepted_r <= accepted_r | decide_hit_r;
      if (i_frame_valid && i_frame_first) begin
        valid_r[model_index(write_slot_r)]    <= 1'b0;
        accepted_r[model_index(write_slot_r)] <= 1'b0;
      end
      if (i_frame_valid && i_frame_last) begin
        for (int index = 0; index < MODEL_SLOTS; index++) begin
          if (bx_r[index] == header_r[11:0]) valid_r[index] <= 1'b0;
        end
        valid_r[model_index(write_slot_r)] <= !split_r;
        write_slot_r <= write_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_valid && i_frame_last) begin
      bx_r[model_index(write_slot_r)] <= header_r[11:0];
      last_at_r[model_index(write_slot_r)] <= now_r;
      slot_record_r[model_index(
          write_slot_r
      )] <=
      '{header: header_r, count: '0, pick: pick_r, word: picked_now};
    end
  end

  // EXPECTED RECORDS
  record_t [ EVENTS-1:0] queue_r;
  logic    [QUEUE_W-1:0] head_r;
  logic    [QUEUE_W-1:0] tail_r;
  record_t               head;
  record_t               pushed;
  logic    [        4:0] word_r;
  logic    [ WAIT_W-1:0] wait_r;
  logic                  waiting;
  logic                  stalled_r;
  logic    [       63:0] tdata_r;
  logic                  tlast_r;
  logic    [       63:0] word0;
  logic    [        7:0] inc_r;
  logic                  busy_r;

  assign head = queue_r[head_r];
  assign waiting = occupied_r != '0 && word_r == '0 && !o_daq_tvalid;
  assign word0 = {
    RECORD_MARKER, head.header[47:40], head.count, head.header[11:0], head.header[39:16]
  };

  always_comb begin
    pushed       = slot_record_r[model_index(decide_slot_r)];
    pushed.count = l1a_count_r;
  end

  always_ff @(posedge i_clk) begin
    if (model_matched) queue_r[tail_r] <= pushed;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      tail_r     <= '0;
      occupied_r <= '0;
      word_r     <= '0;
      wait_r     <= '0;
      stalled_r  <= 1'b0;
      inc_r      <= '0;
      busy_r     <= 1'b0;
    end else begin
      occupied_r <= occupied_nxt;
      if (model_matched) tail_r <= (tail_r == QUEUE_W'(EVENTS - 1)) ? '0 : tail_r + 1'b1;
      if (record_done) head_r <= (head_r == QUEUE_W'(EVENTS - 1)) ? '0 : head_r + 1'b1;
      if (o_daq_tvalid && i_daq_tready) word_r <= o_daq_tlast ? '0 : word_r + 5'd1;
      wait_r               <= !waiting ? '0 : (wait_r == WAIT_MAX) ? wait_r : wait_r + 1'b1;
      stalled_r            <= o_daq_tvalid && !i_daq_tready;

      inc_r[INC_RECEIVED]  <= ask_r;
      inc_r[INC_MATCHED]   <= model_matched;
      inc_r[INC_UNMATCHED] <= model_unmatched;
      inc_r[INC_DUPLICATE] <= model_duplicate;
      inc_r[INC_TOO_OLD]   <= model_too_old;
      inc_r[INC_OVERFLOW]  <= model_overflow;
      inc_r[INC_SENT]      <= record_done;
      inc_r[INC_BUSY]      <= FILL_FULL - occupied_nxt <= FILL_W'(i_busy_threshold);
      busy_r               <= FILL_FULL - occupied_nxt <= FILL_W'(i_busy_threshold);
    end
  end

  always_ff @(posedge i_clk) begin
    tdata_r <= o_daq_tdata;
    tlast_r <= o_daq_tlast;
  end

  // CHECK TERMS
  // Each term is one expression, so the formal run and the SVA run read the
  // same rule.
  logic input_legal;
  logic hold_ok;
  logic data_hold_ok;
  logic last_ok;
  logic whole_ok;
  logic owned_ok;
  logic word0_ok;
  logic picked_ok;
  logic sparse_ok;
  logic start_ok;
  logic count_ok;
  logic busy_ok;

  assign input_legal = (!i_frame_first || i_frame_valid) && (!i_frame_last || i_frame_valid) &&
      (!i_frame_valid || i_frame_first || in_frame_r) && (!i_frame_first || !in_frame_r) &&
      (!in_frame_r || i_frame_valid) && (!i_frame_first || frame_idle_r >= 8'(FRAME_GAP)) &&
      (!i_frame_valid || i_frame_last == (beat_now == 3'(FRAME_BEATS - 1))) &&
      (!i_frame_first || (i_word_pick >= 5'd1 && i_word_pick < 5'(WORDS))) &&
      (!i_l1a_valid || l1a_idle_r >= 8'(L1A_GAP - 1)) &&
      (!SPARSE_DATA || !i_frame_valid || (i_frame_data & ~data_kept) == '0);

  assign hold_ok = !stalled_r || (o_daq_tvalid && o_daq_tlast == tlast_r);
  assign data_hold_ok = !stalled_r || o_daq_tdata == tdata_r;
  assign last_ok = !o_daq_tvalid || o_daq_tlast == (word_r == 5'(WORDS - 1));
  assign whole_ok = word_r == '0 || o_daq_tvalid;
  assign owned_ok = !o_daq_tvalid || occupied_r != '0;
  assign word0_ok = !o_daq_tvalid || word_r != '0 || o_daq_tdata == word0;
  assign picked_ok = !o_daq_tvalid || word_r != head.pick || o_daq_tdata == head.word;
  assign sparse_ok = !SPARSE_DATA || !o_daq_tvalid || word_r == '0 || word_r == head.pick ||
      o_daq_tdata == (word_r == 5'd1 ? {16'd0, head.header} : 64'd0);
  assign start_ok = wait_r <= WAIT_W'(START_BOUND);
  assign count_ok = count_inc[INC_SENT:0] == inc_r[INC_SENT:0] &&
      derand_overflow == inc_r[INC_OVERFLOW];
  assign busy_ok = busy == busy_r && count_inc[INC_BUSY] == inc_r[INC_BUSY];

  // FORMAL
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // The model keeps MODEL_SLOTS frames, so the run stops short of reusing one
  always_comb begin
    assume (i_rst_n == !init_r);
    if (i_rst_n) begin
      assume (input_legal);
      assume (!(i_frame_valid && i_frame_first) || frames_r < MODEL_SLOTS);
    end
  end

  always_comb begin
    if (i_rst_n && CONTROL_CHECKS) begin
      assert (hold_ok);
      assert (last_ok);
      assert (whole_ok);
      assert (owned_ok);
      assert (start_ok);
      assert (count_ok);
      assert (busy_ok);
    end
    if (i_rst_n && CONTENT_CHECKS) begin
      assert (data_hold_ok);
      assert (word0_ok);
      assert (picked_ok);
      assert (sparse_ok);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      cover (record_done);
      cover (model_duplicate);
      cover (model_unmatched);
    end
  end
`endif

endmodule
