// Level-1 calorimeter trigger processor, one time-multiplexed node.

module zvj_top
  import zvj_pkg::*;
#(
    parameter int N_ETA = zvj_pkg::N_ETA,
    parameter int N_PHI = zvj_pkg::N_PHI
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // LANES
    input  logic [N_PHI-1:0]              i_lane_valid,
    input  logic [N_PHI-1:0][WORD_W-1:0]  i_lane_data,
    // LEVEL-1 ACCEPT
    input  logic                          i_l1a_valid,
    input  logic [11:0]                   i_l1a_bx,
    // GLOBAL TRIGGER FRAME
    output logic                          o_gt_valid,
    output logic                          o_gt_first,
    output logic                          o_gt_last,
    output logic [255:0]                  o_gt_data,
    // DAQ, AXI4-STREAM
    output logic                          o_daq_tvalid,
    input  logic                          i_daq_tready,
    output logic [63:0]                   o_daq_tdata,
    output logic                          o_daq_tlast,
    output logic                          o_busy,
    // APB4
    input  logic                          i_psel,
    input  logic                          i_penable,
    input  logic                          i_pwrite,
    input  logic [11:0]                   i_paddr,
    input  logic [31:0]                   i_pwdata,
    input  logic [3:0]                    i_pstrb,
    input  logic [2:0]                    i_pprot,
    output logic                          o_pready,
    output logic [31:0]                   o_prdata,
    output logic                          o_pslverr
);

  // CONFIGURATION
  logic                          enable;
  logic [N_PHI-1:0]              lane_enable;
  thresholds_t                   thresholds;
  logic [3:0]                    busy_threshold;
  logic [7:0]                    readout_count_inc;
  logic                          derand_overflow;

  // TABLE PORTS
  table_req_t                    calib_table;
  logic [31:0]                   calib_table_rdata;
  table_req_t                    iso_table;
  logic [ISO_W-1:0]              iso_table_rdata;

  // LINK STATUS
  logic                          frame_open;
  logic                          event_open;
  logic                          link_error;
  logic                          bx_split;
  logic [N_PHI-1:0]              hdr_err_inc;
  logic [N_PHI-1:0]              trl_err_inc;

  // COLUMN STREAM
  col_info_t                     rx_info;
  raw_tower_t [N_PHI-1:0]        rx_tower;
  thresholds_t [EV_DEPTH-1:0]    snap;
  col_info_t                     cal_info;
  tower_t [N_PHI-1:0]            cal_tower;
  col_info_t                     rho_info;
  logic [RHO_W-1:0]              rho;
  logic                          event_sat_valid;
  logic                          event_sat;
  tag_t                          event_sat_tag;

  // EVENT INFO QUEUE
  logic                          evq_valid;
  event_info_t                   evq_info;
  logic                          evq_pop;

  // JETS
  col_info_t                     jet_info;
  logic [N_JET_LANES-1:0]        jet_cand_valid;
  jet_t [N_JET_LANES-1:0]        jet_cand;
  logic [N_PHI-1:0][SUM9_W-1:0]  sum9_et;
  logic [N_PHI-1:0][NSAT9_W-1:0] sum9_nsat;
  jet_t [N_JET-1:0]              jet_list;

  // SUMS
  sums_t                         sums;

  // CLUSTERS
  col_info_t                     clu_info;
  logic [N_CLU_LANES-1:0]        eg_cand_valid;
  cluster_t [N_CLU_LANES-1:0]    eg_cand;
  logic [N_CLU_LANES-1:0]        tau_cand_valid;
  cluster_t [N_CLU_LANES-1:0]    tau_cand;
  cluster_t [N_EG-1:0]           eg_list;
  cluster_t [N_TAU-1:0]          tau_list;

  // READOUT
  zvj_readout #(
      .SLOTS  (128),
      .EVENTS (12),
      .EXPIRY (8448),
      .REFUSED(8)
  ) u_readout (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_frame_valid    (o_gt_valid),
      .i_frame_first    (o_gt_first),
      .i_frame_last     (o_gt_last),
      .i_frame_data     (o_gt_data),
      .i_l1a_valid      (i_l1a_valid),
      .i_l1a_bx         (i_l1a_bx),
      .o_daq_tvalid     (o_daq_tvalid),
      .i_daq_tready     (i_daq_tready),
      .o_daq_tdata      (o_daq_tdata),
      .o_daq_tlast      (o_daq_tlast),
      .o_busy           (o_busy),
      .i_busy_threshold (busy_threshold),
      .o_count_inc      (readout_count_inc),
      .o_derand_overflow(derand_overflow)
  );

  zvj_regs #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_enable     (enable),
      .o_lane_enable(lane_enable),
      .o_thresholds (thresholds),
      .o_busy_threshold(busy_threshold),
      .o_calib_table(calib_table),
      .i_calib_table_rdata(calib_table_rdata),
      .o_iso_table  (iso_table),
      .i_iso_table_rdata(iso_table_rdata),
      .i_frame_open (frame_open),
      .i_busy       (o_busy),
      .i_derand_overflow(derand_overflow),
      .i_readout_count_inc(readout_count_inc),
      .i_event_open (event_open),
      .i_link_error (link_error),
      .i_bx_split   (bx_split),
      .i_hdr_err_inc(hdr_err_inc),
      .i_trl_err_inc(trl_err_inc)
  );

  zvj_link_rx #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_link_rx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lane_valid (i_lane_valid),
      .i_lane_data  (i_lane_data),
      .i_enable     (enable),
      .i_lane_enable(lane_enable),
      .i_thresholds (thresholds),
      .o_col_info   (rx_info),
      .o_col_tower  (rx_tower),
      .o_snap       (snap),
      .o_evq_valid  (evq_valid),
      .o_evq_info   (evq_info),
      .i_evq_pop    (evq_pop),
      .o_frame_open (frame_open),
      .o_event_open (event_open),
      .o_link_error (link_error),
      .o_bx_split   (bx_split),
      .o_hdr_err_inc(hdr_err_inc),
      .o_trl_err_inc(trl_err_inc)
  );

  zvj_calib #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_calib (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_col_info       (rx_info),
      .i_col_tower      (rx_tower),
      .i_snap           (snap),
      .i_table          (calib_table),
      .o_table_rdata    (calib_table_rdata),
      .o_col_info       (cal_info),
      .o_col_tower      (cal_tower),
      .o_rho_info       (rho_info),
      .o_rho            (rho),
      .o_event_sat_valid(event_sat_valid),
      .o_event_sat      (event_sat),
      .o_event_sat_tag  (event_sat_tag)
  );

  zvj_jet #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_jet (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_col_info  (cal_info),
      .i_col_tower (cal_tower),
      .i_rho_info  (rho_info),
      .i_rho       (rho),
      .i_snap      (snap),
      .o_cand_info (jet_info),
      .o_cand_valid(jet_cand_valid),
      .o_cand      (jet_cand),
      .o_sum9_et   (sum9_et),
      .o_sum9_nsat (sum9_nsat)
  );

  zvj_eg_tau #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_eg_tau (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_col_info   (cal_info),
      .i_col_tower  (cal_tower),
      .i_snap       (snap),
      .i_sum9_info  (jet_info),
      .i_sum9_et    (sum9_et),
      .i_sum9_nsat  (sum9_nsat),
      .i_table      (iso_table),
      .o_table_rdata(iso_table_rdata),
      .o_cand_info  (clu_info),
      .o_eg_valid   (eg_cand_valid),
      .o_eg         (eg_cand),
      .o_tau_valid  (tau_cand_valid),
      .o_tau        (tau_cand)
  );

  zvj_sort #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_sort (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_jet_info  (jet_info),
      .i_jet_valid (jet_cand_valid),
      .i_jet       (jet_cand),
      .i_clu_info  (clu_info),
      .i_eg_valid  (eg_cand_valid),
      .i_eg        (eg_cand),
      .i_tau_valid (tau_cand_valid),
      .i_tau       (tau_cand),
      .o_jet_list  (jet_list),
      .o_eg_list   (eg_list),
      .o_tau_list  (tau_list)
  );

  zvj_sums #(
      .N_ETA(N_ETA),
      .N_PHI(N_PHI)
  ) u_sums (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_col_info (cal_info),
      .i_col_tower(cal_tower),
      .i_jet_info (jet_info),
      .i_jet_valid(jet_cand_valid),
      .i_jet      (jet_cand),
      .i_snap     (snap),
      .o_sums     (sums)
  );

  zvj_frame_tx u_frame_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_col_info       (rx_info),
      .i_evq_valid      (evq_valid),
      .i_evq_info       (evq_info),
      .o_evq_pop        (evq_pop),
      .i_event_sat_valid(event_sat_valid),
      .i_event_sat      (event_sat),
      .i_event_sat_tag  (event_sat_tag),
      .i_jet_list       (jet_list),
      .i_eg_list        (eg_list),
      .i_tau_list       (tau_list),
      .i_sums           (sums),
      .o_gt_valid       (o_gt_valid),
      .o_gt_first       (o_gt_first),
      .o_gt_last        (o_gt_last),
      .o_gt_data        (o_gt_data)
  );

  // ASSERTIONS
  initial begin
    assert (N_ETA == zvj_pkg::N_ETA && N_PHI == zvj_pkg::N_PHI)
    else $fatal(1, "grid parameters differ from zvj_pkg; build with ZVJ_N_ETA and ZVJ_N_PHI");
  end

endmodule
