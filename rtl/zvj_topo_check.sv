// Window settings, OR tree of the engine hits and the event OR of every algorithm.

module zvj_topo_check
  import zvj_topo_pkg::*;
#(
    parameter int N_ENGINES = 35,
    parameter int N_ALGO = 8
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_event,       // object array of a frame
    /* verilator lint_off UNUSEDSIGNAL */
    // The legs are taken by zvj_topo_qual.
    input  algo_t   [   N_ALGO-1:0]             i_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                i_first,       // operands of schedule cycle 0
    input  logic                                i_last,
    input  logic    [N_ENGINES-1:0][N_ALGO-1:0] i_hit,         // PAIR_LAT + 1 after the operands
    output limits_t [   N_ALGO-1:0]             o_limits,      // compare copy, to the slices
    output logic                                o_fire_valid,
    output logic    [   N_ALGO-1:0]             o_fire
);

  // PIPELINE SHAPE
  // The operands of schedule cycle 0 reach the engines OPERAND_LAT cycles
  // after the first beat. The OR tree takes the cycles that are left before
  // FIRE_LAT once the last schedule cycle has been compared.
  localparam int CYCLES = SPACING;
  localparam int OPERAND_LAT = OBJ_LAT + 3;
  localparam int OR_LEVELS = FIRE_LAT - OPERAND_LAT - PAIR_LAT - (CYCLES - 1) - 2;
  localparam int MARK_DEPTH = PAIR_LAT + OR_LEVELS + 1;
  localparam int LOAD_MARK = PAIR_LAT - 2;  // compare copy loaded, cycle before the results
  localparam int RESULT_MARK = PAIR_LAT - 1;  // first results compared in the slices
  localparam int ACC_MARK = MARK_DEPTH - 1;

  function automatic int power(int base, int exponent);
    int result = 1;
    for (int step = 0; step < exponent; step++) result *= base;
    return result;
  endfunction

  function automatic int fan_in();
    int fan = N_ENGINES;
    for (int candidate = N_ENGINES; candidate >= 1; candidate--) begin
      if (power(candidate, OR_LEVELS) >= N_ENGINES) fan = candidate;
    end
    return fan;
  endfunction

  localparam int FAN = fan_in();

  function automatic int count_at(int level);
    int width = power(FAN, level);
    return (N_ENGINES + width - 1) / width;
  endfunction

  // SETTINGS COPIES
  // The event copy is taken with the object array, while the active set is
  // still that of the event. The compare copy is taken from it in the cycle
  // before the first pair results, so it holds through the eleven result
  // cycles while the event copy already takes the next event.
  limits_t [N_ALGO-1:0] event_set_r;
  limits_t [N_ALGO-1:0] compare_set_r;

  logic [MARK_DEPTH-1:0] first_r;
  logic [MARK_DEPTH-1:0] last_r;

  always_ff @(posedge i_clk) begin
    for (int algo = 0; algo < N_ALGO; algo++) begin
      if (i_event) begin
        event_set_r[algo].windows <= i_active[algo].windows;
        event_set_r[algo].enable  <= i_active[algo].enable;
      end
      if (first_r[LOAD_MARK]) compare_set_r[algo] <= event_set_r[algo];
    end
  end

  assign o_limits = compare_set_r;

  // SCHEDULE MARKERS
  // first_r[k] and last_r[k] are high OPERAND_LAT + 1 + k cycles after the
  // first beat for schedule cycles 0 and CYCLES - 1.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
      last_r  <= '0;
    end else begin
      first_r <= {first_r[MARK_DEPTH-2:0], i_first};
      last_r  <= {last_r[MARK_DEPTH-2:0], i_last};
    end
  end

  // OR TREE
  // The hits come registered from the slices. One register per level, FAN
  // engines into one, so that the last level holds a single word.
  for (genvar level = 0; level <= OR_LEVELS; level++) begin : g_level
    localparam int COUNT = count_at(level);

    logic [COUNT-1:0][N_ALGO-1:0] node;

    if (level == 0) begin : g_hits
      assign node = i_hit;
    end else begin : g_or
      localparam int PREV_COUNT = count_at(level - 1);

      logic [COUNT-1:0][N_ALGO-1:0] node_nxt;
      logic [COUNT-1:0][N_ALGO-1:0] node_r;

      always_comb begin
        for (int index = 0; index < COUNT; index++) begin
          node_nxt[index] = '0;
          for (int leaf = index * FAN; leaf < (index + 1) * FAN && leaf < PREV_COUNT; leaf++) begin
            node_nxt[index] |= g_level[level-1].node[leaf];
          end
        end
      end

      always_ff @(posedge i_clk) node_r <= node_nxt;

      assign node = node_r;
    end
  end

  // EVENT OR
  logic [N_ALGO-1:0] any_hit;
  logic [N_ALGO-1:0] acc_nxt;
  logic [N_ALGO-1:0] acc_r;
  logic [N_ALGO-1:0] fire_r;
  logic              fire_valid_r;

  assign any_hit = g_level[OR_LEVELS].node[0];
  assign acc_nxt = (first_r[ACC_MARK] ? '0 : acc_r) | any_hit;

  always_ff @(posedge i_clk) begin
    acc_r <= acc_nxt;
    if (last_r[ACC_MARK]) fire_r <= acc_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fire_valid_r <= 1'b0;
    end else begin
      fire_valid_r <= last_r[ACC_MARK];
    end
  end

  assign o_fire_valid = fire_valid_r;
  assign o_fire = fire_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Frames in flight at a reset leave the delay line with it, as they leave
  // the pipeline, so the checks below hold across a reset.
  localparam int FIRE_DUE = FIRE_LAT - OBJ_LAT;

  logic [FIRE_DUE-1:0] event_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_due_r <= '0;
    end else begin
      event_due_r <= {event_due_r[FIRE_DUE-2:0], i_event};
    end
  end

  initial begin
    assert (OR_LEVELS >= 1 && PAIR_LAT >= 2)
    else $fatal(1, "zvj_topo_check: no room for the OR tree before FIRE_LAT");
    assert (count_at(OR_LEVELS) == 1)
    else
      $fatal(
          1, "zvj_topo_check: OR tree of fan-in %0d ends in %0d words", FAN, count_at(OR_LEVELS)
      );
  end

  events_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |=> !i_event [* (CYCLES - 1)]);

  schedule_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_first == event_due_r[OPERAND_LAT-OBJ_LAT-1]);

  schedule_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> ##(CYCLES-1) i_last);

  fire_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fire_valid == event_due_r[FIRE_DUE-1]);

  compare_copy_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_r[RESULT_MARK] |=> $stable(
      compare_set_r
  ) [* (CYCLES - 1)]);
`endif

endmodule
