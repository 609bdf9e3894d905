// Cluster lanes of a column with their e/gamma and tau isolation bits.

module zvj_eg_tau_iso
  import zvj_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int N_ETA = zvj_pkg::N_ETA,
    parameter int N_PHI = zvj_pkg::N_PHI,
    /* verilator lint_on VARHIDDEN */
    parameter int CORE_ET_W = TET_W + 4,
    parameter int CORE_NSAT_W = 4
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // CLUSTERS BY PHI, STAGE 0
    input  logic       [      ETA_W-1:0]                  i_found_eta,
    input  logic       [      N_PHI-1:0]                  i_eg_found,
    input  logic       [      N_PHI-1:0][   CLU_ET_W-1:0] i_eg_et,
    input  logic       [      N_PHI-1:0][      ISO_W-1:0] i_eg_iso,
    input  logic       [      N_PHI-1:0]                  i_tau_found,
    input  logic       [      N_PHI-1:0][   CLU_ET_W-1:0] i_tau_et,
    input  logic       [      N_PHI-1:0][  CORE_ET_W-1:0] i_tau_core_et,
    input  logic       [      N_PHI-1:0][CORE_NSAT_W-1:0] i_tau_core_nsat,
    input  logic       [      N_PHI-1:0][            1:0] i_found_fg,
    // SAME COLUMN, STAGE 2
    input  logic       [      ETA_W-1:0]                  i_cluster_eta,
    // 9 X 9 SUMS, STAGE 3
    input  logic       [      N_PHI-1:0][     SUM9_W-1:0] i_sum9_et,
    input  logic       [      N_PHI-1:0][    NSAT9_W-1:0] i_sum9_nsat,
    // ISOLATION TABLE PORT
    /* verilator lint_off UNUSEDSIGNAL */
    // Entries are 16 bits wide, so the upper half of the write data and its
    // two strobes are not needed.
    input  table_req_t                                    i_table,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [      ISO_W-1:0]                  o_table_rdata,
    // CLUSTER LANES, STAGE 4
    output logic       [N_CLU_LANES-1:0]                  o_eg_valid,
    output cluster_t   [N_CLU_LANES-1:0]                  o_eg,
    output logic       [N_CLU_LANES-1:0]                  o_tau_valid,
    output cluster_t   [N_CLU_LANES-1:0]                  o_tau
);

  localparam int LANE_PHIS = 2;
  localparam int ROW_W = $clog2(ISO_ETA_BINS);
  localparam int BIN_W = $clog2(ISO_ET_BINS);
  localparam int BIN_SHIFT = 4;  // ET bins are 16 counts wide
  localparam int ETA_CODES = 2 ** ETA_W;
  localparam int INDEX_W = $clog2(ISO_ETA_BINS * ISO_ET_BINS);
  localparam int REGION_W = TABLE_ADDR_W - INDEX_W;
  localparam int STRB_W = ISO_W / 8;
  localparam logic [REGION_W-1:0] EG_REGION = 3'b110;
  localparam logic [REGION_W-1:0] TAU_REGION = 3'b111;

  typedef logic [CLU_ET_W-1:0] clu_et_t;
  typedef logic [ISO_W-1:0] iso_t;
  typedef logic [ISO_ET_BINS-1:0][ISO_W-1:0] iso_row_t;

  // Eta bin of the isolation tables for every eta code, so no divider is
  // built. Codes past the grid never carry a valid column.
  function automatic logic [ETA_CODES-1:0][ROW_W-1:0] eta_bins();
    logic [ETA_CODES-1:0][ROW_W-1:0] table_bins;
    for (int e = 0; e < ETA_CODES; e++) begin
      if (e < N_ETA) begin
        table_bins[e] = ROW_W'(unsigned'(e * ISO_ETA_BINS / N_ETA));
      end else begin
        table_bins[e] = ROW_W'(unsigned'(ISO_ETA_BINS - 1));
      end
    end
    return table_bins;
  endfunction

  localparam logic [ETA_CODES-1:0][ROW_W-1:0] ETA_BIN = eta_bins();

  // TABLE PORT DECODE
  // Word addresses 0x300 to 0x37F hold EG_ISO_LUT and 0x380 to 0x3FF
  // TAU_ISO_LUT, with the entry index in the low bits.
  logic eg_hit;
  logic tau_hit;
  logic [INDEX_W-1:0] table_index;
  logic eg_write;
  logic tau_write;
  logic eg_read;
  logic tau_read;
  logic read_tau_r;  // last read went to the tau table
  iso_t eg_rdata;
  iso_t tau_rdata;

  assign eg_hit      = i_table.addr[TABLE_ADDR_W-1:INDEX_W] == EG_REGION;
  assign tau_hit     = i_table.addr[TABLE_ADDR_W-1:INDEX_W] == TAU_REGION;
  assign table_index = i_table.addr[INDEX_W-1:0];
  assign eg_write    = i_table.write && eg_hit;
  assign tau_write   = i_table.write && tau_hit;
  assign eg_read     = i_table.read && eg_hit;
  assign tau_read    = i_table.read && tau_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_tau_r <= 1'b0;
    end else if (i_table.read) begin
      read_tau_r <= tau_hit;
    end
  end

  assign o_table_rdata = read_tau_r ? tau_rdata : eg_rdata;

  // ISOLATION TABLES
  // Every centre of a column shares one eta bin, so one row per table is
  // read per column.
  logic [ROW_W-1:0] found_row;
  iso_row_t eg_row;
  iso_row_t tau_row;

  assign found_row = ETA_BIN[i_found_eta];

  zvj_iso_table u_eg_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (eg_write),
      .i_write_index(table_index),
      .i_write_data (i_table.wdata[ISO_W-1:0]),
      .i_write_strb (i_table.wstrb[STRB_W-1:0]),
      .i_read       (eg_read),
      .i_read_index (table_index),
      .o_read_data  (eg_rdata),
      .i_row        (found_row),
      .o_row        (eg_row)
  );

  zvj_iso_table u_tau_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (tau_write),
      .i_write_index(table_index),
      .i_write_data (i_table.wdata[ISO_W-1:0]),
      .i_write_strb (i_table.wstrb[STRB_W-1:0]),
      .i_read       (tau_read),
      .i_read_index (table_index),
      .o_read_data  (tau_rdata),
      .i_row        (found_row),
      .o_row        (tau_row)
  );

  // LANE SELECT
  // Seeds of one kind are at least two apart in phi, so a lane sees at most
  // one and an AND-OR mux is enough.
  logic [N_CLU_LANES-1:0] eg_lane_valid_nxt, eg_lane_valid_r;
  logic [N_CLU_LANES-1:0] tau_lane_valid_nxt, tau_lane_valid_r;
  clu_et_t [N_CLU_LANES-1:0] eg_lane_et_nxt, eg_lane_et_r;
  clu_et_t [N_CLU_LANES-1:0] tau_lane_et_nxt, tau_lane_et_r;
  iso_t [N_CLU_LANES-1:0] eg_lane_iso_nxt, eg_lane_iso_r;
  logic [N_CLU_LANES-1:0][CORE_ET_W-1:0] tau_lane_core_et_nxt, tau_lane_core_et_r;
  logic [N_CLU_LANES-1:0][CORE_NSAT_W-1:0] tau_lane_core_nsat_nxt, tau_lane_core_nsat_r;
  logic [N_CLU_LANES-1:0] eg_lane_fg_nxt, eg_lane_fg_r;
  logic [N_CLU_LANES-1:0] tau_lane_fg_nxt, tau_lane_fg_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] eg_lane_phi_nxt, eg_lane_phi_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] tau_lane_phi_nxt, tau_lane_phi_r;

  always_comb begin
    eg_lane_valid_nxt      = '0;
    eg_lane_et_nxt         = '0;
    eg_lane_iso_nxt        = '0;
    eg_lane_fg_nxt         = '0;
    eg_lane_phi_nxt        = '0;
    tau_lane_valid_nxt     = '0;
    tau_lane_et_nxt        = '0;
    tau_lane_core_et_nxt   = '0;
    tau_lane_core_nsat_nxt = '0;
    tau_lane_fg_nxt        = '0;
    tau_lane_phi_nxt       = '0;
    for (int p = 0; p < N_PHI; p++) begin
      if (i_eg_found[p]) begin
        eg_lane_valid_nxt[p/LANE_PHIS] = 1'b1;
        eg_lane_et_nxt[p/LANE_PHIS] |= i_eg_et[p];
        eg_lane_iso_nxt[p/LANE_PHIS] |= i_eg_iso[p];
        eg_lane_fg_nxt[p/LANE_PHIS] |= i_found_fg[p][0];
        eg_lane_phi_nxt[p/LANE_PHIS] |= PHI_W'(unsigned'(p));
      end
      if (i_tau_found[p]) begin
        tau_lane_valid_nxt[p/LANE_PHIS] = 1'b1;
        tau_lane_et_nxt[p/LANE_PHIS] |= i_tau_et[p];
        tau_lane_core_et_nxt[p/LANE_PHIS] |= i_tau_core_et[p];
        tau_lane_core_nsat_nxt[p/LANE_PHIS] |= i_tau_core_nsat[p];
        tau_lane_fg_nxt[p/LANE_PHIS] |= i_found_fg[p][1];
        tau_lane_phi_nxt[p/LANE_PHIS] |= PHI_W'(unsigned'(p));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_lane_valid_r  <= '0;
      tau_lane_valid_r <= '0;
    end else begin
      eg_lane_valid_r  <= eg_lane_valid_nxt;
      tau_lane_valid_r <= tau_lane_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    eg_lane_et_r         <= eg_lane_et_nxt;
    eg_lane_iso_r        <= eg_lane_iso_nxt;
    eg_lane_fg_r         <= eg_lane_fg_nxt;
    eg_lane_phi_r        <= eg_lane_phi_nxt;
    tau_lane_et_r        <= tau_lane_et_nxt;
    tau_lane_core_et_r   <= tau_lane_core_et_nxt;
    tau_lane_core_nsat_r <= tau_lane_core_nsat_nxt;
    tau_lane_fg_r        <= tau_lane_fg_nxt;
    tau_lane_phi_r       <= tau_lane_phi_nxt;
  end

  // ISOLATION ET BINS
  // ET above the last bin reads the last bin.
  logic [N_CLU_LANES-1:0][BIN_W-1:0] eg_bin;
  logic [N_CLU_LANES-1:0][BIN_W-1:0] tau_bin;

  always_comb begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      if (eg_lane_et_r[l][CLU_ET_W-1:BIN_SHIFT+BIN_W] != '0) begin
        eg_bin[l] = '1;
      end else begin
        eg_bin[l] = eg_lane_et_r[l][BIN_SHIFT+BIN_W-1:BIN_SHIFT];
      end
      if (tau_lane_et_r[l][CLU_ET_W-1:BIN_SHIFT+BIN_W] != '0) begin
        tau_bin[l] = '1;
      end else begin
        tau_bin[l] = tau_lane_et_r[l][BIN_SHIFT+BIN_W-1:BIN_SHIFT];
      end
    end
  end

  // TABLE ENTRIES
  iso_t [N_CLU_LANES-1:0] eg_limit_r;
  iso_t [N_CLU_LANES-1:0] tau_limit_r;
  logic [N_CLU_LANES-1:0] eg_limit_valid_r;
  logic [N_CLU_LANES-1:0] tau_limit_valid_r;
  clu_et_t [N_CLU_LANES-1:0] eg_limit_et_r;
  clu_et_t [N_CLU_LANES-1:0] tau_limit_et_r;
  iso_t [N_CLU_LANES-1:0] eg_limit_iso_r;
  logic [N_CLU_LANES-1:0][CORE_ET_W-1:0] tau_limit_core_et_r;
  logic [N_CLU_LANES-1:0][CORE_NSAT_W-1:0] tau_limit_core_nsat_r;
  logic [N_CLU_LANES-1:0] eg_limit_fg_r;
  logic [N_CLU_LANES-1:0] tau_limit_fg_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] eg_limit_phi_r;
  logic [N_CLU_LANES-1:0][PHI_W-1:0] tau_limit_phi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_limit_valid_r  <= '0;
      tau_limit_valid_r <= '0;
    end else begin
      eg_limit_valid_r  <= eg_lane_valid_r;
      tau_limit_valid_r <= tau_lane_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      eg_limit_r[l]  <= eg_row[eg_bin[l]];
      tau_limit_r[l] <= tau_row[tau_bin[l]];
    end
    eg_limit_et_r         <= eg_lane_et_r;
    eg_limit_iso_r        <= eg_lane_iso_r;
    eg_limit_fg_r         <= eg_lane_fg_r;
    eg_limit_phi_r        <= eg_lane_phi_r;
    tau_limit_et_r        <= tau_lane_et_r;
    tau_limit_core_et_r   <= tau_lane_core_et_r;
    tau_limit_core_nsat_r <= tau_lane_core_nsat_r;
    tau_limit_fg_r        <= tau_lane_fg_r;
    tau_limit_phi_r       <= tau_lane_phi_r;
  end

  // E/GAMMA ISOLATION BIT
  logic [N_CLU_LANES-1:0] eg_valid_r;
  cluster_t [N_CLU_LANES-1:0] eg_cluster_nxt, eg_cluster_r;

  always_comb begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      eg_cluster_nxt[l].fg  = eg_limit_fg_r[l];
      eg_cluster_nxt[l].iso = (eg_limit_iso_r[l] <= eg_limit_r[l]);
      eg_cluster_nxt[l].phi = eg_limit_phi_r[l];
      eg_cluster_nxt[l].eta = i_cluster_eta;
      eg_cluster_nxt[l].et  = eg_limit_et_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_valid_r <= '0;
    end else begin
      eg_valid_r <= eg_limit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    eg_cluster_r <= eg_cluster_nxt;
  end

  // TAU ISOLATION BOUND
  // The 9 x 9 sums arrive one cycle before the output, which leaves room for
  // a single compare. The test is turned around to sum9 <= limit + core ET,
  // and the bound is added here while sum9 is still on its way.
  logic [N_CLU_LANES-1:0] tau_valid_r;
  logic [N_CLU_LANES-1:0][SUM9_W-1:0] tau_bound_nxt, tau_bound_r;
  logic [N_CLU_LANES-1:0] tau_open_r;  // all-ones table entry
  logic [N_CLU_LANES-1:0][CORE_NSAT_W-1:0] tau_core_nsat_r;
  cluster_t [N_CLU_LANES-1:0] tau_cluster_nxt, tau_cluster_r;

  always_comb begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      tau_bound_nxt[l]       = SUM9_W'(tau_limit_r[l]) + SUM9_W'(tau_limit_core_et_r[l]);
      tau_cluster_nxt[l].fg  = tau_limit_fg_r[l];
      tau_cluster_nxt[l].iso = 1'b0;  // decided in the last stage
      tau_cluster_nxt[l].phi = tau_limit_phi_r[l];
      tau_cluster_nxt[l].eta = i_cluster_eta;
      tau_cluster_nxt[l].et  = tau_limit_et_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tau_valid_r <= '0;
    end else begin
      tau_valid_r <= tau_limit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_CLU_LANES; l++) begin
      tau_open_r[l] <= (tau_limit_r[l] == '1);
    end
    tau_bound_r     <= tau_bound_nxt;
    tau_core_nsat_r <= tau_limit_core_nsat_r;
    tau_cluster_r   <= tau_cluster_nxt;
  end

  // TAU ISOLATION BIT
  // A saturated tower outside the core clamps the isolation to 0xFFFF, which
  // passes only an all-ones entry. An unsaturated difference above 0xFFFF
  // always fails the bound, so it needs no test of its own.
  cluster_t [N_CLU_LANES-1:0] tau_out_nxt;

  always_comb begin
    tau_out_nxt = tau_cluster_r;
    for (int l = 0; l < N_CLU_LANES; l++) begin
      logic [ SUM9_W-1:0] sum9;
      logic [NSAT9_W-1:0] nsat9;
      if (tau_cluster_r[l].phi[0]) begin
        sum9  = i_sum9_et[LANE_PHIS*l+1];
        nsat9 = i_sum9_nsat[LANE_PHIS*l+1];
      end else begin
        sum9  = i_sum9_et[LANE_PHIS*l];
        nsat9 = i_sum9_nsat[LANE_PHIS*l];
      end
      tau_out_nxt[l].iso = tau_open_r[l]
                         || ((nsat9 <= NSAT9_W'(tau_core_nsat_r[l])) && (sum9 <= tau_bound_r[l]));
    end
  end

  // OUTPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eg_valid  <= '0;
      o_tau_valid <= '0;
    end else begin
      o_eg_valid  <= eg_valid_r;
      o_tau_valid <= tau_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eg  <= eg_cluster_r;
    o_tau <= tau_out_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (N_CLU_LANES * LANE_PHIS == N_PHI)
    else $fatal(1, "N_PHI must be even for two phis per cluster lane");
  end

  for (genvar l = 0; l < N_CLU_LANES; l++) begin : g_lane_check
    a_eg_one_per_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_eg_found[LANE_PHIS*l+:LANE_PHIS]
    ));

    a_tau_one_per_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_tau_found[LANE_PHIS*l+:LANE_PHIS]
    ));

    a_eg_phi_in_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eg_valid[l] |-> (int'(o_eg[l].phi) / LANE_PHIS == l));

    a_tau_phi_in_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tau_valid[l] |-> (int'(o_tau[l].phi) / LANE_PHIS == l));

    a_eg_et_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eg_valid[l] |-> (o_eg[l].et != '0));

    a_tau_et_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tau_valid[l] |-> (o_tau[l].et != '0));
  end

  // Table port
  logic check_live;  // the previous cycle was out of reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_live <= 1'b0;
    end else begin
      check_live <= 1'b1;
    end
  end

  // verilog_format: off
  a_table_write_read_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_table.write && i_table.read));

  a_table_write_single : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table.write |=> !i_table.write);

  a_table_read_single : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table.read |=> !i_table.read);

  a_table_mapped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table.write || i_table.read |-> eg_hit || tau_hit);

  a_table_rdata_holds : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_live && !$past(i_table.read) |-> $stable(o_table_rdata));

  a_table_rdata_select : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table.read |=> o_table_rdata == ($past(tau_hit) ? tau_rdata : eg_rdata));
  // verilog_format: on
`endif

endmodule
