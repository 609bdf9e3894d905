# column_sat_r and event_sat_nxt are left unmatched, because the reset value
# of column_sat_r is the mutant and reaches event_sat_nxt. The accumulator
# and the event result load event_sat_nxt only while sat_valid_r is high,
# which the same reset clears, so they are proved equal two cycles back.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 gold/rtl/zvj_pkg.sv gold/rtl/zvj_add_tree.sv gold/rtl/zvj_calib_rho.sv gold/rtl/zvj_calib_table.sv gold/rtl/zvj_calib.sv --top zvj_calib
prep -top zvj_calib

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 rtl/zvj_pkg.sv rtl/zvj_add_tree.sv rtl/zvj_calib_rho.sv rtl/zvj_calib_table.sv rtl/zvj_calib.sv --top zvj_calib
prep -top zvj_calib

equiv:
async2sync
dffunmap
rename -hide gold/w:column_sat_r gold/w:event_sat_nxt gate/w:column_sat_r gate/w:event_sat_nxt
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
