// Pair schedule of an event and the operand feeds of the pair engines.

module zvj_topo_sched
  import zvj_topo_pkg::*;
#(
    parameter int N_JETS = 12,
    parameter int N_EGS = 8,
    parameter int N_TAUS = 8,
    parameter int N_ALGO = 8,
    localparam int S = N_JETS + N_EGS + N_TAUS,
    localparam int E = (S * (S - 1) / 2 + SPACING - 1) / SPACING
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_load,     // leg flags of a new event
    /* verilator lint_off UNUSEDSIGNAL */
    // Presence, list and rank reach the engines through the leg flags.
    input  object_t [S-1:0]             i_objects,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [S-1:0][N_ALGO-1:0] i_leg_a,
    input  logic    [S-1:0][N_ALGO-1:0] i_leg_b,
    output logic                        o_first,    // operands of schedule cycle 0
    output logic                        o_last,
    output logic    [E-1:0][  ET_W-1:0] o_et_a,
    output logic    [E-1:0][ ETA_W-1:0] o_eta_a,
    output logic    [E-1:0][ PHI_W-1:0] o_phi_a,
    output logic    [E-1:0][  ET_W-1:0] o_et_b,
    output logic    [E-1:0][ ETA_W-1:0] o_eta_b,
    output logic    [E-1:0][ PHI_W-1:0] o_phi_b,
    output logic    [E-1:0][N_ALGO-1:0] o_match     // legs met in either order
);

  // SHAPE
  localparam int CYCLES = SPACING;
  localparam int P = S * (S - 1) / 2;
  localparam bit ROTATE = E >= S;
  localparam int ROTATING = ROTATE ? S : 0;  // engines on a fixed slot and the rotating copy

  typedef struct packed {
    logic [PHI_W-1:0] phi;
    logic [ETA_W-1:0] eta;
    logic [ET_W-1:0]  et;
  } point_t;

  typedef struct packed {
    logic [N_ALGO-1:0] leg_b;
    logic [N_ALGO-1:0] leg_a;
    point_t            point;
  } record_t;

  typedef logic [E-1:0][S-1:0][CYCLES-1:0] masks_t;

  // SCHEDULE
  // With rotation, engine e below S pairs slot e with slot (e + 1 + c) mod S
  // in schedule cycle c, which covers the distances 1 to CYCLES. The pairs
  // of the longer distances, ordered by distance and then by first slot, go
  // CYCLES at a time to the other engines. Without rotation every pair, in
  // slot order, goes to the engines that way.
  function automatic int listed_slot(int index, bit side);
    int count = 0;
    int slot = -1;
    if (ROTATE) begin
      for (int distance = CYCLES + 1; 2 * distance <= S; distance++) begin
        for (int first = 0; first < S; first++) begin
          if (2 * distance < S || first < distance) begin
            if (count == index) slot = side ? (first + distance) % S : first;
            count++;
          end
        end
      end
    end else begin
      for (int first = 0; first < S; first++) begin
        for (int second = first + 1; second < S; second++) begin
          if (count == index) slot = side ? second : first;
          count++;
        end
      end
    end
    return slot;
  endfunction

  // Cycles in which position p of the feed array holds the slot that an
  // engine needs on one side. The rotating copy holds slot (p + 1 + c) mod S
  // in cycle c, so a run of pairs whose first slot steps with the cycle
  // reads one fixed position.
  function automatic masks_t mask_table(bit side);
    masks_t masks;
    for (int engine = 0; engine < E; engine++) begin
      for (int position = 0; position < S; position++) masks[engine][position] = '0;
    end
    for (int engine = ROTATING; engine < E; engine++) begin
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        int slot = listed_slot((engine - ROTATING) * CYCLES + cycle, side);
        if (slot >= 0) begin
          int position = ROTATE ? (slot + 2 * S - 1 - cycle) % S : slot;
          masks[engine][position][cycle] = 1'b1;
        end
      end
    end
    return masks;
  endfunction

  localparam masks_t MASK_A = mask_table(1'b0);
  localparam masks_t MASK_B = mask_table(1'b1);

  // SCHEDULE CYCLE
  localparam logic [CYCLES-1:0] LAST_PHASE = 1 << (CYCLES - 1);

  logic [CYCLES-1:0] phase_r;  // one-hot
  logic              running;
  logic              first_r;
  logic              last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      first_r <= 1'b0;
      last_r  <= 1'b0;
    end else begin
      phase_r <= i_load ? CYCLES'(1) : phase_r << 1;
      first_r <= phase_r[0];
      last_r  <= phase_r[CYCLES-1];
    end
  end

  assign running = phase_r != '0;

  // EVENT COPIES
  record_t [S-1:0] incoming;
  record_t [S-1:0] base_r;
  record_t [S-1:0] feed;

  for (genvar slot = 0; slot < S; slot++) begin : g_incoming
    assign incoming[slot].leg_b = i_leg_b[slot];
    assign incoming[slot].leg_a = i_leg_a[slot];
    assign incoming[slot].point.phi = i_objects[slot].phi;
    assign incoming[slot].point.eta = i_objects[slot].eta;
    assign incoming[slot].point.et = i_objects[slot].et;
  end

  always_ff @(posedge i_clk) begin
    if (i_load) base_r <= incoming;
  end

  if (ROTATE) begin : g_rotate
    record_t [S-1:0] rotate_r;

    always_ff @(posedge i_clk) begin
      for (int position = 0; position < S; position++) begin
        if (i_load) begin
          rotate_r[position] <= incoming[(position+1)%S];
        end else if (running) begin
          rotate_r[position] <= rotate_r[(position+1)%S];
        end
      end
    end

    assign feed = rotate_r;
  end else begin : g_still
    assign feed = base_r;
  end

  // OPERANDS
  record_t [E-1:0]             operand_a;
  record_t [E-1:0]             operand_b;
  logic    [E-1:0][N_ALGO-1:0] match;

  function automatic record_t any_of(record_t [S-1:0] terms);
    record_t result = '0;
    for (int position = 0; position < S; position++) result |= terms[position];
    return result;
  endfunction

  for (genvar engine = 0; engine < E; engine++) begin : g_engine
    if (engine < ROTATING) begin : g_fixed
      assign operand_a[engine] = base_r[engine];
      assign operand_b[engine] = feed[engine];
    end else begin : g_fed
      record_t [S-1:0] term_a;
      record_t [S-1:0] term_b;

      for (genvar position = 0; position < S; position++) begin : g_position
        localparam logic [CYCLES-1:0] SELECT_A = MASK_A[engine][position];
        localparam logic [CYCLES-1:0] SELECT_B = MASK_B[engine][position];

        assign term_a[position] = (phase_r & SELECT_A) != '0 ? feed[position] : '0;
        assign term_b[position] = (phase_r & SELECT_B) != '0 ? feed[position] : '0;
      end

      assign operand_a[engine] = any_of(term_a);
      assign operand_b[engine] = any_of(term_b);
    end

    assign match[engine] = (operand_a[engine].leg_a & operand_b[engine].leg_b) |
        (operand_b[engine].leg_a & operand_a[engine].leg_b);
  end

  // ENGINE INPUTS
  point_t [E-1:0]             point_a_r;
  point_t [E-1:0]             point_b_r;
  logic   [E-1:0][N_ALGO-1:0] match_r;

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < E; engine++) begin
      point_a_r[engine] <= operand_a[engine].point;
      point_b_r[engine] <= operand_b[engine].point;
    end
    if (running) begin
      match_r <= match;
    end else begin
      match_r <= '0;
    end
  end

  for (genvar engine = 0; engine < E; engine++) begin : g_out
    assign o_et_a[engine]  = point_a_r[engine].et;
    assign o_eta_a[engine] = point_a_r[engine].eta;
    assign o_phi_a[engine] = point_a_r[engine].phi;
    assign o_et_b[engine]  = point_b_r[engine].et;
    assign o_eta_b[engine] = point_b_r[engine].eta;
    assign o_phi_b[engine] = point_b_r[engine].phi;
  end

  assign o_first = first_r;
  assign o_last  = last_r;
  assign o_match = match_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every engine and cycle is decoded from the tables and the wiring above,
  // and every unordered pair of slots must come out exactly once.
  initial begin : schedule_check
    int count  [S][S];
    int slot_a;
    int slot_b;
    int hits_a;
    int hits_b;

    assert (E * CYCLES >= P && (E - 1) * CYCLES < P)
    else $fatal(1, "zvj_topo_sched: %0d engines for %0d pairs", E, P);
    assert (!ROTATE || S > 2 * CYCLES)
    else $fatal(1, "zvj_topo_sched: distances 1 to %0d are not all full at %0d slots", CYCLES, S);

    for (int first = 0; first < S; first++) begin
      for (int second = 0; second < S; second++) count[first][second] = 0;
    end

    for (int engine = 0; engine < E; engine++) begin
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        slot_a = -1;
        slot_b = -1;
        if (engine < ROTATING) begin
          hits_a = 1;
          hits_b = 1;
          slot_a = engine;
          slot_b = (engine + 1 + cycle) % S;
        end else begin
          hits_a = 0;
          hits_b = 0;
          for (int position = 0; position < S; position++) begin
            if (MASK_A[engine][position][cycle]) begin
              hits_a++;
              slot_a = ROTATE ? (position + 1 + cycle) % S : position;
            end
            if (MASK_B[engine][position][cycle]) begin
              hits_b++;
              slot_b = ROTATE ? (position + 1 + cycle) % S : position;
            end
          end
        end
        assert (hits_a == hits_b && hits_a <= 1)
        else
          $fatal(
              1,
              "zvj_topo_sched: engine %0d cycle %0d selects %0d and %0d slots",
              engine,
              cycle,
              hits_a,
              hits_b
          );
        if (hits_a == 1) begin
          assert (slot_a != slot_b)
          else
            $fatal(
                1,
                "zvj_topo_sched: engine %0d cycle %0d pairs slot %0d with itself",
                engine,
                cycle,
                slot_a
            );
          if (slot_a < slot_b) count[slot_a][slot_b]++;
          else count[slot_b][slot_a]++;
        end
      end
    end

    for (int first = 0; first < S; first++) begin
      for (int second = first + 1; second < S; second++) begin
        assert (count[first][second] == 1)
        else
          $fatal(
              1,
              "zvj_topo_sched: pair %0d-%0d scheduled %0d times",
              first,
              second,
              count[first][second]
          );
      end
    end
  end

  load_at_cycle_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> (phase_r & ~LAST_PHASE) == '0);

  match_only_in_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running |=> o_match == '0);

  first_then_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first |-> ##(CYCLES-1) o_last);
`endif

endmodule
