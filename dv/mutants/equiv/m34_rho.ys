# The padding stages exist only where LAT exceeds the tree depth, which no
# instance does, so the mutated line is never built.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 gold/rtl/zvj_pkg.sv gold/rtl/zvj_add_tree.sv gold/rtl/zvj_calib_rho.sv --top zvj_calib_rho
prep -top zvj_calib_rho

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 rtl/zvj_pkg.sv rtl/zvj_add_tree.sv rtl/zvj_calib_rho.sv --top zvj_calib_rho
prep -top zvj_calib_rho
