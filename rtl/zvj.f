rtl/zvj_pkg.sv
rtl/zvj_add_tree.sv
rtl/zvj_crc16.sv
rtl/zvj_fifo.sv
rtl/zvj_evq.sv
rtl/zvj_lane_count.sv
rtl/zvj_link_rx.sv
rtl/zvj_calib_rho.sv
rtl/zvj_calib_table.sv
rtl/zvj_calib.sv
rtl/zvj_win_info.sv
rtl/zvj_jet_strip.sv
rtl/zvj_jet_window.sv
rtl/zvj_jet_pileup.sv
rtl/zvj_jet_cand.sv
rtl/zvj_jet.sv
rtl/zvj_eg_tau_strip.sv
rtl/zvj_eg_tau_window.sv
rtl/zvj_iso_table.sv
rtl/zvj_eg_tau_iso.sv
rtl/zvj_eg_tau.sv
rtl/zvj_sort_net.sv
rtl/zvj_sort_rank.sv
rtl/zvj_sort_merge.sv
rtl/zvj_sort_topk.sv
rtl/zvj_sort.sv
rtl/zvj_sums_tree.sv
rtl/zvj_sums_vector.sv
rtl/zvj_cordic.sv
rtl/zvj_sums_select.sv
rtl/zvj_sums_store.sv
rtl/zvj_sums.sv
rtl/zvj_frame_tx.sv
rtl/zvj_ram_sp.sv
rtl/zvj_readout_match.sv
rtl/zvj_readout_stream.sv
rtl/zvj_readout.sv
rtl/zvj_regs_read.sv
rtl/zvj_regs.sv
rtl/zvj_top.sv
