// Two-stage registered read multiplexer of the correlator register block.

module zvj_topo_regs_read
  import zvj_topo_pkg::*;
#(
    parameter int N_ALGO     = N_ALGO_MAX,
    parameter int ALGO_WORDS = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // APB
    input  logic                                    i_psel,
    input  logic                                    i_penable,
    input  logic                                    i_pwrite,
    input  logic [      11:2]                       i_addr,        // PADDR of the cycle before
    input  logic                                    i_mapped,
    output logic                                    o_ready,
    output logic [      31:0]                       o_rdata,
    output logic                                    o_error,
    // WORDS
    input  logic [      31:0]                       i_fixed_word,  // addressed word below 0x100
    input  logic [N_ALGO-1:0][ALGO_WORDS-1:0][31:0] i_algo_words
);

  // CONTROL
  logic        launch;
  logic        stage_r;  // stage 1 holds the picked words
  logic        ready_r;

  // ADDRESS
  logic        fixed_hit;
  logic        algo_hit;

  // STAGE 1
  logic [31:0] pick_fixed_nxt;
  logic [31:0] pick_fixed_r;
  logic [31:0] pick_algo_nxt;
  logic [31:0] pick_algo_r;
  logic        pick_error_r;

  // STAGE 2
  logic [31:0] rdata_r;
  logic        error_r;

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

  // STAGE 1
  // Each region gives its addressed word, or zero when it is not addressed.
  // The stage runs every cycle, and the launch only times stage 2.
  assign fixed_hit = i_mapped && i_addr[11:8] == 4'h0;
  assign algo_hit  = i_mapped && i_addr[11:8] == 4'h1;

  always_comb begin
    pick_fixed_nxt = fixed_hit ? i_fixed_word : '0;
    pick_algo_nxt  = '0;
    for (int algo = 0; algo < N_ALGO; algo++) begin
      for (int word = 0; word < ALGO_WORDS; word++) begin
        if (algo_hit && int'(i_addr[7:5]) == algo && int'(i_addr[4:2]) == word) begin
          pick_algo_nxt = pick_algo_nxt | i_algo_words[algo][word];
        end
      end
    end
  end

  // Stage 2 takes these only in the cycle after a launch, so they load every
  // cycle without an enable.
  always_ff @(posedge i_clk) begin
    pick_fixed_r <= pick_fixed_nxt;
    pick_algo_r  <= pick_algo_nxt;
    pick_error_r <= !i_mapped;
  end

  // STAGE 2
  // The response holds from its completion until the next read completes.
  always_ff @(posedge i_clk) begin
    if (stage_r) begin
      rdata_r <= pick_fixed_r | pick_algo_r;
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

  a_unmapped_reads_zero :
  assert property (disable iff (!i_rst_n) ready_r && error_r |-> rdata_r == '0);
`endif

endmodule
