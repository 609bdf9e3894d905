// Topological correlator of the global trigger frame stream.

module zvj_topo
  import zvj_topo_pkg::*;
#(
    parameter int N_JETS = 12,
    parameter int N_EGS  = 8,
    parameter int N_TAUS = 8,
    parameter int N_ALGO = 8,
    parameter int N_ETA  = 64
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // GLOBAL TRIGGER FRAME
    input  logic               i_gt_valid,
    input  logic               i_gt_first,
    input  logic               i_gt_last,
    input  logic [ BEAT_W-1:0] i_gt_data,
    // DECISION
    output logic               o_dec_valid,
    output logic [       11:0] o_dec_bx,
    output logic [       23:0] o_dec_event,
    output logic [N_FLAGS-1:0] o_dec_flags,
    output logic               o_dec_error,
    output logic [ N_ALGO-1:0] o_dec_algo,
    // APB4
    input  logic               i_psel,
    input  logic               i_penable,
    input  logic               i_pwrite,
    input  logic [       11:0] i_paddr,
    input  logic [       31:0] i_pwdata,
    input  logic [        3:0] i_pstrb,
    input  logic [        2:0] i_pprot,
    output logic               o_pready,
    output logic               o_pslverr,
    output logic [       31:0] o_prdata
);

  // SIZES
  localparam int N_SLOTS = N_JETS + N_EGS + N_TAUS;
  localparam int N_PAIRS = N_SLOTS * (N_SLOTS - 1) / 2;
  localparam int N_ENGINES = (N_PAIRS + SPACING - 1) / SPACING;

  // PARAMETER CHECKS
  if (N_JETS < 1 || N_JETS > FRAME_JETS) begin : g_bad_jets
    $fatal(1, "zvj_topo: N_JETS is %0d, legal values are 1 to %0d", N_JETS, FRAME_JETS);
  end
  if (N_EGS < 1 || N_EGS > FRAME_EGS) begin : g_bad_egs
    $fatal(1, "zvj_topo: N_EGS is %0d, legal values are 1 to %0d", N_EGS, FRAME_EGS);
  end
  if (N_TAUS < 1 || N_TAUS > FRAME_TAUS) begin : g_bad_taus
    $fatal(1, "zvj_topo: N_TAUS is %0d, legal values are 1 to %0d", N_TAUS, FRAME_TAUS);
  end
  if (N_ALGO < 1 || N_ALGO > N_ALGO_MAX) begin : g_bad_algo
    $fatal(1, "zvj_topo: N_ALGO is %0d, legal values are 1 to %0d", N_ALGO, N_ALGO_MAX);
  end
  if (N_ETA < 1 || N_ETA > COSH_ENTRIES) begin : g_bad_eta
    $fatal(1, "zvj_topo: N_ETA is %0d, legal values are 1 to %0d", N_ETA, COSH_ENTRIES);
  end

  // FRAME RECEIVER
  logic                  open;
  logic                  refused;
  logic                  stray;
  logic                  event_valid;
  logic                  malformed;
  logic                  index_error;
  object_t [N_SLOTS-1:0] objects;
  header_t               header;

  zvj_topo_rx #(
      .N_JETS(N_JETS),
      .N_EGS (N_EGS),
      .N_TAUS(N_TAUS),
      .N_ETA (N_ETA)
  ) u_rx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_gt_valid   (i_gt_valid),
      .i_gt_first   (i_gt_first),
      .i_gt_last    (i_gt_last),
      .i_gt_data    (i_gt_data),
      .o_open       (open),
      .o_refused    (refused),
      .o_stray      (stray),
      .o_event      (event_valid),
      .o_malformed  (malformed),
      .o_index_error(index_error),
      .o_objects    (objects),
      .o_header     (header)
  );

  // REGISTERS
  algo_t [N_ALGO-1:0] active;

  zvj_topo_regs #(
      .N_ALGO(N_ALGO)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_prdata     (o_prdata),
      .i_open       (open),
      .i_refused    (refused),
      .i_stray      (stray),
      .i_event      (event_valid),
      .i_malformed  (malformed),
      .i_index_error(index_error),
      .i_dec_valid  (o_dec_valid),
      .i_dec_algo   (o_dec_algo),
      .o_active     (active)
  );

  // LEG FLAGS
  logic                           legs_valid;
  logic [N_SLOTS-1:0][N_ALGO-1:0] leg_a;
  logic [N_SLOTS-1:0][N_ALGO-1:0] leg_b;

  zvj_topo_qual #(
      .N_JETS(N_JETS),
      .N_EGS (N_EGS),
      .N_TAUS(N_TAUS),
      .N_ALGO(N_ALGO)
  ) u_qual (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (event_valid),
      .i_objects(objects),
      .i_active (active),
      .o_valid  (legs_valid),
      .o_leg_a  (leg_a),
      .o_leg_b  (leg_b)
  );

  // PAIR SCHEDULE
  logic                             schedule_first;
  logic                             schedule_last;
  logic [N_ENGINES-1:0][  ET_W-1:0] et_a;
  logic [N_ENGINES-1:0][ ETA_W-1:0] eta_a;
  logic [N_ENGINES-1:0][ PHI_W-1:0] phi_a;
  logic [N_ENGINES-1:0][  ET_W-1:0] et_b;
  logic [N_ENGINES-1:0][ ETA_W-1:0] eta_b;
  logic [N_ENGINES-1:0][ PHI_W-1:0] phi_b;
  logic [N_ENGINES-1:0][N_ALGO-1:0] match;

  zvj_topo_sched #(
      .N_JETS(N_JETS),
      .N_EGS (N_EGS),
      .N_TAUS(N_TAUS),
      .N_ALGO(N_ALGO)
  ) u_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (legs_valid),
      .i_objects(objects),
      .i_leg_a  (leg_a),
      .i_leg_b  (leg_b),
      .o_first  (schedule_first),
      .o_last   (schedule_last),
      .o_et_a   (et_a),
      .o_eta_a  (eta_a),
      .o_phi_a  (phi_a),
      .o_et_b   (et_b),
      .o_eta_b  (eta_b),
      .o_phi_b  (phi_b),
      .o_match  (match)
  );

  // PAIR ENGINES AND WINDOW CHECKS
  limits_t [   N_ALGO-1:0]             limits;
  logic    [N_ENGINES-1:0][N_ALGO-1:0] hits;

  for (genvar engine = 0; engine < N_ENGINES; engine++) begin : g_engine
    zvj_topo_slice #(
        .N_ALGO(N_ALGO)
    ) u_slice (
        .i_clk   (i_clk),
        .i_et_a  (et_a[engine]),
        .i_eta_a (eta_a[engine]),
        .i_phi_a (phi_a[engine]),
        .i_et_b  (et_b[engine]),
        .i_eta_b (eta_b[engine]),
        .i_phi_b (phi_b[engine]),
        .i_match (match[engine]),
        .i_limits(limits),
        .o_hit   (hits[engine])
    );
  end

  // OR TREE
  logic              fire_valid;
  logic [N_ALGO-1:0] fire;

  zvj_topo_check #(
      .N_ENGINES(N_ENGINES),
      .N_ALGO   (N_ALGO)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_event     (event_valid),
      .i_active    (active),
      .i_first     (schedule_first),
      .i_last      (schedule_last),
      .i_hit       (hits),
      .o_limits    (limits),
      .o_fire_valid(fire_valid),
      .o_fire      (fire)
  );

  // DECISION
  zvj_topo_out #(
      .N_ALGO(N_ALGO)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_event     (event_valid),
      .i_header    (header),
      .i_malformed (malformed),
      .i_fire_valid(fire_valid),
      .i_fire      (fire),
      .o_dec_valid (o_dec_valid),
      .o_dec_bx    (o_dec_bx),
      .o_dec_event (o_dec_event),
      .o_dec_flags (o_dec_flags),
      .o_dec_error (o_dec_error),
      .o_dec_algo  (o_dec_algo)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // A build with -Wno-fatal only warns at the elaboration checks above,
  // so the simulation stops here as well.
  initial begin
    assert (N_JETS >= 1 && N_JETS <= FRAME_JETS && N_EGS >= 1 && N_EGS <= FRAME_EGS &&
            N_TAUS >= 1 && N_TAUS <= FRAME_TAUS && N_ALGO >= 1 && N_ALGO <= N_ALGO_MAX &&
            N_ETA >= 1 && N_ETA <= COSH_ENTRIES)
    else $fatal(1, "zvj_topo: illegal parameters");
  end

  fire_before_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire_valid |=> o_dec_valid);
`endif

endmodule
