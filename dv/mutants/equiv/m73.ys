# With LAT 2 in both instances the compression takes the one stage before
# the final add, so no padding stage is built.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 gold/rtl/zvj_pkg.sv gold/rtl/zvj_add_tree.sv gold/rtl/zvj_sums_tree.sv gold/rtl/zvj_sums_vector.sv --top zvj_sums_vector
prep -top zvj_sums_vector

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 rtl/zvj_pkg.sv rtl/zvj_add_tree.sv rtl/zvj_sums_tree.sv rtl/zvj_sums_vector.sv --top zvj_sums_vector
prep -top zvj_sums_vector
