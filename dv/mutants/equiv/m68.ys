# zvj_jet_cand gives an invalid lane ET 0, except in the cycle after reset,
# when the candidate column info from zvj_jet is still invalid. The jet
# values of zvj_sums_select are left unmatched, and the MHT accumulators that
# read them are proved equal four cycles back, through zvj_jet.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 gold/rtl/zvj_pkg.sv gold/rtl/zvj_add_tree.sv gold/rtl/zvj_win_info.sv gold/rtl/zvj_jet_strip.sv gold/rtl/zvj_jet_window.sv gold/rtl/zvj_jet_pileup.sv gold/rtl/zvj_jet_cand.sv gold/rtl/zvj_jet.sv gold/rtl/zvj_sums_tree.sv gold/rtl/zvj_sums_vector.sv gold/rtl/zvj_cordic.sv gold/rtl/zvj_sums_select.sv gold/rtl/zvj_sums_store.sv gold/rtl/zvj_sums.sv gold/dv/mutants/equiv/jet_to_sums.sv --top jet_to_sums
prep -top jet_to_sums
memory_map

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 rtl/zvj_pkg.sv rtl/zvj_add_tree.sv rtl/zvj_win_info.sv rtl/zvj_jet_strip.sv rtl/zvj_jet_window.sv rtl/zvj_jet_pileup.sv rtl/zvj_jet_cand.sv rtl/zvj_jet.sv rtl/zvj_sums_tree.sv rtl/zvj_sums_vector.sv rtl/zvj_cordic.sv rtl/zvj_sums_select.sv rtl/zvj_sums_store.sv rtl/zvj_sums.sv dv/mutants/equiv/jet_to_sums.sv --top jet_to_sums
prep -top jet_to_sums
memory_map

equiv:
async2sync
dffunmap
rename -hide gold/w:*jet_value gold/w:*jet_value_r gold/w:u_sums.u_mht_vector.i_value
rename -hide gate/w:*jet_value gate/w:*jet_value_r gate/w:u_sums.u_mht_vector.i_value
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
