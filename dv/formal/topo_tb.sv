// Random frames, stray beats, resets and APB traffic for the topo_formal checks.

module topo_tb #(
    parameter int N_JETS = 12,
    parameter int N_EGS  = 8,
    parameter int N_TAUS = 8,
    parameter int N_ALGO = 8,
    parameter int N_ETA  = 64,
    parameter int CYCLES = 200000
);

  localparam int BEAT_W = zvj_topo_pkg::BEAT_W;
  localparam int N_FLAGS = zvj_topo_pkg::N_FLAGS;
  localparam int BEATS = 5;
  localparam int OPEN_GAP = 11;
  localparam int DELAY = 32;

  // FAULT KINDS
  localparam int FAULT_NONE = 0;
  localparam int FAULT_VALID_LOW = 1;
  localparam int FAULT_LAST_EARLY = 2;
  localparam int FAULT_LAST_MISSING = 3;

  logic               clk;
  logic               rst_n;
  logic               gt_valid;
  logic               gt_first;
  logic               gt_last;
  logic [ BEAT_W-1:0] gt_data;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic [       11:0] paddr;
  logic [       31:0] pwdata;
  logic [        3:0] pstrb;
  logic [        2:0] pprot;
  // The responses and decisions are checked inside the harness.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               pready;
  logic               pslverr;
  logic [       31:0] prdata;
  logic               dec_valid;
  logic [       11:0] dec_bx;
  logic [       23:0] dec_event;
  logic [N_FLAGS-1:0] dec_flags;
  logic               dec_error;
  logic [ N_ALGO-1:0] dec_algo;
  /* verilator lint_on UNUSEDSIGNAL */

  topo_formal #(
      .N_JETS(N_JETS),
      .N_EGS (N_EGS),
      .N_TAUS(N_TAUS),
      .N_ALGO(N_ALGO),
      .N_ETA (N_ETA)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_gt_valid (gt_valid),
      .i_gt_first (gt_first),
      .i_gt_last  (gt_last),
      .i_gt_data  (gt_data),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (pprot),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_prdata   (prdata),
      .o_dec_valid(dec_valid),
      .o_dec_bx   (dec_bx),
      .o_dec_event(dec_event),
      .o_dec_flags(dec_flags),
      .o_dec_error(dec_error),
      .o_dec_algo (dec_algo)
  );

  initial clk = 1'b0;

  always #5 clk = !clk;

  function automatic logic [BEAT_W-1:0] random_row();
    logic [BEAT_W-1:0] row;
    for (int index = 0; index < BEAT_W / 32; index++) row[index*32+:32] = $urandom;
    return row;
  endfunction

  // FRAME STIMULUS
  // Each first beat draws the cycles to the next one, from 1 upwards, so
  // frames come at every spacing and a short one cuts the frame before.
  int   beat;  // beat being sent, -1 between frames
  int   next_first;
  int   fault;
  int   fault_beat;
  logic empty_lists;  // no object present, so no index error

  function automatic int frame_spacing();
    int pick = $urandom_range(99);
    if (pick < 35) return OPEN_GAP;
    if (pick < 60) return $urandom_range(OPEN_GAP - 1, 1);
    if (pick < 85) return $urandom_range(20, OPEN_GAP + 1);
    return $urandom_range(80, 21);
  endfunction

  task automatic drive_frame();
    gt_valid = 1'b0;
    gt_first = 1'($urandom);
    gt_last  = 1'($urandom);
    gt_data  = random_row();

    if (next_first == 0) begin
      beat        = 0;
      next_first  = frame_spacing();
      empty_lists = 1'($urandom);
      fault       = $urandom_range(4) == 0 ? $urandom_range(3, 1) : FAULT_NONE;
      case (fault)
        FAULT_VALID_LOW:  fault_beat = $urandom_range(BEATS - 1, 1);
        FAULT_LAST_EARLY: fault_beat = $urandom_range(BEATS - 2);
        default:          fault_beat = BEATS - 1;
      endcase
    end
    next_first--;

    if (beat >= 0) begin
      gt_valid = 1'b1;
      gt_first = beat == 0;
      gt_last  = beat == BEATS - 1;
      if (beat >= 1 && beat <= 3 && empty_lists) gt_data = '0;
      if (beat == fault_beat) begin
        case (fault)
          FAULT_VALID_LOW:    gt_valid = 1'b0;
          FAULT_LAST_EARLY:   gt_last = 1'b1;
          FAULT_LAST_MISSING: gt_last = 1'b0;
          default:            ;
        endcase
      end
      beat = beat == BEATS - 1 ? -1 : beat + 1;
    end else if ($urandom_range(11) == 0) begin
      gt_valid = 1'b1;
      gt_first = 1'b0;
    end
  endtask

  // APB MASTER
  // A transfer is a setup cycle and access cycles until PREADY, seen by the
  // harness as the end of an open transfer.
  localparam int APB_IDLE = 0;
  localparam int APB_SETUP = 1;
  localparam int APB_ACCESS = 2;

  int apb_state;
  int apb_wait;

  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom);
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
    pprot   = 3'($urandom);
  endtask

  task automatic apb_start();
    int pick = $urandom_range(99);
    int algo = $urandom_range(N_ALGO < 8 ? N_ALGO : N_ALGO - 1);
    psel    = 1'b1;
    penable = 1'b0;
    pprot   = 3'($urandom);
    pwdata  = $urandom;
    pstrb   = $urandom_range(3) == 0 ? 4'($urandom) : 4'hF;
    if (pick < 40) begin
      pwrite = 1'b1;
      paddr  = 12'('h100 + 'h20 * algo + 4 * $urandom_range(7));
    end else if (pick < 60) begin
      pwrite    = 1'b1;
      paddr     = 12'h00C;
      pwdata[0] = $urandom_range(6) != 0;
      pstrb[0]  = $urandom_range(6) != 0;
    end else if (pick < 75) begin
      pwrite = 1'b0;
      paddr  = 12'h010;
    end else if (pick < 85) begin
      pwrite = 1'b0;
      paddr  = 12'($urandom);
    end else begin
      pwrite = 1'b1;
      paddr  = 12'($urandom_range(3) == 0 ? 'h014 : $urandom);
    end
    paddr[1:0] = 2'($urandom);
  endtask

  task automatic drive_apb();
    if (apb_state == APB_ACCESS && !u_harness.apb_open_r) apb_state = APB_IDLE;
    case (apb_state)
      APB_IDLE: begin
        if (apb_wait > 0) begin
          apb_wait--;
          apb_idle();
        end else begin
          apb_start();
          apb_state = APB_SETUP;
          apb_wait  = $urandom_range(9) == 0 ? $urandom_range(60) : $urandom_range(4);
        end
      end
      APB_SETUP: begin
        penable   = 1'b1;
        apb_state = APB_ACCESS;
      end
      default: ;
    endcase
  endtask

  // CHECK ACTIVITY
  int decisions;
  int errors;
  int opens_at_gap;
  int refused_at                                                                      [OPEN_GAP];
  int strays;
  int shadowed;  // decisions with a refused and a stray beat in the last DELAY cycles
  int commits;
  int takes;
  int changes;
  int locked;
  int resets;
  int since_open;
  int since_refused;
  int since_stray;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_open    <= 1000;
      since_refused <= 1000;
      since_stray   <= 1000;
    end else begin
      since_open    <= u_harness.open_now ? 1 : since_open + 1;
      since_refused <= u_harness.refused_now ? 1 : since_refused + 1;
      since_stray   <= u_harness.stray_now ? 1 : since_stray + 1;
      if (dec_valid) decisions <= decisions + 1;
      if (dec_valid && dec_error) errors <= errors + 1;
      if (dec_valid && since_refused < DELAY && since_stray < DELAY) shadowed <= shadowed + 1;
      if (u_harness.open_now && since_open == OPEN_GAP) opens_at_gap <= opens_at_gap + 1;
      if (u_harness.refused_now && since_open < OPEN_GAP) begin
        refused_at[since_open] <= refused_at[since_open] + 1;
      end
      if (u_harness.stray_now) strays <= strays + 1;
      if (u_harness.commit_now) commits <= commits + 1;
      if (u_harness.take_r) takes <= takes + 1;
      if (u_harness.taken_r && u_harness.active_prev_r != u_harness.u_dut.active) begin
        changes <= changes + 1;
      end
      if (u_harness.locked_write) locked <= locked + 1;
    end
  end

  // RUN
  int reset_left;

  initial begin
    rst_n      = 1'b0;
    reset_left = 3;
    beat       = -1;
    next_first = 5;
    fault      = FAULT_NONE;
    fault_beat = -1;
    apb_state  = APB_IDLE;
    apb_wait   = 2;
    apb_idle();
    drive_frame();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (reset_left > 0) begin
        reset_left--;
      end else if ($urandom_range(2999) == 0) begin
        reset_left = $urandom_range(3, 1);
        resets++;
      end
      rst_n = reset_left == 0;
      drive_frame();
      drive_apb();
    end

    $display("topo_tb: %0d decisions, %0d with error, %0d after refused and stray beats",
             decisions, errors, shadowed);
    $display("topo_tb: %0d opens 11 cycles apart, %0d stray beats, %0d resets", opens_at_gap,
             strays, resets);
    $write("topo_tb: refused at spacing 1 to 10:");
    for (int gap = 1; gap < OPEN_GAP; gap++) $write(" %0d", refused_at[gap]);
    $display("");
    $display("topo_tb: %0d commits, %0d taken, %0d changed the set, %0d locked writes", commits,
             takes, changes, locked);
    if (decisions == 0 || errors == 0 || errors == decisions || shadowed == 0 ||
        opens_at_gap == 0 || strays == 0 || resets == 0 || commits == 0 || takes == 0 ||
        changes == 0 || locked == 0) begin
      $fatal(1, "topo_tb: a check never fired");
    end
    for (int gap = 1; gap < OPEN_GAP; gap++) begin
      if (refused_at[gap] == 0) $fatal(1, "topo_tb: no first beat refused at spacing %0d", gap);
    end
    $display("topo_tb: all checks fired");
    $finish;
  end

endmodule
