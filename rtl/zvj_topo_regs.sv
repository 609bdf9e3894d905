// APB4 register block of the correlator with staged and active algorithm settings.

module zvj_topo_regs
  import zvj_topo_pkg::*;
#(
    parameter int N_ALGO = N_ALGO_MAX
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // APB4
    input  logic               i_psel,
    input  logic               i_penable,
    input  logic               i_pwrite,
    input  logic  [      11:0] i_paddr,
    input  logic  [      31:0] i_pwdata,
    input  logic  [       3:0] i_pstrb,
    input  logic  [       2:0] i_pprot,
    output logic               o_pready,
    output logic               o_pslverr,
    output logic  [      31:0] o_prdata,
    // FRAME EVENTS
    input  logic               i_open,
    input  logic               i_refused,
    input  logic               i_stray,
    input  logic               i_event,
    input  logic               i_malformed,
    input  logic               i_index_error,
    // DECISIONS
    input  logic               i_dec_valid,
    input  logic  [N_ALGO-1:0] i_dec_algo,
    // SETTINGS
    output algo_t [N_ALGO-1:0] o_active
);

  // ADDRESS MAP
  localparam int WORD_ID = 0;  // word index inside 0x000..0x0FC
  localparam int WORD_VERSION = 1;
  localparam int WORD_CONTROL = 2;
  localparam int WORD_COMMIT = 3;
  localparam int WORD_STATUS = 4;
  localparam int WORD_STICKY = 5;
  localparam int WORD_COUNT = 8;  // FRAMES, MALFORMED, REFUSED, STRAY
  localparam int WORD_FIRED = 16;

  localparam int ALGO_WORDS = 8;  // words of one algorithm, 0x100 + 0x20a
  localparam int ALGO_CTRL = 0;
  localparam int ALGO_LEG_A = 1;
  localparam int ALGO_LEG_A_ET = 2;
  localparam int ALGO_LEG_B = 3;
  localparam int ALGO_LEG_B_ET = 4;
  localparam int ALGO_DELTA = 5;
  localparam int ALGO_DR2 = 6;
  localparam int ALGO_MASS = 7;

  localparam int READ_WAIT = 2;  // wait states of every read

  // FIELDS
  localparam logic [31:0] ID_VALUE = 32'h5A56_5401;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  localparam int CONTROL_CLEAR = 0;
  localparam int COMMIT_COMMIT = 0;
  localparam int STATUS_PENDING = 0;

  localparam int STICKY_MALFORMED = 0;
  localparam int STICKY_REFUSED = 1;
  localparam int STICKY_STRAY = 2;
  localparam int STICKY_INDEX = 3;
  localparam int STICKY_W = 4;

  localparam int ALGO_CTRL_ENABLE = 0;
  localparam int LEG_LIST_LSB = 0;
  localparam int LEG_RANK_LSB = 4;
  localparam int LEG_ISO = 8;
  localparam int LEG_ETA_MIN_LSB = 16;
  localparam int LEG_ETA_MAX_LSB = 24;
  localparam int LEG_ET_MIN_LSB = 0;
  localparam int DETA_MIN_LSB = 0;
  localparam int DETA_MAX_LSB = 8;
  localparam int DPHI_MIN_LSB = 16;
  localparam int DPHI_MAX_LSB = 24;
  localparam int DR2_MIN_LSB = 0;
  localparam int DR2_MAX_LSB = 16;
  localparam int MASS_MIN_LSB = 0;
  localparam int MASS_MAX_LSB = 16;

  // COUNTERS
  localparam int COUNT_W = 32;
  localparam int COUNT_FRAMES = 0;
  localparam int COUNT_MALFORMED = 1;
  localparam int COUNT_REFUSED = 2;
  localparam int COUNT_STRAY = 3;
  localparam int N_COUNT = 4;

  // SETTINGS
  algo_t [  N_ALGO-1:0]                       staged_r;
  algo_t [  N_ALGO-1:0]                       staged_nxt;
  algo_t [  N_ALGO-1:0]                       active_r;
  algo_t [  N_ALGO-1:0]                       active_nxt;
  logic                                       pending_r;
  logic                                       pending_nxt;
  logic                                       commit_set;
  logic                                       take;  // a frame opens with a commit pending
  logic  [  N_ALGO-1:0][ALGO_WORDS-1:0][31:0] algo_words;  // staged set as read

  // COUNTERS AND STICKY
  logic  [ N_COUNT-1:0][   COUNT_W-1:0]       count_r;
  logic  [ N_COUNT-1:0][   COUNT_W-1:0]       count_nxt;
  logic  [ N_COUNT-1:0]                       count_inc;
  logic  [  N_ALGO-1:0][   COUNT_W-1:0]       fired_r;
  logic  [  N_ALGO-1:0][   COUNT_W-1:0]       fired_nxt;
  logic                                       counter_clear;
  logic  [STICKY_W-1:0]                       sticky_r;
  logic  [STICKY_W-1:0]                       sticky_nxt;
  logic  [STICKY_W-1:0]                       sticky_set;

  // APB
  logic  [        11:2]                       addr_r;  // PADDR of the cycle before
  logic                                       fixed_hit;  // 0x000..0x0FC
  logic                                       algo_hit;  // 0x100..0x1FC
  logic  [         5:0]                       fixed_index;
  logic  [         2:0]                       algo_index;
  logic  [         2:0]                       algo_word;
  logic                                       mapped;
  logic                                       read_only;
  logic                                       locked;
  logic                                       write_error;
  logic                                       write_en;
  logic  [        31:0]                       strobe_mask;

  // READ
  logic  [        31:0]                       fixed_word;
  logic                                       read_ready;
  logic  [        31:0]                       read_data;
  logic                                       read_error;

  // ADDRESS REGISTER
  // PADDR is stable from the setup phase to the end of the transfer, so in
  // every access cycle the registered copy equals it.
  always_ff @(posedge i_clk) begin
    addr_r <= i_paddr[11:2];
  end

  // ADDRESS DECODE
  always_comb begin
    fixed_hit   = addr_r[11:8] == 4'h0;
    algo_hit    = addr_r[11:8] == 4'h1;
    fixed_index = addr_r[7:2];
    algo_index  = addr_r[7:5];
    algo_word   = addr_r[4:2];

    mapped      = 1'b0;
    read_only   = 1'b0;
    if (fixed_hit) begin
      case (int'(fixed_index))
        WORD_ID, WORD_VERSION, WORD_STATUS: begin
          mapped    = 1'b1;
          read_only = 1'b1;
        end
        WORD_CONTROL, WORD_COMMIT, WORD_STICKY: mapped = 1'b1;
        default: begin
          mapped = (int'(fixed_index) >= WORD_COUNT && int'(fixed_index) < WORD_COUNT + N_COUNT)
              || (int'(fixed_index) >= WORD_FIRED && int'(fixed_index) < WORD_FIRED + N_ALGO);
          read_only = 1'b1;
        end
      endcase
    end else if (algo_hit) begin
      mapped = int'(algo_index) < N_ALGO;
    end

    // The staged set is locked from the commit until a frame takes it.
    locked      = pending_r && (algo_hit || (fixed_hit && int'(fixed_index) == WORD_COMMIT));
    write_error = !mapped || read_only || locked;
  end

  // FIXED WORDS
  always_comb begin
    fixed_word = '0;
    case (int'(fixed_index))
      WORD_ID: fixed_word = ID_VALUE;
      WORD_VERSION: fixed_word[15:0] = {VERSION_MAJOR, VERSION_MINOR};
      WORD_STATUS: fixed_word[STATUS_PENDING] = pending_r;
      WORD_STICKY: fixed_word[STICKY_W-1:0] = sticky_r;
      default: begin
        for (int index = 0; index < N_COUNT; index++) begin
          if (int'(fixed_index) == WORD_COUNT + index) begin
            fixed_word = count_r[index];
          end
        end
        for (int algo = 0; algo < N_ALGO; algo++) begin
          if (int'(fixed_index) == WORD_FIRED + algo) begin
            fixed_word = fired_r[algo];
          end
        end
      end
    endcase
  end

  // ALGORITHM WORDS
  // Selection word and ET word of a leg
  function automatic logic [1:0][31:0] leg_words(input leg_t leg);
    logic [1:0][31:0] words;
    words                            = '0;
    words[0][LEG_LIST_LSB+:2]        = leg.list;
    words[0][LEG_RANK_LSB+:RANK_W]   = leg.rank;
    words[0][LEG_ISO]                = leg.iso;
    words[0][LEG_ETA_MIN_LSB+:ETA_W] = leg.eta_min;
    words[0][LEG_ETA_MAX_LSB+:ETA_W] = leg.eta_max;
    words[1][LEG_ET_MIN_LSB+:ET_W]   = leg.et_min;
    return words;
  endfunction

  function automatic logic [ALGO_WORDS-1:0][31:0] algo_pack(input algo_t algo);
    logic [ALGO_WORDS-1:0][31:0] words;
    logic [1:0][31:0] leg_a;
    logic [1:0][31:0] leg_b;
    leg_a                                   = leg_words(algo.leg_a);
    leg_b                                   = leg_words(algo.leg_b);
    words                                   = '0;
    words[ALGO_CTRL][ALGO_CTRL_ENABLE]      = algo.enable;
    words[ALGO_LEG_A]                       = leg_a[0];
    words[ALGO_LEG_A_ET]                    = leg_a[1];
    words[ALGO_LEG_B]                       = leg_b[0];
    words[ALGO_LEG_B_ET]                    = leg_b[1];
    words[ALGO_DELTA][DETA_MIN_LSB+:DETA_W] = algo.windows.deta_min;
    words[ALGO_DELTA][DETA_MAX_LSB+:DETA_W] = algo.windows.deta_max;
    words[ALGO_DELTA][DPHI_MIN_LSB+:DPHI_W] = algo.windows.dphi_min;
    words[ALGO_DELTA][DPHI_MAX_LSB+:DPHI_W] = algo.windows.dphi_max;
    words[ALGO_DR2][DR2_MIN_LSB+:DR2_W]     = algo.windows.dr2_min;
    words[ALGO_DR2][DR2_MAX_LSB+:DR2_W]     = algo.windows.dr2_max;
    words[ALGO_MASS][MASS_MIN_LSB+:MASS_W]  = algo.windows.mass_min;
    words[ALGO_MASS][MASS_MAX_LSB+:MASS_W]  = algo.windows.mass_max;
    return words;
  endfunction

  function automatic leg_t leg_unpack(input leg_t leg, input logic [31:0] word);
    leg_t result;
    result         = leg;
    result.list    = list_t'(word[LEG_LIST_LSB+:2]);
    result.rank    = word[LEG_RANK_LSB+:RANK_W];
    result.iso     = word[LEG_ISO];
    result.eta_min = word[LEG_ETA_MIN_LSB+:ETA_W];
    result.eta_max = word[LEG_ETA_MAX_LSB+:ETA_W];
    return result;
  endfunction

  // One word of an algorithm replaced, the others kept
  function automatic algo_t algo_unpack(input algo_t algo, input logic [2:0] index,
                                        input logic [31:0] word);
    algo_t result;
    result = algo;
    case (int'(index))
      ALGO_CTRL: result.enable = word[ALGO_CTRL_ENABLE];
      ALGO_LEG_A: result.leg_a = leg_unpack(algo.leg_a, word);
      ALGO_LEG_A_ET: result.leg_a.et_min = word[LEG_ET_MIN_LSB+:ET_W];
      ALGO_LEG_B: result.leg_b = leg_unpack(algo.leg_b, word);
      ALGO_LEG_B_ET: result.leg_b.et_min = word[LEG_ET_MIN_LSB+:ET_W];
      ALGO_DELTA: begin
        result.windows.deta_min = word[DETA_MIN_LSB+:DETA_W];
        result.windows.deta_max = word[DETA_MAX_LSB+:DETA_W];
        result.windows.dphi_min = word[DPHI_MIN_LSB+:DPHI_W];
        result.windows.dphi_max = word[DPHI_MAX_LSB+:DPHI_W];
      end
      ALGO_DR2: begin
        result.windows.dr2_min = word[DR2_MIN_LSB+:DR2_W];
        result.windows.dr2_max = word[DR2_MAX_LSB+:DR2_W];
      end
      ALGO_MASS: begin
        result.windows.mass_min = word[MASS_MIN_LSB+:MASS_W];
        result.windows.mass_max = word[MASS_MAX_LSB+:MASS_W];
      end
      default: result = algo;
    endcase
    return result;
  endfunction

  always_comb begin
    for (int algo = 0; algo < N_ALGO; algo++) begin
      algo_words[algo] = algo_pack(staged_r[algo]);
    end
  end

  // READ PATH
  zvj_topo_regs_read #(
      .N_ALGO    (N_ALGO),
      .ALGO_WORDS(ALGO_WORDS)
  ) u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_addr      (addr_r),
      .i_mapped    (mapped),
      .o_ready     (read_ready),
      .o_rdata     (read_data),
      .o_error     (read_error),
      .i_fixed_word(fixed_word),
      .i_algo_words(algo_words)
  );

  assign o_pready  = i_rst_n && i_psel && i_penable && (i_pwrite || read_ready);
  assign o_prdata  = read_data;
  // The error flags are decoded from addr_r, which in a setup cycle still
  // holds the address before it, so PSLVERR is shown only with PREADY.
  assign o_pslverr = o_pready && (i_pwrite ? write_error : read_error);

  // WRITE
  assign write_en  = i_psel && i_penable && i_pwrite && i_rst_n && !write_error;

  always_comb begin
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      strobe_mask[bit_index] = i_pstrb[bit_index/8];
    end
  end

  assign counter_clear = write_en && fixed_hit && int'(fixed_index) == WORD_CONTROL
      && i_pstrb[0] && i_pwdata[CONTROL_CLEAR];
  assign commit_set = write_en && fixed_hit && int'(fixed_index) == WORD_COMMIT
      && i_pstrb[0] && i_pwdata[COMMIT_COMMIT];

  // STAGING
  always_comb begin
    for (int algo = 0; algo < N_ALGO; algo++) begin
      staged_nxt[algo] = staged_r[algo];
      if (write_en && algo_hit && int'(algo_index) == algo) begin
        staged_nxt[algo] = algo_unpack(
          staged_r[algo],
          algo_word,
          (algo_words[algo][algo_word] & ~strobe_mask) | (i_pwdata & strobe_mask)
        );
      end
    end
  end

  // COMMIT
  // A commit is written only while none is pending, and a frame takes one
  // only while it is pending, so the two never meet.
  assign take = i_open && pending_r;

  always_comb begin
    pending_nxt = pending_r;
    active_nxt  = active_r;
    if (commit_set) begin
      pending_nxt = 1'b1;
    end else if (take) begin
      pending_nxt = 1'b0;
      active_nxt  = staged_r;
    end
  end

  // COUNTER UPDATE
  // A clear and an increment in the same cycle leave the counter at zero.
  always_comb begin
    count_inc[COUNT_FRAMES]    = i_open;
    count_inc[COUNT_MALFORMED] = i_event && i_malformed;
    count_inc[COUNT_REFUSED]   = i_refused;
    count_inc[COUNT_STRAY]     = i_stray;

    for (int index = 0; index < N_COUNT; index++) begin
      count_nxt[index] = count_r[index];
      if (counter_clear) begin
        count_nxt[index] = '0;
      end else if (count_inc[index] && count_r[index] != '1) begin
        count_nxt[index] = count_r[index] + COUNT_W'(1'b1);
      end
    end

    for (int algo = 0; algo < N_ALGO; algo++) begin
      fired_nxt[algo] = fired_r[algo];
      if (counter_clear) begin
        fired_nxt[algo] = '0;
      end else if (i_dec_valid && i_dec_algo[algo] && fired_r[algo] != '1) begin
        fired_nxt[algo] = fired_r[algo] + COUNT_W'(1'b1);
      end
    end
  end

  // STICKY FLAGS
  // A hardware set wins over a clear written in the same cycle.
  always_comb begin
    sticky_set[STICKY_MALFORMED] = i_event && i_malformed;
    sticky_set[STICKY_REFUSED]   = i_refused;
    sticky_set[STICKY_STRAY]     = i_stray;
    sticky_set[STICKY_INDEX]     = i_event && i_index_error;

    sticky_nxt                   = sticky_r;
    if (write_en && fixed_hit && int'(fixed_index) == WORD_STICKY) begin
      sticky_nxt = sticky_r & ~(i_pwdata[STICKY_W-1:0] & strobe_mask[STICKY_W-1:0]);
    end
    sticky_nxt = sticky_nxt | sticky_set;
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r  <= '0;
      active_r  <= '0;
      pending_r <= 1'b0;
      count_r   <= '0;
      fired_r   <= '0;
      sticky_r  <= '0;
    end else begin
      staged_r  <= staged_nxt;
      active_r  <= active_nxt;
      pending_r <= pending_nxt;
      count_r   <= count_nxt;
      fired_r   <= fired_nxt;
      sticky_r  <= sticky_nxt;
    end
  end

  assign o_active = active_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (N_ALGO >= 1 && N_ALGO <= N_ALGO_MAX)
    else $fatal(1, "zvj_topo_regs: N_ALGO of %0d is outside 1 to %0d", N_ALGO, N_ALGO_MAX);
  end

  logic       access_phase;
  logic       access_done;
  logic       sample_cycle;  // first access cycle of a read
  logic [1:0] wait_count_r;  // wait states of the transfer so far

  assign access_phase = i_psel && i_penable;
  assign access_done  = access_phase && o_pready;
  assign sample_cycle = i_rst_n && access_phase && !i_pwrite && wait_count_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !access_phase || o_pready) begin
      wait_count_r <= '0;
    end else begin
      wait_count_r <= wait_count_r + 2'd1;
    end
  end

  // REFERENCE DECODE
  // Byte addresses straight from the register map, apart from the decode of
  // the design, and taken from PADDR rather than its registered copy.
  function automatic logic locked_address(input logic [11:2] addr);
    logic [11:0] byte_addr;
    byte_addr = {addr, 2'b00};
    return byte_addr == 12'h00C || (byte_addr >= 12'h100 && byte_addr < 12'h200);
  endfunction

  logic                locked_write;
  logic                refused_write;
  logic [STICKY_W-1:0] sticky_set_r;

  assign locked_write  = access_done && i_pwrite && pending_r && locked_address(i_paddr[11:2]);
  assign refused_write = access_done && i_pwrite && o_pslverr;

  always_ff @(posedge i_clk) begin
    sticky_set_r <= sticky_set;
  end

  logic [32:0] reference_word;  // error flag and data
  logic [32:0] reference_r;

  always_comb begin
    logic [11:0] byte_addr;
    byte_addr      = {i_paddr[11:2], 2'b00};
    reference_word = {1'b1, 32'h0};
    case (byte_addr)
      12'h000: reference_word = {1'b0, 32'h5A56_5401};
      12'h004: reference_word = {1'b0, 32'h0000_0100};
      12'h008, 12'h00C: reference_word = {1'b0, 32'h0};
      12'h010: reference_word = {1'b0, 31'h0, pending_r};
      12'h014: reference_word = {1'b0, 28'h0, sticky_r};
      12'h020, 12'h024, 12'h028, 12'h02C: begin
        reference_word = {1'b0, count_r[(byte_addr-12'h020)/12'd4]};
      end
      default: begin
        if (byte_addr >= 12'h040 && byte_addr < 12'(12'h040 + 4 * N_ALGO)) begin
          reference_word = {1'b0, fired_r[(byte_addr-12'h040)/12'd4]};
        end else if (byte_addr >= 12'h100 && byte_addr < 12'(12'h100 + 'h20 * N_ALGO)) begin
          reference_word = {1'b0, algo_words[(byte_addr-12'h100)/12'h20][(byte_addr%12'h20)/12'd4]};
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (sample_cycle) begin
      reference_r <= reference_word;
    end
  end

  default clocking cb @(posedge i_clk);
  endclocking

  // APB
  // The decode runs on the registered PADDR, which equals the bus value only
  // while the master holds the address from setup to completion.
  a_setup_then_access :
  assert property (disable iff (!i_rst_n) i_psel && !i_penable |=> access_phase);

  a_address_stable :
  assert property (disable iff (!i_rst_n) i_psel && !access_done |=> $stable(
      {i_paddr, i_pprot, i_pwrite}
  ));

  a_write_data_stable :
  assert property (disable iff (!i_rst_n) i_psel && !access_done && i_pwrite |=> $stable(
      {i_pwdata, i_pstrb}
  ));

  a_pready_low_in_reset :
  assert property (!i_rst_n |-> !o_pready && !o_pslverr);

  a_pready_in_access :
  assert property (o_pready |-> access_phase);

  a_pslverr_with_pready :
  assert property (o_pslverr |-> o_pready);

  a_write_no_wait :
  assert property (disable iff (!i_rst_n) access_phase && i_pwrite |-> o_pready);

  a_read_wait :
  assert property (disable iff (!i_rst_n)
      access_phase && !i_pwrite |-> o_pready == (int'(wait_count_r) == READ_WAIT));

  a_response_known :
  assert property (disable iff (!i_rst_n) o_pready |-> !$isunknown({o_prdata, o_pslverr}));

  a_read_sample :
  assert property (disable iff (!i_rst_n)
      o_pready && !i_pwrite |-> {o_pslverr, o_prdata} == reference_r);

  a_locked_write_refused :
  assert property (disable iff (!i_rst_n) locked_write |-> o_pslverr);

  // SETTINGS HANDSHAKE
  a_active_only_on_take :
  assert property (disable iff (!i_rst_n) !take |=> $stable(active_r));

  a_active_takes_staged :
  assert property (disable iff (!i_rst_n) take |=> active_r == $past(staged_r) && !pending_r);

  a_pending_clears_only_on_take :
  assert property (disable iff (!i_rst_n) pending_r && !i_open |=> pending_r);

  a_pending_set_by_commit :
  assert property (disable iff (!i_rst_n) commit_set |=> pending_r);

  a_pending_rises_only_on_commit :
  assert property (disable iff (!i_rst_n) !pending_r && !commit_set |=> !pending_r);

  a_staged_locked :
  assert property (disable iff (!i_rst_n) pending_r |=> $stable(staged_r));

  a_refused_write_no_change :
  assert property (disable iff (!i_rst_n) refused_write |=> $stable(staged_r));

  // COUNTERS
  // Compared one bit wider, so a step from all ones to zero is no step by one.
  function automatic logic steps_by_one(input logic [COUNT_W-1:0] old_value,
                                        input logic [COUNT_W-1:0] new_value);
    return new_value == old_value || {1'b0, new_value} == {1'b0, old_value} + (COUNT_W + 1)'(1'b1);
  endfunction

  for (genvar index = 0; index < N_COUNT; index++) begin : g_count_assert
    a_count_never_wraps :
    assert property (disable iff (!i_rst_n) !counter_clear |=> steps_by_one(
        $past(count_r[index]), count_r[index]
    ));

    a_count_cleared :
    assert property (disable iff (!i_rst_n) counter_clear |=> count_r[index] == '0);
  end

  for (genvar algo = 0; algo < N_ALGO; algo++) begin : g_fired_assert
    a_fired_never_wraps :
    assert property (disable iff (!i_rst_n) !counter_clear |=> steps_by_one(
        $past(fired_r[algo]), fired_r[algo]
    ));

    a_fired_cleared :
    assert property (disable iff (!i_rst_n) counter_clear |=> fired_r[algo] == '0);
  end

  a_sticky_set_wins :
  assert property (disable iff (!i_rst_n) |sticky_set |=> (sticky_r & sticky_set_r) == sticky_set_r);
`endif

endmodule
