// Gate-level check that zvj_topo leaves reset with known control outputs.

`timescale 1ns / 1ps

`ifndef ZVJ_TOPO_N_ALGO
`define ZVJ_TOPO_N_ALGO 4
`endif
`ifndef ZVJ_SAMPLE_CYCLES
`define ZVJ_SAMPLE_CYCLES 400
`endif

module zvj_topo_gate_reset_tb;

  localparam N_ALGO = `ZVJ_TOPO_N_ALGO;
  localparam SAMPLE_CYCLES = `ZVJ_SAMPLE_CYCLES;
  localparam N_CONTROL = 3;
  localparam HALF_PERIOD = 1.136;
  localparam DECISION_LAT = 32;
  localparam ID_VALUE = 32'h5A565401;

  reg               clk;
  reg               rst_n;
  reg               gt_valid;
  reg               gt_first;
  reg               gt_last;
  reg  [     255:0] gt_data;
  reg               psel;
  reg               penable;
  reg               pwrite;
  reg  [      11:0] paddr;
  reg  [      31:0] pwdata;
  reg  [       3:0] pstrb;
  reg  [       2:0] pprot;

  wire              dec_valid;
  wire [      11:0] dec_bx;
  wire [      23:0] dec_event;
  wire [       4:0] dec_flags;
  wire              dec_error;
  wire [N_ALGO-1:0] dec_algo;
  wire              pready;
  wire              pslverr;
  wire [      31:0] prdata;

  zvj_topo u_top (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_gt_valid (gt_valid),
      .i_gt_first (gt_first),
      .i_gt_last  (gt_last),
      .i_gt_data  (gt_data),
      .o_dec_valid(dec_valid),
      .o_dec_bx   (dec_bx),
      .o_dec_event(dec_event),
      .o_dec_flags(dec_flags),
      .o_dec_error(dec_error),
      .o_dec_algo (dec_algo),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (pprot),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_prdata   (prdata)
  );

  // CONTROL OUTPUTS
  wire [N_CONTROL-1:0] control = {dec_valid, pready, pslverr};

  function [8*12-1:0] control_name;
    input integer index;
    begin
      case (index)
        2:       control_name = "o_dec_valid";
        1:       control_name = "o_pready";
        default: control_name = "o_pslverr";
      endcase
    end
  endfunction

`ifdef ZVJ_X_PROBES
`include "zvj_x_probes.vh"
`endif

  // CLOCK
  // The clock is the only signal with a start value. Every flop of the
  // netlist starts at X.
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // FRAMES
  // First beats, in cycles after reset. The frame at 90 misses its last
  // flag, and the first beat at 155 comes 5 cycles after an opened one, so
  // it is refused and gets no decision.
  localparam N_FRAMES = 6;
  integer frame_start[0:N_FRAMES-1];
  reg     frame_opens[0:N_FRAMES-1];
  reg     frame_ends [0:N_FRAMES-1];

  initial begin
    frame_start[0] = 40;  frame_opens[0] = 1'b1; frame_ends[0] = 1'b1;
    frame_start[1] = 51;  frame_opens[1] = 1'b1; frame_ends[1] = 1'b1;
    frame_start[2] = 90;  frame_opens[2] = 1'b1; frame_ends[2] = 1'b0;
    frame_start[3] = 150; frame_opens[3] = 1'b1; frame_ends[3] = 1'b1;
    frame_start[4] = 155; frame_opens[4] = 1'b0; frame_ends[4] = 1'b1;
    frame_start[5] = 260; frame_opens[5] = 1'b1; frame_ends[5] = 1'b1;
  end

  // Two jets, one e/gamma and one tau cluster, placed by the frame number
  function [767:0] object_lists;
    input integer frame;
    reg [767:0] lists;
    begin
      lists = 768'd0;
      lists[29:0] = {1'b0, 7'(3 + frame), 6'(2 + frame), 16'd80};
      lists[59:30] = {1'b0, 7'(40 + frame), 6'(9), 16'd50};
      lists[360+:25] = {1'b1, 1'b1, 7'(20), 6'(4 + frame), 10'd30};
      lists[560+:25] = {1'b0, 1'b0, 7'(60 - frame), 6'(12), 10'd25};
      object_lists = lists;
    end
  endfunction

  function [255:0] beat;
    input integer frame;
    input integer index;
    reg [767:0] lists;
    begin
      lists = object_lists(frame);
      case (index)
        0:       beat = {211'd0, 5'(frame), 24'(100 + frame), 4'd0, 12'(7 * frame + 1)};
        1:       beat = lists[255:0];
        2:       beat = lists[511:256];
        3:       beat = lists[767:512];
        default: beat = 256'd0;
      endcase
    end
  endfunction

  // APB SEQUENCE
  // Read ID, enable algorithm 0 on any two jets, commit, and read a few
  // status words after the frames.
  localparam N_OPS = 12;
  localparam LAST_OPS_START = 320;
  reg     op_write[0:N_OPS-1];
  reg [11:0] op_addr[0:N_OPS-1];
  reg [31:0] op_data[0:N_OPS-1];

  initial begin
    op_write[0]  = 1'b0; op_addr[0]  = 12'h000; op_data[0]  = 32'd0;
    op_write[1]  = 1'b1; op_addr[1]  = 12'h100; op_data[1]  = 32'h00000001;
    op_write[2]  = 1'b1; op_addr[2]  = 12'h104; op_data[2]  = 32'h3F000040;
    op_write[3]  = 1'b1; op_addr[3]  = 12'h10C; op_data[3]  = 32'h3F000040;
    op_write[4]  = 1'b1; op_addr[4]  = 12'h114; op_data[4]  = 32'h24003F00;
    op_write[5]  = 1'b1; op_addr[5]  = 12'h118; op_data[5]  = 32'h1FFF0000;
    op_write[6]  = 1'b1; op_addr[6]  = 12'h11C; op_data[6]  = 32'hFFFF0000;
    op_write[7]  = 1'b1; op_addr[7]  = 12'h00C; op_data[7]  = 32'h00000001;
    op_write[8]  = 1'b0; op_addr[8]  = 12'h010; op_data[8]  = 32'd0;
    op_write[9]  = 1'b0; op_addr[9]  = 12'h020; op_data[9]  = 32'd0;
    op_write[10] = 1'b0; op_addr[10] = 12'h014; op_data[10] = 32'd0;
    op_write[11] = 1'b0; op_addr[11] = 12'h040; op_data[11] = 32'd0;
  end

  // STIMULUS AND CHECKS
  // Inputs change at the falling edge, and outputs are sampled a quarter
  // period before the rising edge that takes the inputs.
  integer cycle;
  integer bad_cycles[0:N_CONTROL-1];
  integer first_bad[0:N_CONTROL-1];
  integer failures;
  integer index;
  integer frame;
  integer reset_cycles;
  integer op;
  integer ops_done;
  integer decisions;
  integer expected_decisions;
  integer bad_data;
  integer bad_reads;
  reg     in_access;
  reg     due;

  task idle_inputs;
    begin
      gt_valid = 1'b0;
      gt_first = 1'b0;
      gt_last  = 1'b0;
      gt_data  = 256'd0;
      psel     = 1'b0;
      penable  = 1'b0;
      pwrite   = 1'b0;
      paddr    = 12'h000;
      pwdata   = 32'd0;
      pstrb    = 4'd0;
      pprot    = 3'd0;
    end
  endtask

  task drive_frames;
    input integer after;
    begin
      for (frame = 0; frame < N_FRAMES; frame = frame + 1) begin
        if (after >= frame_start[frame] && after < frame_start[frame] + 5) begin
          gt_valid = 1'b1;
          gt_first = after == frame_start[frame];
          gt_last  = after == frame_start[frame] + 4 && frame_ends[frame];
          gt_data  = beat(frame, after - frame_start[frame]);
        end
      end
    end
  endtask

  // One transfer at a time, back to back
  task drive_apb;
    input integer after;
    begin
      if (op < N_OPS && (after >= 5 && op < 9 || after >= LAST_OPS_START)) begin
        psel    = 1'b1;
        penable = in_access;
        pwrite  = op_write[op];
        paddr   = op_addr[op];
        pwdata  = op_data[op];
        pstrb   = op_write[op] ? 4'hF : 4'h0;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    failures = 0;
    op = 0;
    ops_done = 0;
    in_access = 1'b0;
    decisions = 0;
    expected_decisions = 0;
    bad_data = 0;
    bad_reads = 0;
    for (index = 0; index < N_CONTROL; index = index + 1) begin
      bad_cycles[index] = 0;
      first_bad[index]  = -1;
    end

    // RESET
    rst_n = 1'b0;
    idle_inputs;
    for (cycle = 0; cycle < reset_cycles; cycle = cycle + 1) @(negedge clk);

    // SAMPLE
    rst_n = 1'b1;
    for (cycle = 0; cycle < SAMPLE_CYCLES; cycle = cycle + 1) begin
      idle_inputs;
      drive_frames(cycle);
      drive_apb(cycle);
      #(HALF_PERIOD / 2);

      for (index = 0; index < N_CONTROL; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          bad_cycles[index] = bad_cycles[index] + 1;
          if (first_bad[index] < 0) begin
            first_bad[index] = cycle;
            $display("zvj_topo_gate_reset_tb: %0s unknown in cycle %0d after reset", control_name(index), cycle);
`ifdef ZVJ_X_PROBES
            x_probe(index);
`endif
          end
        end
      end

      // Decisions are due 32 cycles after the first beat of an opened frame.
      due = 1'b0;
      for (frame = 0; frame < N_FRAMES; frame = frame + 1)
        if (frame_opens[frame] && cycle == frame_start[frame] + DECISION_LAT) due = 1'b1;
      if (due) expected_decisions = expected_decisions + 1;
      if (dec_valid === 1'b1) begin
        decisions = decisions + 1;
        if (^{dec_bx, dec_event, dec_flags, dec_error, dec_algo} === 1'bx) begin
          bad_data = bad_data + 1;
          $display("zvj_topo_gate_reset_tb: decision fields unknown in cycle %0d after reset", cycle);
        end
      end
      if (dec_valid === 1'b1 && !due || dec_valid === 1'b0 && due) begin
        failures = failures + 1;
        $display("zvj_topo_gate_reset_tb: o_dec_valid %b in cycle %0d after reset, a decision %0s due", dec_valid,
                 cycle, due ? "is" : "is not");
      end

      // APB completion, checked before the rising edge that completes it
      if (psel && penable && pready === 1'b1) begin
        if (!op_write[op] && ^prdata === 1'bx) begin
          bad_reads = bad_reads + 1;
          $display("zvj_topo_gate_reset_tb: read of 0x%03h returned unknown data in cycle %0d after reset",
                   op_addr[op], cycle);
        end
        if (!op_write[op])
          $display("zvj_topo_gate_reset_tb: read 0x%03h in cycle %0d after reset: 0x%08h", op_addr[op], cycle, prdata);
        if (op_addr[op] == 12'h000 && prdata !== ID_VALUE) begin
          bad_reads = bad_reads + 1;
          $display("zvj_topo_gate_reset_tb: ID read 0x%08h, 0x%08h specified", prdata, ID_VALUE);
        end
        if (pslverr !== 1'b0) begin
          bad_reads = bad_reads + 1;
          $display("zvj_topo_gate_reset_tb: access to 0x%03h completed with o_pslverr %b", op_addr[op], pslverr);
        end
        op = op + 1;
        ops_done = ops_done + 1;
        in_access = 1'b0;
      end else if (psel) begin
        in_access = 1'b1;
      end
      @(negedge clk);
    end

    // RESULT
    for (index = N_CONTROL - 1; index >= 0; index = index - 1) begin
      if (bad_cycles[index] != 0) begin
        failures = failures + 1;
        $display("zvj_topo_gate_reset_tb: %0s unknown in %0d of %0d cycles, first in cycle %0d after reset",
                 control_name(index), bad_cycles[index], SAMPLE_CYCLES, first_bad[index]);
      end
    end
    if (ops_done != N_OPS) begin
      failures = failures + 1;
      $display("zvj_topo_gate_reset_tb: %0d of %0d APB transfers completed", ops_done, N_OPS);
    end
    if (decisions != expected_decisions || expected_decisions == 0) begin
      failures = failures + 1;
      $display("zvj_topo_gate_reset_tb: %0d decisions, %0d expected", decisions, expected_decisions);
    end
    failures = failures + bad_data + bad_reads;
    if (failures == 0) begin
      $display("zvj_topo_gate_reset_tb: PASS, %0d control outputs known in all %0d cycles after %0d reset cycles, %0d decisions, %0d APB transfers",
               N_CONTROL, SAMPLE_CYCLES, reset_cycles, decisions, ops_done);
      $finish;
    end
    $display("zvj_topo_gate_reset_tb: FAIL, %0d failures in %0d cycles after %0d reset cycles", failures,
             SAMPLE_CYCLES, reset_cycles);
    $fatal(1);
  end

endmodule
