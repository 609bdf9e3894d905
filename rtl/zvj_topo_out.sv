// Decision word of every opened frame at the fixed decision latency.

module zvj_topo_out
  import zvj_topo_pkg::*;
#(
    parameter int N_ALGO = N_ALGO_MAX
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // FRAME
    input  logic                  i_event,
    input  header_t               i_header,
    input  logic                  i_malformed,
    // ALGORITHM BITS
    input  logic                  i_fire_valid,
    input  logic    [ N_ALGO-1:0] i_fire,
    // DECISION
    output logic                  o_dec_valid,
    output logic    [       11:0] o_dec_bx,
    output logic    [       23:0] o_dec_event,
    output logic    [N_FLAGS-1:0] o_dec_flags,
    output logic                  o_dec_error,
    output logic    [ N_ALGO-1:0] o_dec_algo
);

  // Frames wait from o_event to their algorithm bits. With opened frames at
  // least SPACING cycles apart, no more than DEPTH of them wait at once.
  localparam int WAIT = FIRE_LAT - OBJ_LAT;
  localparam int DEPTH = WAIT / SPACING + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(unsigned'(DEPTH - 1));

  // QUEUE
  header_t [DEPTH-1:0] header_r;
  logic    [DEPTH-1:0] malformed_r;
  logic    [PTR_W-1:0] write_r;
  logic    [PTR_W-1:0] read_r;
  logic                dec_valid_r;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer);
    return pointer == PTR_LAST ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
      read_r  <= '0;
    end else begin
      if (i_event) begin
        write_r <= advance(write_r);
      end
      if (i_fire_valid) begin
        read_r <= advance(read_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_event) begin
      header_r[write_r]    <= i_header;
      malformed_r[write_r] <= i_malformed;
    end
  end

  // DECISION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= i_fire_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire_valid) begin
      o_dec_bx    <= header_r[read_r].bx;
      o_dec_event <= header_r[read_r].evnum;
      o_dec_flags <= header_r[read_r].flags;
      o_dec_error <= malformed_r[read_r];
      o_dec_algo  <= malformed_r[read_r] ? '0 : i_fire;
    end
  end

  // The register keeps its value through the first cycle of reset, so the
  // valid is gated to keep reset free of decisions.
  assign o_dec_valid = i_rst_n && dec_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WAIT-1:0] event_line_r;  // i_event delayed, bit k by k + 1 cycles
  logic [ PTR_W:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_line_r <= '0;
      fill_r       <= '0;
    end else begin
      event_line_r <= {event_line_r[WAIT-2:0], i_event};
      fill_r       <= fill_r + (PTR_W + 1)'(i_event) - (PTR_W + 1)'(i_fire_valid);
    end
  end

  initial begin
    assert (N_ALGO >= 1 && N_ALGO <= N_ALGO_MAX)
    else $fatal(1, "zvj_topo_out N_ALGO out of range");
  end

  initial begin
    assert (DEPTH >= 2 && DECISION_LAT == FIRE_LAT + 1)
    else $fatal(1, "zvj_topo_out queue does not match the latencies");
  end

  a_fire_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire_valid == event_line_r[WAIT-1]);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event |-> fill_r < (PTR_W + 1)'(unsigned'(DEPTH)) || i_fire_valid);

  a_queue_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire_valid |-> fill_r != '0);

  a_decision_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid |=> !o_dec_valid [* SPACING - 1]);

  a_malformed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && o_dec_error |-> o_dec_algo == '0);
`endif

endmodule
