// Two-stage registered read multiplexer of the register block.

module zvj_regs_read
  import zvj_pkg::*;
#(
    parameter int N_PHI = zvj_pkg::N_PHI
) (
    input logic i_clk,
    input logic i_rst_n,
    // APB
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [11:2] i_addr,  // PADDR of the cycle before
    input logic i_mapped,
    output logic o_ready,
    output logic [31:0] o_rdata,
    output logic o_error,
    // WORDS
    input logic [31:0] i_fixed_word,  // addressed word below 0x100
    input logic [N_PHI-1:0][CNT_W-1:0] i_hdr_count,
    input logic [N_PHI-1:0][CNT_W-1:0] i_trl_count,
    // TABLE OWNERS
    output logic o_calib_read,
    input logic [31:0] i_calib_rdata,
    output logic o_iso_read,
    input logic [ISO_W-1:0] i_iso_rdata
);

  // CONTROL
  logic             launch;
  logic             stage_r;  // stage 1 holds the picked words
  logic             ready_r;

  // ADDRESS
  logic             fixed_hit;
  logic             calib_hit;  // GAIN, TOWER_MASK
  logic             iso_hit;  // EG_ISO_LUT, TAU_ISO_LUT
  logic             hdr_hit;
  logic             trl_hit;
  logic [      6:0] long_index;  // counter entry

  // STAGE 1
  logic [     31:0] pick_fixed_nxt;
  logic [     31:0] pick_fixed_r;
  logic [CNT_W-1:0] pick_count_nxt;
  logic [CNT_W-1:0] pick_count_r;
  logic             calib_hit_r;
  logic             iso_hit_r;
  logic             pick_error_r;

  // STAGE 2
  logic [     31:0] rdata_r;
  logic             error_r;

  // READ CONTROL
  // A read picks its word in the first cycle of its access phase and
  // completes two cycles later. A read cut by reset starts again in the first
  // cycle after it.
  assign launch = i_rst_n && i_psel && i_penable && !i_pwrite && !stage_r && !ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      stage_r <= launch;
      ready_r <= stage_r;
    end
  end

  // ADDRESS SPLIT
  always_comb begin
    fixed_hit  = i_mapped && i_addr[11:8] == 4'b0000;
    calib_hit  = i_mapped && (i_addr[11:8] == 4'b0001 || i_addr[11:10] == 2'b01);
    iso_hit    = i_mapped && i_addr[11:10] == 2'b11;
    hdr_hit    = i_addr[11:9] == 3'b100;
    trl_hit    = i_addr[11:9] == 3'b101;
    long_index = i_addr[8:2];
  end

  // TABLE READ REQUESTS
  assign o_calib_read = launch && calib_hit;
  assign o_iso_read   = launch && iso_hit;

  // STAGE 1
  // Each region gives its addressed word, or zero when it is not addressed.
  // The stage runs every cycle, and the launch only times stage 2. The table
  // owners pick their word in the same cycle, on the request.
  always_comb begin
    pick_fixed_nxt = fixed_hit ? i_fixed_word : '0;
    pick_count_nxt = '0;

    for (int lane = 0; lane < N_PHI; lane++) begin
      if (hdr_hit && int'(long_index) == lane) begin
        pick_count_nxt = pick_count_nxt | i_hdr_count[lane];
      end
      if (trl_hit && int'(long_index) == lane) begin
        pick_count_nxt = pick_count_nxt | i_trl_count[lane];
      end
    end
  end

  // Stage 2 takes these only in the cycle after a launch, so they load every
  // cycle without an enable.
  always_ff @(posedge i_clk) begin
    pick_fixed_r <= pick_fixed_nxt;
    pick_count_r <= pick_count_nxt;
    calib_hit_r  <= calib_hit;
    iso_hit_r    <= iso_hit;
    pick_error_r <= !i_mapped;
  end

  // STAGE 2
  // The response holds from its completion until the next read completes. An
  // owner's read data is taken only behind its own hit bit, because the
  // owner may hold any word when it was not addressed.
  always_ff @(posedge i_clk) begin
    if (stage_r) begin
      rdata_r <= pick_fixed_r | {{(32 - CNT_W) {1'b0}}, pick_count_r}
          | (calib_hit_r ? i_calib_rdata : '0)
          | (iso_hit_r ? {{(32 - ISO_W) {1'b0}}, i_iso_rdata} : '0);
    end
  end

  // APB samples PSLVERR only with PREADY, but it is a control output and
  // must be known from reset on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else if (stage_r) begin
      error_r <= pick_error_r;
    end
  end

  assign o_ready = ready_r;
  assign o_rdata = rdata_r;
  assign o_error = error_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  a_one_read :
  assert property (disable iff (!i_rst_n) $onehot0({launch, stage_r, ready_r}));

  a_stage_follows_launch :
  assert property (disable iff (!i_rst_n) launch |=> stage_r);

  a_ready_follows_stage :
  assert property (disable iff (!i_rst_n) stage_r |=> ready_r);

  a_ready_in_read :
  assert property (disable iff (!i_rst_n) ready_r |-> i_psel && i_penable && !i_pwrite);
`endif

endmodule
