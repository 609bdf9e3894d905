# sat_valid_r is left unmatched, because its reset value is the mutant. In
# the cycle after reset the accumulator then loads event_sat_nxt, which is 0
# because column_sat_r and the accumulator are reset to 0, and the event
# result and its pulse also need sat_last_r, reset to 0. The readers are
# proved equal two cycles back.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 gold/rtl/zvj_pkg.sv gold/rtl/zvj_add_tree.sv gold/rtl/zvj_calib_rho.sv gold/rtl/zvj_calib_table.sv gold/rtl/zvj_calib.sv --top zvj_calib
prep -top zvj_calib

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 rtl/zvj_pkg.sv rtl/zvj_add_tree.sv rtl/zvj_calib_rho.sv rtl/zvj_calib_table.sv rtl/zvj_calib.sv --top zvj_calib
prep -top zvj_calib

equiv:
async2sync
dffunmap
rename -hide gold/w:sat_valid_r gate/w:sat_valid_r
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
