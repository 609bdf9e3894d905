// Gate-level check that zvj_top leaves reset with known control outputs.

`timescale 1ns / 1ps

`ifndef ZVJ_N_PHI
`define ZVJ_N_PHI 24
`endif
`ifndef ZVJ_SAMPLE_CYCLES
`define ZVJ_SAMPLE_CYCLES 400
`endif

module zvj_gate_reset_tb;

  localparam N_PHI = `ZVJ_N_PHI;
  localparam SAMPLE_CYCLES = `ZVJ_SAMPLE_CYCLES;
  localparam N_CONTROL = 8;
  localparam HALF_PERIOD = 1.136;

  reg                  clk;
  reg                  rst_n;
  reg  [   N_PHI-1:0]  lane_valid;
  reg  [N_PHI*24-1:0]  lane_data;
  reg                  l1a_valid;
  reg  [        11:0]  l1a_bx;
  reg                  daq_tready;
  reg                  psel;
  reg                  penable;
  reg                  pwrite;
  reg  [        11:0]  paddr;
  reg  [        31:0]  pwdata;
  reg  [         3:0]  pstrb;
  reg  [         2:0]  pprot;

  wire                 gt_valid;
  wire                 gt_first;
  wire                 gt_last;
  wire [       255:0]  gt_data;
  wire                 daq_tvalid;
  wire [        63:0]  daq_tdata;
  wire                 daq_tlast;
  wire                 busy;
  wire                 pready;
  wire [        31:0]  prdata;
  wire                 pslverr;

  zvj_top u_top (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_lane_valid(lane_valid),
      .i_lane_data (lane_data),
      .i_l1a_valid (l1a_valid),
      .i_l1a_bx    (l1a_bx),
      .o_gt_valid  (gt_valid),
      .o_gt_first  (gt_first),
      .o_gt_last   (gt_last),
      .o_gt_data   (gt_data),
      .o_daq_tvalid(daq_tvalid),
      .i_daq_tready(daq_tready),
      .o_daq_tdata (daq_tdata),
      .o_daq_tlast (daq_tlast),
      .o_busy      (busy),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr)
  );

  // CONTROL OUTPUTS
  wire [N_CONTROL-1:0] control = {
    gt_valid, gt_first, gt_last, daq_tvalid, daq_tlast, busy, pready, pslverr
  };

  function [8*12-1:0] control_name;
    input integer index;
    begin
      case (index)
        7:       control_name = "o_gt_valid";
        6:       control_name = "o_gt_first";
        5:       control_name = "o_gt_last";
        4:       control_name = "o_daq_tvalid";
        3:       control_name = "o_daq_tlast";
        2:       control_name = "o_busy";
        1:       control_name = "o_pready";
        default: control_name = "o_pslverr";
      endcase
    end
  endfunction

`ifdef ZVJ_X_PROBES
`include "zvj_x_probes.vh"
`endif

  // CLOCK
  // The clock is the only signal with a start value. Every flop and every
  // RAM row of the netlist starts at X.
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // STIMULUS
  // Inputs change after the falling edge. The lanes stay idle, the APB
  // reads the ID register from cycle 10 after reset, and two L1As arrive
  // with no event in the ring.
  integer cycle;
  integer bad_cycles[0:N_CONTROL-1];
  integer first_bad[0:N_CONTROL-1];
  integer failures;
  integer index;
  integer reset_cycles;
  reg     apb_done;

  task idle_inputs;
    begin
      lane_valid = {N_PHI{1'b0}};
      lane_data  = {N_PHI * 24{1'b0}};
      l1a_valid  = 1'b0;
      l1a_bx     = 12'd0;
      daq_tready = 1'b1;
      psel       = 1'b0;
      penable    = 1'b0;
      pwrite     = 1'b0;
      paddr      = 12'h000;
      pwdata     = 32'd0;
      pstrb      = 4'd0;
      pprot      = 3'd0;
    end
  endtask

  task drive_after_reset;
    input integer after;
    begin
      idle_inputs;
      if (after >= 10 && !apb_done) begin
        psel    = 1'b1;
        penable = after > 10;
      end
      if (after == 20) begin
        l1a_valid = 1'b1;
        l1a_bx    = 12'd0;
      end
      if (after == 90) begin
        l1a_valid = 1'b1;
        l1a_bx    = 12'd7;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    failures = 0;
    apb_done = 1'b0;
    for (index = 0; index < N_CONTROL; index = index + 1) begin
      bad_cycles[index] = 0;
      first_bad[index]  = -1;
    end

    // RESET
    rst_n = 1'b0;
    idle_inputs;
    for (cycle = 0; cycle < reset_cycles; cycle = cycle + 1) @(negedge clk);

    // SAMPLE
    // Each cycle is sampled at its falling edge, after the inputs of the
    // cycle have settled and before the rising edge that ends it.
    rst_n = 1'b1;
    for (cycle = 0; cycle < SAMPLE_CYCLES; cycle = cycle + 1) begin
      drive_after_reset(cycle);
      @(negedge clk);
      for (index = 0; index < N_CONTROL; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          bad_cycles[index] = bad_cycles[index] + 1;
          if (first_bad[index] < 0) begin
            first_bad[index] = cycle;
            $display("zvj_gate_reset_tb: %0s unknown in cycle %0d after reset", control_name(index), cycle);
`ifdef ZVJ_X_PROBES
            x_probe(index);
`endif
          end
        end
      end
    end

    // RESULT
    for (index = N_CONTROL - 1; index >= 0; index = index - 1) begin
      if (bad_cycles[index] != 0) begin
        failures = failures + 1;
        $display("zvj_gate_reset_tb: %0s unknown in %0d of %0d cycles, first in cycle %0d after reset",
                 control_name(index), bad_cycles[index], SAMPLE_CYCLES, first_bad[index]);
      end
    end
    if (!apb_done) begin
      failures = failures + 1;
      $display("zvj_gate_reset_tb: the APB read of the ID register did not complete");
    end
    if (failures == 0) begin
      $display("zvj_gate_reset_tb: PASS, %0d control outputs known in all %0d cycles after %0d reset cycles",
               N_CONTROL, SAMPLE_CYCLES, reset_cycles);
      $finish;
    end
    $display("zvj_gate_reset_tb: FAIL, %0d of %0d control outputs unknown in %0d cycles after %0d reset cycles",
             failures, N_CONTROL, SAMPLE_CYCLES, reset_cycles);
    $fatal(1);
  end

  always @(posedge clk) if (rst_n && psel && penable && pready === 1'b1) apb_done <= 1'b1;

endmodule
