// APB4 register block with configuration, status, counters and the table ports.

module zvj_regs
  import zvj_pkg::*;
#(
    parameter int N_ETA = zvj_pkg::N_ETA,
    parameter int N_PHI = zvj_pkg::N_PHI
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    // APB4
    input  logic                                                       i_psel,
    input  logic                                                       i_penable,
    input  logic                                                       i_pwrite,
    input  logic        [            11:0]                             i_paddr,
    input  logic        [            31:0]                             i_pwdata,
    input  logic        [             3:0]                             i_pstrb,
    input  logic        [             2:0]                             i_pprot,
    output logic                                                       o_pready,
    output logic        [            31:0]                             o_prdata,
    output logic                                                       o_pslverr,
    // CONFIGURATION
    output logic                                                       o_enable,
    output logic        [       N_PHI-1:0]                             o_lane_enable,
    output thresholds_t                                                o_thresholds,
    output logic        [             3:0]                             o_busy_threshold,
    // TABLES
    output table_req_t                                                 o_calib_table,
    input  logic        [            31:0]                             i_calib_table_rdata,
    output table_req_t                                                 o_iso_table,
    input  logic        [       ISO_W-1:0]                             i_iso_table_rdata,
    // STATUS AND EVENTS
    input  logic                                                       i_frame_open,
    input  logic                                                       i_busy,
    input  logic                                                       i_derand_overflow,
    input  logic        [             7:0]                             i_readout_count_inc,
    input  logic                                                       i_event_open,
    input  logic                                                       i_link_error,
    input  logic                                                       i_bx_split,
    input  logic        [       N_PHI-1:0]                             i_hdr_err_inc,
    input  logic        [       N_PHI-1:0]                             i_trl_err_inc
);

  // ADDRESS MAP
  localparam int FIXED_ID = 0;  // word index inside 0x000..0x0FC
  localparam int FIXED_CTRL = 1;
  localparam int FIXED_STATUS = 2;
  localparam int FIXED_STICKY = 3;
  localparam int FIXED_JET_SEED = 4;
  localparam int FIXED_EG_SEED = 5;
  localparam int FIXED_TAU_SEED = 6;
  localparam int FIXED_PU_THRESHOLD = 7;
  localparam int FIXED_MET_THRESHOLD = 8;
  localparam int FIXED_HT_THRESHOLD = 9;
  localparam int FIXED_BUSY_THRESHOLD = 10;
  localparam int FIXED_EVENT_COUNT = 11;
  localparam int FIXED_LANE_ENABLE = 12;
  localparam int N_LANE_ENABLE = 3;
  localparam int FIXED_VERSION = 15;
  localparam int FIXED_READOUT_COUNT = 16;
  localparam int N_READOUT_COUNT = 8;

  localparam int INDEX_W = 7;
  localparam int READ_WAIT = 2;  // wait states of every read
  localparam int N_ISO = ISO_ETA_BINS * ISO_ET_BINS;

  // RESET VALUES
  localparam logic [31:0] ID_VALUE = 32'h5A56_4A01;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic CTRL_ENABLE_RESET = 1'b1;
  localparam logic [3:0] BUSY_THRESHOLD_RESET = 4'd3;
  localparam thresholds_t THRESHOLDS_RESET = '{
      ht_threshold: 16'd40,
      met_threshold: 10'd1,
      pu_threshold: 10'd8,
      tau_seed: 10'd8,
      eg_seed: 9'd4,
      jet_seed: 10'd10
  };

  localparam int STICKY_LINK_ERROR = 0;
  localparam int STICKY_BX_SPLIT = 1;
  localparam int STICKY_DERAND_OVERFLOW = 2;
  localparam int STICKY_W = 3;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_CNT_CLEAR = 1;

  typedef enum logic [2:0] {
    REGION_FIXED,
    REGION_GAIN,
    REGION_TOWER_MASK,
    REGION_HDR_ERR,
    REGION_TRL_ERR,
    REGION_EG_ISO,
    REGION_TAU_ISO,
    REGION_NONE
  } region_e;

  // STORAGE
  logic                                         enable_r;
  logic                                         enable_nxt;
  logic        [          N_PHI-1:0]            lane_enable_r;
  logic        [          N_PHI-1:0]            lane_enable_nxt;
  thresholds_t                                  thresholds_r;
  thresholds_t                                  thresholds_nxt;
  logic        [                3:0]            busy_threshold_r;
  logic        [                3:0]            busy_threshold_nxt;
  logic        [       STICKY_W-1:0]            sticky_r;
  logic        [       STICKY_W-1:0]            sticky_nxt;

  // COUNTERS
  logic        [               31:0]            event_count_r;
  logic        [               31:0]            event_count_nxt;
  logic        [N_READOUT_COUNT-1:0][     31:0] readout_count_r;
  logic        [N_READOUT_COUNT-1:0][     31:0] readout_count_nxt;
  logic        [          N_PHI-1:0][CNT_W-1:0] hdr_count_r;
  logic        [          N_PHI-1:0][CNT_W-1:0] hdr_count_nxt;
  logic        [          N_PHI-1:0][CNT_W-1:0] trl_count_r;
  logic        [          N_PHI-1:0][CNT_W-1:0] trl_count_nxt;
  logic                                         counter_clear;

  // APB
  logic        [               11:2]            addr_r;  // PADDR of the cycle before
  region_e                                      region;
  logic        [                5:0]            fixed_index;
  logic        [        INDEX_W-1:0]            table_index;
  logic                                         mapped;
  logic                                         read_only;
  logic                                         write_error;
  logic                                         write_en;
  logic        [               15:0]            strobe_mask;  // up to the widest field

  // READ
  logic        [               31:0]            fixed_word;
  logic                                         read_ready;
  logic        [               31:0]            read_data;
  logic                                         read_error;

  // TABLE PORTS
  logic                                         calib_write_r;
  logic                                         iso_write_r;
  logic        [               31:0]            wdata_r;
  logic        [                3:0]            wstrb_r;
  logic                                         calib_read;
  logic                                         iso_read;

  // Only word addresses are decoded, and PPROT carries nothing for this block.
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-net"
  wire                                          unused_apb;
`pragma diagnostic pop
  assign unused_apb = ^{i_pprot, i_paddr[1:0]};

  // ADDRESS REGISTER
  // PADDR is stable from the setup phase to the end of the transfer, so in
  // every access cycle the registered copy equals it and the decode starts
  // at a flop.
  always_ff @(posedge i_clk) begin
    addr_r <= i_paddr[11:2];
  end

  // ADDRESS DECODE
  always_comb begin
    fixed_index = addr_r[7:2];
    table_index = addr_r[8:2];
    region      = REGION_NONE;
    mapped      = 1'b0;
    read_only   = 1'b0;

    casez (addr_r[11:8])
      4'b0000: region = REGION_FIXED;
      4'b0001: region = REGION_GAIN;
      4'b01??: region = REGION_TOWER_MASK;
      4'b100?: region = REGION_HDR_ERR;
      4'b101?: region = REGION_TRL_ERR;
      4'b110?: region = REGION_EG_ISO;
      4'b111?: region = REGION_TAU_ISO;
      default: region = REGION_NONE;
    endcase

    if (region == REGION_GAIN) begin
      table_index = {1'b0, addr_r[7:2]};
    end else if (region == REGION_TOWER_MASK) begin
      table_index = addr_r[9:3];
    end

    case (region)
      REGION_FIXED: begin
        mapped = (int'(fixed_index) <= FIXED_VERSION)
            || (int'(fixed_index) >= FIXED_READOUT_COUNT
            && int'(fixed_index) < FIXED_READOUT_COUNT + N_READOUT_COUNT);
        read_only = (int'(fixed_index) == FIXED_ID) || (int'(fixed_index) == FIXED_STATUS)
            || (int'(fixed_index) == FIXED_EVENT_COUNT) || (int'(fixed_index) == FIXED_VERSION)
            || (int'(fixed_index) >= FIXED_READOUT_COUNT);
      end
      REGION_GAIN: mapped = int'(table_index) < N_ETA;
      REGION_TOWER_MASK: mapped = int'(table_index) < N_PHI;
      REGION_HDR_ERR, REGION_TRL_ERR: begin
        mapped    = int'(table_index) < N_PHI;
        read_only = 1'b1;
      end
      REGION_EG_ISO, REGION_TAU_ISO: mapped = int'(table_index) < N_ISO;
      REGION_NONE: mapped = 1'b0;
      default: mapped = 1'b0;
    endcase

    write_error = !mapped || read_only;
  end

  // FIXED REGISTERS
  always_comb begin
    fixed_word = '0;
    case (int'(fixed_index))
      FIXED_ID: fixed_word = ID_VALUE;
      FIXED_CTRL: fixed_word[CTRL_ENABLE] = enable_r;
      FIXED_STATUS: fixed_word[1:0] = {i_busy, i_frame_open};
      FIXED_STICKY: fixed_word[STICKY_W-1:0] = sticky_r;
      FIXED_JET_SEED: fixed_word[9:0] = thresholds_r.jet_seed;
      FIXED_EG_SEED: fixed_word[8:0] = thresholds_r.eg_seed;
      FIXED_TAU_SEED: fixed_word[9:0] = thresholds_r.tau_seed;
      FIXED_PU_THRESHOLD: fixed_word[9:0] = thresholds_r.pu_threshold;
      FIXED_MET_THRESHOLD: fixed_word[9:0] = thresholds_r.met_threshold;
      FIXED_HT_THRESHOLD: fixed_word[15:0] = thresholds_r.ht_threshold;
      FIXED_BUSY_THRESHOLD: fixed_word[3:0] = busy_threshold_r;
      FIXED_EVENT_COUNT: fixed_word = event_count_r;
      FIXED_VERSION: fixed_word[15:0] = {VERSION_MAJOR, VERSION_MINOR};
      default: begin
        for (int lane = 0; lane < N_PHI; lane++) begin
          if (int'(fixed_index) == FIXED_LANE_ENABLE + lane / 32) begin
            fixed_word[lane%32] = lane_enable_r[lane];
          end
        end
        for (int index = 0; index < N_READOUT_COUNT; index++) begin
          if (int'(fixed_index) == FIXED_READOUT_COUNT + index) begin
            fixed_word = readout_count_r[index];
          end
        end
      end
    endcase
  end

  // READ PATH
  // Kept in a module of its own, so synthesis maps the multiplexer apart
  // from the write logic of the same flops. Mapped together in one netlist
  // the two grow by about half.
  zvj_regs_read #(
      .N_PHI(N_PHI)
  ) u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_addr       (addr_r),
      .i_mapped     (mapped),
      .o_ready      (read_ready),
      .o_rdata      (read_data),
      .o_error      (read_error),
      .i_fixed_word (fixed_word),
      .i_hdr_count  (hdr_count_r),
      .i_trl_count  (trl_count_r),
      .o_calib_read (calib_read),
      .i_calib_rdata(i_calib_table_rdata),
      .o_iso_read   (iso_read),
      .i_iso_rdata  (i_iso_table_rdata)
  );

  assign o_pready  = i_rst_n && i_psel && i_penable && (i_pwrite || read_ready);
  assign o_prdata  = read_data;
  // The error flags are decoded from addr_r, which in a setup cycle still
  // holds the address before it, so PSLVERR is shown only with PREADY.
  assign o_pslverr = o_pready && (i_pwrite ? write_error : read_error);

  // WRITE
  assign write_en  = i_psel && i_penable && i_pwrite && i_rst_n && !write_error;

  always_comb begin
    for (int bit_index = 0; bit_index < $bits(strobe_mask); bit_index++) begin
      strobe_mask[bit_index] = i_pstrb[bit_index/8];
    end
  end

  // CONTROL AND THRESHOLDS
  always_comb begin
    enable_nxt         = enable_r;
    thresholds_nxt     = thresholds_r;
    busy_threshold_nxt = busy_threshold_r;
    lane_enable_nxt    = lane_enable_r;
    counter_clear      = 1'b0;

    if (write_en && region == REGION_FIXED) begin
      case (int'(fixed_index))
        FIXED_CTRL: begin
          enable_nxt    = i_pstrb[0] ? i_pwdata[CTRL_ENABLE] : enable_r;
          counter_clear = i_pstrb[0] && i_pwdata[CTRL_CNT_CLEAR];
        end
        FIXED_JET_SEED: begin
          thresholds_nxt.jet_seed = (thresholds_r.jet_seed & ~strobe_mask[9:0]) | (i_pwdata[9:0] & strobe_mask[9:0]);
        end
        FIXED_EG_SEED: begin
          thresholds_nxt.eg_seed = (thresholds_r.eg_seed & ~strobe_mask[8:0]) | (i_pwdata[8:0] & strobe_mask[8:0]);
        end
        FIXED_TAU_SEED: begin
          thresholds_nxt.tau_seed = (thresholds_r.tau_seed & ~strobe_mask[9:0]) | (i_pwdata[9:0] & strobe_mask[9:0]);
        end
        FIXED_PU_THRESHOLD: begin
          thresholds_nxt.pu_threshold = (thresholds_r.pu_threshold & ~strobe_mask[9:0]) | (i_pwdata[9:0] & strobe_mask[9:0]);
        end
        FIXED_MET_THRESHOLD: begin
          thresholds_nxt.met_threshold = (thresholds_r.met_threshold & ~strobe_mask[9:0]) | (i_pwdata[9:0] & strobe_mask[9:0]);
        end
        FIXED_HT_THRESHOLD: begin
          thresholds_nxt.ht_threshold = (thresholds_r.ht_threshold & ~strobe_mask[15:0]) | (i_pwdata[15:0] & strobe_mask[15:0]);
        end
        FIXED_BUSY_THRESHOLD: begin
          busy_threshold_nxt = (busy_threshold_r & ~strobe_mask[3:0]) | (i_pwdata[3:0] & strobe_mask[3:0]);
        end
        default: begin
          for (int lane = 0; lane < N_PHI; lane++) begin
            if (int'(fixed_index) == FIXED_LANE_ENABLE + lane / 32 && i_pstrb[(lane%32)/8]) begin
              lane_enable_nxt[lane] = i_pwdata[lane%32];
            end
          end
        end
      endcase
    end
  end

  // STICKY FLAGS
  // A hardware set wins over a clear written in the same cycle.
  always_comb begin
    sticky_nxt = sticky_r;
    if (write_en && region == REGION_FIXED && int'(fixed_index) == FIXED_STICKY) begin
      sticky_nxt = sticky_r & ~(i_pwdata[STICKY_W-1:0] & strobe_mask[STICKY_W-1:0]);
    end
    sticky_nxt[STICKY_LINK_ERROR]      = sticky_nxt[STICKY_LINK_ERROR] || i_link_error;
    sticky_nxt[STICKY_BX_SPLIT]        = sticky_nxt[STICKY_BX_SPLIT] || i_bx_split;
    sticky_nxt[STICKY_DERAND_OVERFLOW] = sticky_nxt[STICKY_DERAND_OVERFLOW] || i_derand_overflow;
  end

  // TABLE WRITE
  // The owner takes a write in the cycle after its transfer. addr_r holds the
  // address of the transfer in that cycle, so only data and strobes get a
  // register of their own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calib_write_r <= 1'b0;
      iso_write_r   <= 1'b0;
    end else begin
      calib_write_r <= write_en && (region == REGION_GAIN || region == REGION_TOWER_MASK);
      iso_write_r   <= write_en && (region == REGION_EG_ISO || region == REGION_TAU_ISO);
    end
  end

  always_ff @(posedge i_clk) begin
    wdata_r <= i_pwdata;
    wstrb_r <= i_pstrb;
  end

  // COUNTER UPDATE
  // A clear and an increment in the same cycle leave the counter at zero.
  always_comb begin
    event_count_nxt = event_count_r;
    if (counter_clear) begin
      event_count_nxt = '0;
    end else if (i_event_open) begin
      event_count_nxt = event_count_r + 32'd1;
    end

    for (int index = 0; index < N_READOUT_COUNT; index++) begin
      readout_count_nxt[index] = readout_count_r[index];
      if (counter_clear) begin
        readout_count_nxt[index] = '0;
      end else if (i_readout_count_inc[index] && readout_count_r[index] != '1) begin
        readout_count_nxt[index] = readout_count_r[index] + 32'd1;
      end
    end

    for (int lane = 0; lane < N_PHI; lane++) begin
      hdr_count_nxt[lane] = hdr_count_r[lane];
      trl_count_nxt[lane] = trl_count_r[lane];
      if (counter_clear) begin
        hdr_count_nxt[lane] = '0;
        trl_count_nxt[lane] = '0;
      end else begin
        if (i_hdr_err_inc[lane] && hdr_count_r[lane] != '1) begin
          hdr_count_nxt[lane] = hdr_count_r[lane] + CNT_W'(1'b1);
        end
        if (i_trl_err_inc[lane] && trl_count_r[lane] != '1) begin
          trl_count_nxt[lane] = trl_count_r[lane] + CNT_W'(1'b1);
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r         <= CTRL_ENABLE_RESET;
      lane_enable_r    <= '1;
      thresholds_r     <= THRESHOLDS_RESET;
      busy_threshold_r <= BUSY_THRESHOLD_RESET;
      sticky_r         <= '0;
      event_count_r    <= '0;
      readout_count_r  <= '0;
      hdr_count_r      <= '0;
      trl_count_r      <= '0;
    end else begin
      enable_r         <= enable_nxt;
      lane_enable_r    <= lane_enable_nxt;
      thresholds_r     <= thresholds_nxt;
      busy_threshold_r <= busy_threshold_nxt;
      sticky_r         <= sticky_nxt;
      event_count_r    <= event_count_nxt;
      readout_count_r  <= readout_count_nxt;
      hdr_count_r      <= hdr_count_nxt;
      trl_count_r      <= trl_count_nxt;
    end
  end

  // OUTPUTS
  assign o_enable         = enable_r;
  assign o_lane_enable    = lane_enable_r;
  assign o_thresholds     = thresholds_r;
  assign o_busy_threshold = busy_threshold_r;

  assign o_calib_table = '{
          write: calib_write_r,
          read: calib_read,
          addr: addr_r,
          wdata: wdata_r,
          wstrb: wstrb_r
      };

  assign o_iso_table = '{
          write: iso_write_r,
          read: iso_read,
          addr: addr_r,
          wdata: wdata_r,
          wstrb: wstrb_r
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (N_PHI >= 1 && N_PHI <= LANES_MAX && N_ETA >= 1 && N_ETA <= 64)
    else $fatal(1, "zvj_regs: grid %0d x %0d does not fit the register map", N_ETA, N_PHI);
    assert (TABLE_READ_LAT == 1)
    else $fatal(1, "zvj_regs: stage 2 takes the table read data one cycle after the request");
    assert (FIXED_VERSION == FIXED_LANE_ENABLE + N_LANE_ENABLE && FIXED_VERSION < FIXED_READOUT_COUNT)
    else $fatal(1, "zvj_regs: VERSION overlaps another register");
  end

  logic             setup_phase;
  logic             access_phase;
  logic             access_done;
  logic             sample_cycle;  // first access cycle of a read
  logic       [1:0] wait_count_r;  // wait states of the transfer so far

  assign setup_phase  = i_psel && !i_penable;
  assign access_phase = i_psel && i_penable;
  assign access_done  = access_phase && o_pready;
  assign sample_cycle = access_phase && !i_pwrite && wait_count_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !access_phase || o_pready) begin
      wait_count_r <= '0;
    end else begin
      wait_count_r <= wait_count_r + 2'd1;
    end
  end

  // TABLE WORDS
  // Decoded from the register map apart from the block's own decode.
  function automatic logic calib_word(input logic [TABLE_ADDR_W-1:0] addr);
    int byte_addr;
    byte_addr = 4 * int'(addr);
    return (byte_addr >= 'h100 && byte_addr < 'h100 + 4 * N_ETA)
        || (byte_addr >= 'h400 && byte_addr < 'h400 + 8 * N_PHI);
  endfunction

  function automatic logic iso_word(input logic [TABLE_ADDR_W-1:0] addr);
    int byte_addr;
    byte_addr = 4 * int'(addr);
    return byte_addr >= 'hC00;
  endfunction

  // REFERENCE READ
  // Indexed lookup of the addressed word, taken in the first access cycle
  // and compared with the response, so a read never returns a later or
  // earlier value. A table word is held by its owner, so a table read is
  // compared with the owner's answer in the cycle after the request.
  logic [32:0] reference_word;  // error flag and data
  logic [32:0] reference_r;
  logic        reference_calib_r;
  logic        reference_iso_r;

  always_comb begin
    reference_word = {1'b1, 32'h0};
    if (mapped) begin
      reference_word[32] = 1'b0;
      if (region == REGION_FIXED) begin
        reference_word[31:0] = fixed_word;
      end else if (region == REGION_HDR_ERR) begin
        reference_word[CNT_W-1:0] = hdr_count_r[int'(table_index)];
      end else if (region == REGION_TRL_ERR) begin
        reference_word[CNT_W-1:0] = trl_count_r[int'(table_index)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_cycle) begin
      reference_r       <= reference_word;
      reference_calib_r <= calib_word(i_paddr[11:2]);
      reference_iso_r   <= iso_word(i_paddr[11:2]);
    end
  end

  default clocking cb @(posedge i_clk);
  endclocking

  a_pready_low_in_reset :
  assert property (!i_rst_n |-> !o_pready);

  a_pready_in_access :
  assert property (o_pready |-> access_phase);

  a_access_after_setup :
  assert property (disable iff (!i_rst_n) access_phase |-> $past(i_psel && !access_done));

  a_setup_then_access :
  assert property (disable iff (!i_rst_n) setup_phase |=> access_phase);

  a_setup_stable :
  assert property (disable iff (!i_rst_n) setup_phase |=> $stable({i_paddr, i_pwrite}));

  a_setup_stable_write :
  assert property (disable iff (!i_rst_n) setup_phase && i_pwrite |=> $stable({i_pwdata, i_pstrb}));

  a_wait_stable :
  assert property (disable iff (!i_rst_n)
      access_phase && !o_pready |=> access_phase && $stable({i_paddr, i_pwrite, i_pwdata, i_pstrb}));

  a_write_no_wait :
  assert property (disable iff (!i_rst_n) access_phase && i_pwrite |-> o_pready);

  a_read_wait :
  assert property (disable iff (!i_rst_n)
      access_phase && !i_pwrite |-> o_pready == (int'(wait_count_r) == READ_WAIT));

  a_response_known :
  assert property (disable iff (!i_rst_n) o_pready |-> !$isunknown({o_prdata, o_pslverr}));

  a_read_response_held :
  assert property (disable iff (!i_rst_n) o_pready && !i_pwrite |=> $stable({o_prdata, read_error}));

  a_read_sample :
  assert property (disable iff (!i_rst_n)
      o_pready && !i_pwrite && !reference_calib_r && !reference_iso_r
      |-> {o_pslverr, o_prdata} == reference_r);

  a_calib_read_sample :
  assert property (disable iff (!i_rst_n)
      o_pready && !i_pwrite && reference_calib_r
      |-> {o_pslverr, o_prdata} == {1'b0, $past(i_calib_table_rdata)});

  a_iso_read_sample :
  assert property (disable iff (!i_rst_n)
      o_pready && !i_pwrite && reference_iso_r
      |-> {o_pslverr, o_prdata} == 33'($past(i_iso_table_rdata)));

  a_sticky_set_wins :
  assert property (disable iff (!i_rst_n) i_link_error |=> sticky_r[STICKY_LINK_ERROR]);

  for (genvar index = 0; index < N_READOUT_COUNT; index++) begin : g_readout_assert
    a_readout_saturates :
    assert property (disable iff (!i_rst_n)
        readout_count_r[index] == '1 && !counter_clear |=> readout_count_r[index] == '1);
  end

  for (genvar lane = 0; lane < N_PHI; lane++) begin : g_lane_assert
    a_hdr_saturates :
    assert property (disable iff (!i_rst_n)
        hdr_count_r[lane] == '1 && !counter_clear |=> hdr_count_r[lane] == '1);

    a_trl_saturates :
    assert property (disable iff (!i_rst_n)
        trl_count_r[lane] == '1 && !counter_clear |=> trl_count_r[lane] == '1);
  end

  // TABLE PORTS
  a_table_request_known :
  assert property (disable iff (!i_rst_n)
      !$isunknown({o_calib_table.write, o_calib_table.read, o_iso_table.write, o_iso_table.read}));

  a_table_one_request :
  assert property (disable iff (!i_rst_n)
      $onehot0({o_calib_table.write, o_calib_table.read, o_iso_table.write, o_iso_table.read}));

  a_calib_write :
  assert property (disable iff (!i_rst_n)
      access_done && i_pwrite && calib_word(i_paddr[11:2])
      |=> o_calib_table.write && o_calib_table.addr == $past(i_paddr[11:2])
          && o_calib_table.wdata == $past(i_pwdata) && o_calib_table.wstrb == $past(i_pstrb));

  a_calib_write_cause :
  assert property (disable iff (!i_rst_n)
      o_calib_table.write |-> $past(access_done && i_pwrite && calib_word(i_paddr[11:2])));

  a_calib_read :
  assert property (disable iff (!i_rst_n)
      sample_cycle && calib_word(i_paddr[11:2])
      |-> o_calib_table.read && o_calib_table.addr == i_paddr[11:2]);

  a_calib_read_cause :
  assert property (disable iff (!i_rst_n)
      o_calib_table.read |-> sample_cycle && calib_word(i_paddr[11:2]));

  a_calib_addr_mapped :
  assert property (disable iff (!i_rst_n)
      o_calib_table.write || o_calib_table.read |-> calib_word(o_calib_table.addr));

  a_iso_write :
  assert property (disable iff (!i_rst_n)
      access_done && i_pwrite && iso_word(i_paddr[11:2])
      |=> o_iso_table.write && o_iso_table.addr == $past(i_paddr[11:2])
          && o_iso_table.wdata == $past(i_pwdata) && o_iso_table.wstrb == $past(i_pstrb));

  a_iso_write_cause :
  assert property (disable iff (!i_rst_n)
      o_iso_table.write |-> $past(access_done && i_pwrite && iso_word(i_paddr[11:2])));

  a_iso_read :
  assert property (disable iff (!i_rst_n)
      sample_cycle && iso_word(i_paddr[11:2]) |-> o_iso_table.read && o_iso_table.addr == i_paddr[11:2]);

  a_iso_read_cause :
  assert property (disable iff (!i_rst_n)
      o_iso_table.read |-> sample_cycle && iso_word(i_paddr[11:2]));

  a_iso_addr_mapped :
  assert property (disable iff (!i_rst_n)
      o_iso_table.write || o_iso_table.read |-> iso_word(o_iso_table.addr));
`endif

endmodule
