// Frame acceptance, decision timing and commit rules around zvj_topo.

module topo_formal #(
    parameter int N_JETS        = 12,
    parameter int N_EGS         = 8,
    parameter int N_TAUS        = 8,
    parameter int N_ALGO        = 8,
    parameter int N_ETA         = 64,
    parameter bit TIMING_CHECKS = 1'b1,
    parameter bit HEADER_CHECKS = 1'b1,
    parameter bit CLEAN_COPY    = 1'b1,  // second design fed without refused and stray beats
    parameter bit COMMIT_CHECKS = 1'b1,
    parameter bit INVARIANTS    = 1'b1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_gt_valid,
    input  logic                             i_gt_first,
    input  logic                             i_gt_last,
    input  logic [ zvj_topo_pkg::BEAT_W-1:0] i_gt_data,
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic [                     11:0] i_paddr,
    input  logic [                     31:0] i_pwdata,
    input  logic [                      3:0] i_pstrb,
    input  logic [                      2:0] i_pprot,
    output logic                             o_pready,
    output logic                             o_pslverr,
    output logic [                     31:0] o_prdata,
    output logic                             o_dec_valid,
    output logic [                     11:0] o_dec_bx,
    output logic [                     23:0] o_dec_event,
    output logic [zvj_topo_pkg::N_FLAGS-1:0] o_dec_flags,
    output logic                             o_dec_error,
    output logic [               N_ALGO-1:0] o_dec_algo
);

  localparam int N_FLAGS = zvj_topo_pkg::N_FLAGS;

  // FRAME RULES
  localparam int OPEN_GAP = 11;  // cycles from an opened first beat to the next one that opens
  localparam int SPAN = 5;  // cycles of a frame
  localparam int DELAY = 32;  // first beat to decision
  localparam logic [3:0] GAP_NONE = 4'(OPEN_GAP);
  localparam logic [2:0] SPAN_REST = 3'(SPAN - 1);

  // REGISTER MAP
  localparam logic [11:0] ADDR_COMMIT = 12'h00C;
  localparam logic [11:0] ADDR_ALGO = 12'h100;
  localparam int ALGO_STRIDE = 'h20;
  localparam int WORDS = 8;

  typedef logic [WORDS-1:0][31:0] words_t;

  // DESIGN
  zvj_topo #(
      .N_JETS(N_JETS),
      .N_EGS (N_EGS),
      .N_TAUS(N_TAUS),
      .N_ALGO(N_ALGO),
      .N_ETA (N_ETA)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_gt_valid (i_gt_valid),
      .i_gt_first (i_gt_first),
      .i_gt_last  (i_gt_last),
      .i_gt_data  (i_gt_data),
      .o_dec_valid(o_dec_valid),
      .o_dec_bx   (o_dec_bx),
      .o_dec_event(o_dec_event),
      .o_dec_flags(o_dec_flags),
      .o_dec_error(o_dec_error),
      .o_dec_algo (o_dec_algo),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .o_prdata   (o_prdata)
  );

  // ACCEPTANCE
  logic [3:0] gap_r;  // cycles since the last opened first beat, GAP_NONE for none in reach
  logic [2:0] refused_left_r;  // cycles of a refused frame still to come
  logic       first_now;
  logic       open_now;
  logic       refused_now;
  logic       in_opened;
  logic       in_refused;
  logic       stray_now;

  assign first_now = i_rst_n && i_gt_valid && i_gt_first;
  assign open_now = first_now && gap_r == GAP_NONE;
  assign refused_now = first_now && gap_r != GAP_NONE;
  assign in_opened = open_now || gap_r < 4'(SPAN);
  assign in_refused = refused_now || refused_left_r != '0;
  assign stray_now = i_rst_n && i_gt_valid && !i_gt_first && !in_opened && !in_refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r          <= GAP_NONE;
      refused_left_r <= '0;
    end else begin
      if (open_now) gap_r <= 4'd1;
      else if (gap_r != GAP_NONE) gap_r <= gap_r + 4'd1;

      if (refused_now) refused_left_r <= SPAN_REST;
      else if (open_now) refused_left_r <= '0;
      else if (refused_left_r != '0) refused_left_r <= refused_left_r - 3'd1;
    end
  end

  // DECISIONS DUE
  // Bit k is set k + 1 cycles after a first beat that opened, and a reset
  // in between drops it.
  logic [DELAY-1:0] due_r;
  logic             due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) due_r <= '0;
    else due_r <= {due_r[DELAY-2:0], open_now};
  end

  assign due = i_rst_n && due_r[DELAY-1];

  // HEADER LINE
  // Header fields of the beat DELAY cycles back, which is the first beat of
  // the frame whose decision is due.
  typedef struct packed {
    logic [N_FLAGS-1:0] flags;
    logic [23:0]        event_number;
    logic [11:0]        bx;
  } header_t;

  header_t [DELAY-1:0] header_line_r;
  header_t             header_due;

  always_ff @(posedge i_clk) begin
    header_line_r <= {
      header_line_r[DELAY-2:0], {i_gt_data[40+:N_FLAGS], i_gt_data[39:16], i_gt_data[11:0]}
    };
  end

  assign header_due = header_line_r[DELAY-1];

  // CLEAN COPY
  // The same stream with every beat outside an opened frame removed, so
  // refused frames and stray beats are gone and nothing else changes.
  logic               clean_valid;
  logic [       11:0] clean_bx;
  logic [       23:0] clean_event;
  logic [N_FLAGS-1:0] clean_flags;
  logic               clean_error;

  if (CLEAN_COPY) begin : g_clean
    /* verilator lint_off UNUSEDSIGNAL */
    logic [N_ALGO-1:0] clean_algo;  // cut with the pair engines in the proof
    /* verilator lint_on UNUSEDSIGNAL */

    zvj_topo #(
        .N_JETS(N_JETS),
        .N_EGS (N_EGS),
        .N_TAUS(N_TAUS),
        .N_ALGO(N_ALGO),
        .N_ETA (N_ETA)
    ) u_clean (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_gt_valid (i_gt_valid && in_opened),
        .i_gt_first (i_gt_first),
        .i_gt_last  (i_gt_last),
        .i_gt_data  (i_gt_data),
        .o_dec_valid(clean_valid),
        .o_dec_bx   (clean_bx),
        .o_dec_event(clean_event),
        .o_dec_flags(clean_flags),
        .o_dec_error(clean_error),
        .o_dec_algo (clean_algo),
        .i_psel     (i_psel),
        .i_penable  (i_penable),
        .i_pwrite   (i_pwrite),
        .i_paddr    (i_paddr),
        .i_pwdata   (i_pwdata),
        .i_pstrb    (i_pstrb),
        .i_pprot    (i_pprot),
        .o_pready   (),
        .o_pslverr  (),
        .o_prdata   ()
    );
  end else begin : g_no_clean
    assign clean_valid = o_dec_valid;
    assign clean_bx    = o_dec_bx;
    assign clean_event = o_dec_event;
    assign clean_flags = o_dec_flags;
    assign clean_error = o_dec_error;
  end

  // APB MASTER RULES
  // A transfer starts with a setup cycle and holds its address, direction
  // and write data until the access cycle that completes it.
  logic        apb_open_r = 1'b0;  // a transfer was under way at the end of the last cycle
  logic [11:0] apb_addr_r;
  logic        apb_write_r;
  logic [31:0] apb_wdata_r;
  logic [ 3:0] apb_strb_r;
  logic [ 2:0] apb_prot_r;

  always_ff @(posedge i_clk) begin
    apb_open_r  <= i_psel && !(i_penable && o_pready);
    apb_addr_r  <= i_paddr;
    apb_write_r <= i_pwrite;
    apb_wdata_r <= i_pwdata;
    apb_strb_r  <= i_pstrb;
    apb_prot_r  <= i_pprot;
  end

  // STAGED AND ACTIVE SETS
  // The staged set is kept as register words with the unnamed bits zero.
  function automatic logic [31:0] field_mask(int word);
    case (word)
      0:       return 32'h0000_0001;
      1, 3:    return 32'h3F3F_01F3;
      2, 4:    return 32'h0000_FFFF;
      5:       return 32'h3F3F_3F3F;
      6:       return 32'h1FFF_1FFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic zvj_topo_pkg::leg_t leg_of(logic [31:0] select, logic [31:0] et);
    zvj_topo_pkg::leg_t leg;
    leg.list    = zvj_topo_pkg::list_t'(select[1:0]);
    leg.rank    = select[7:4];
    leg.iso     = select[8];
    leg.eta_min = select[21:16];
    leg.eta_max = select[29:24];
    leg.et_min  = et[15:0];
    return leg;
  endfunction

  function automatic zvj_topo_pkg::algo_t algo_of(words_t words);
    zvj_topo_pkg::algo_t algo;
    algo.enable           = words[0][0];
    algo.leg_a            = leg_of(words[1], words[2]);
    algo.leg_b            = leg_of(words[3], words[4]);
    algo.windows.deta_min = words[5][5:0];
    algo.windows.deta_max = words[5][13:8];
    algo.windows.dphi_min = words[5][21:16];
    algo.windows.dphi_max = words[5][29:24];
    algo.windows.dr2_min  = words[6][12:0];
    algo.windows.dr2_max  = words[6][28:16];
    algo.windows.mass_min = words[7][15:0];
    algo.windows.mass_max = words[7][31:16];
    return algo;
  endfunction

  logic                [      11:0] byte_addr;
  logic                             write_done;
  logic                             commit_addr;
  logic                             algo_addr;
  logic                [      31:0] strobe_mask;
  logic                             locked_write;
  logic                             commit_now;
  logic                             take_now;
  logic                             take_r;  // the design loads the set of the frame that took it
  logic                             taken_r;  // first cycle with the new set
  logic                             pending_r;  // PENDING as STATUS would read it
  words_t              [N_ALGO-1:0] staged_r;
  words_t              [N_ALGO-1:0] commit_r;  // staged set of the commit cycle
  words_t              [N_ALGO-1:0] active_r;
  zvj_topo_pkg::algo_t [N_ALGO-1:0] active_ref;
  zvj_topo_pkg::algo_t [N_ALGO-1:0] commit_ref;

  assign byte_addr = {i_paddr[11:2], 2'b00};
  assign write_done = i_rst_n && i_psel && i_penable && i_pwrite;
  assign commit_addr = byte_addr == ADDR_COMMIT;
  assign algo_addr = byte_addr >= ADDR_ALGO &&
      int'(byte_addr) < int'(ADDR_ALGO) + ALGO_STRIDE * N_ALGO;
  assign locked_write = write_done && pending_r && (commit_addr || algo_addr);
  assign commit_now = write_done && !pending_r && commit_addr && i_pstrb[0] && i_pwdata[0];
  assign take_now = open_now && (pending_r || commit_now);

  always_comb begin
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      strobe_mask[bit_index] = i_pstrb[bit_index/8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      take_r    <= 1'b0;
      taken_r   <= 1'b0;
      staged_r  <= '0;
      commit_r  <= '0;
      active_r  <= '0;
    end else begin
      pending_r <= commit_now || (pending_r && !take_r);
      take_r    <= take_now;
      taken_r   <= take_r;
      if (commit_now) commit_r <= staged_r;
      if (take_r) active_r <= commit_r;
      if (write_done && !pending_r && algo_addr) begin
        for (int algo = 0; algo < N_ALGO; algo++) begin
          for (int word = 0; word < WORDS; word++) begin
            if (int'(byte_addr) - int'(ADDR_ALGO) == algo * ALGO_STRIDE + 4 * word) begin
              staged_r[algo][word] <= ((staged_r[algo][word] & ~strobe_mask) |
                  (i_pwdata & strobe_mask)) & field_mask(word);
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int algo = 0; algo < N_ALGO; algo++) begin
      active_ref[algo] = algo_of(active_r[algo]);
      commit_ref[algo] = algo_of(commit_r[algo]);
    end
  end

  // Active set of the cycle before, for the hold check
  zvj_topo_pkg::algo_t [N_ALGO-1:0] active_prev_r;
  logic                             run_prev_r = 1'b0;  // out of reset in the cycle before

  always_ff @(posedge i_clk) begin
    active_prev_r <= u_dut.active;
    run_prev_r    <= i_rst_n;
  end

  // DESIGN STATE
  // The receivers work on the registered beat, one cycle after the rules
  // above, and a frame sits in the decision queue from o_event (bit 4 of
  // due_r) until its algorithm bits (bit 30).
  localparam int QUEUE = 3;

  logic [3:0] gap_prev_r;
  logic       valid_prev_r;
  logic       clean_valid_prev_r;
  logic       first_prev_r;
  int         waiting;

  always_ff @(posedge i_clk) begin
    gap_prev_r         <= i_rst_n ? gap_r : GAP_NONE;
    valid_prev_r       <= i_rst_n && i_gt_valid;
    clean_valid_prev_r <= i_rst_n && i_gt_valid && in_opened;
    first_prev_r       <= i_rst_n && i_gt_first;
  end

  always_comb begin
    waiting = 0;
    for (int stage = 5; stage < DELAY - 1; stage++) waiting += int'(due_r[stage]);
  end

  // Opened first beats in due_r are OPEN_GAP or more apart, and gap_r counts
  // from the newest of them.
  function automatic logic due_spaced(logic [DELAY-1:0] line, logic [3:0] gap);
    logic ok = gap >= 4'd1 && gap <= GAP_NONE && (gap == GAP_NONE || line[int'(gap)-1]);
    for (int stage = 0; stage < DELAY; stage++) begin
      if (line[stage] && stage < OPEN_GAP - 1 && gap != 4'(stage + 1)) ok = 1'b0;
      for (int later = stage + 1; later < DELAY && later < stage + OPEN_GAP; later++) begin
        if (line[stage] && line[later]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // CHECK TERMS
  // Each term is one expression, so the formal run and the SVA run read the
  // same rule.
  logic apb_legal;
  logic decided_ok;
  logic opened_ok;
  logic header_ok;
  logic unshifted_ok;
  logic active_ok;
  logic active_held_ok;
  logic lock_ok;
  logic shadow_ok;
  logic receiver_ok;
  logic queue_ok;
  logic clean_receiver_ok;
  logic clean_queue_ok;

  assign apb_legal = (!i_penable || i_psel) && (apb_open_r ?
      i_psel && i_penable && i_paddr == apb_addr_r && i_pwrite == apb_write_r &&
      i_pprot == apb_prot_r && (!i_pwrite || (i_pwdata == apb_wdata_r && i_pstrb == apb_strb_r)) :
      !i_penable);

  // Decisions
  assign decided_ok = !due || o_dec_valid;
  assign opened_ok = !o_dec_valid || due;
  assign header_ok = !due ||
      (o_dec_bx == header_due.bx && o_dec_event == header_due.event_number &&
       o_dec_flags == header_due.flags);
  assign unshifted_ok = o_dec_valid == clean_valid && (!o_dec_valid ||
      {o_dec_bx, o_dec_event, o_dec_flags, o_dec_error} ==
      {clean_bx, clean_event, clean_flags, clean_error});

  // Commit
  assign active_ok = u_dut.active == active_ref;
  assign active_held_ok = !run_prev_r || taken_r || u_dut.active == active_prev_r;
  assign lock_ok = !locked_write || o_pslverr;

  // Invariants for the induction
  assign shadow_ok = due_spaced(due_r, gap_r) && refused_left_r <= SPAN_REST;
  assign receiver_ok = u_dut.u_rx.gap_r == gap_prev_r && u_dut.u_rx.gt_valid_r == valid_prev_r &&
      u_dut.u_rx.gt_first_r == first_prev_r;
  assign queue_ok = u_dut.u_out.write_r < 2'(QUEUE) && u_dut.u_out.read_r < 2'(QUEUE) &&
      (int'(u_dut.u_out.write_r) + QUEUE - int'(u_dut.u_out.read_r)) % QUEUE ==
      waiting % QUEUE;

  if (CLEAN_COPY) begin : g_clean_state
    assign clean_receiver_ok = g_clean.u_clean.u_rx.gap_r == gap_prev_r &&
        g_clean.u_clean.u_rx.gt_valid_r == clean_valid_prev_r &&
        g_clean.u_clean.u_rx.gt_first_r == first_prev_r;
    assign clean_queue_ok = g_clean.u_clean.u_out.write_r < 2'(QUEUE) &&
        g_clean.u_clean.u_out.read_r < 2'(QUEUE) && (int'(g_clean.u_clean.u_out.write_r) + QUEUE -
        int'(g_clean.u_clean.u_out.read_r)) % QUEUE == waiting % QUEUE;
  end else begin : g_no_clean_state
    assign clean_receiver_ok = 1'b1;
    assign clean_queue_ok = 1'b1;
  end

  // FORMAL
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (apb_legal);
  end

  always_comb begin
    if (i_rst_n && TIMING_CHECKS) begin
      assert (decided_ok);
      assert (opened_ok);
    end
    if (i_rst_n && HEADER_CHECKS) begin
      assert (header_ok);
    end
    if (i_rst_n && CLEAN_COPY) begin
      assert (unshifted_ok);
    end
    if (i_rst_n && INVARIANTS) begin
      assert (shadow_ok);
      assert (receiver_ok);
      assert (queue_ok);
    end
    if (i_rst_n && INVARIANTS && CLEAN_COPY) begin
      assert (clean_receiver_ok);
      assert (clean_queue_ok);
    end
    if (i_rst_n && COMMIT_CHECKS) begin
      assert (active_ok);
      assert (active_held_ok);
      assert (lock_ok);
    end
  end

  // Cycles since the last decision, refused first beat and stray beat
  logic [3:0] since_decision_r;
  logic [5:0] since_refused_r;
  logic [5:0] since_stray_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_decision_r <= '1;
      since_refused_r  <= '1;
      since_stray_r    <= '1;
    end else begin
      if (o_dec_valid) since_decision_r <= 4'd1;
      else if (since_decision_r != '1) since_decision_r <= since_decision_r + 4'd1;
      if (refused_now) since_refused_r <= 6'd1;
      else if (since_refused_r != '1) since_refused_r <= since_refused_r + 6'd1;
      if (stray_now) since_stray_r <= 6'd1;
      else if (since_stray_r != '1) since_stray_r <= since_stray_r + 6'd1;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      cover (o_dec_valid && since_decision_r == 4'(OPEN_GAP) && since_refused_r < 6'(DELAY) &&
             since_stray_r < 6'(DELAY));
      cover (o_dec_valid && o_dec_error);
      cover (take_r && locked_write);
      cover (taken_r && active_ref != '0);
    end
  end
`endif

endmodule
