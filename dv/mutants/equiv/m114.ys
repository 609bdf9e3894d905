# With equal phi indices both arms of the distance give zero.
gold:
read_slang -DSYNTHESIS gold/rtl/zvj_topo_pkg.sv gold/rtl/zvj_topo_tables.sv gold/rtl/zvj_topo_pair.sv --top zvj_topo_pair
prep -top zvj_topo_pair

gate:
read_slang -DSYNTHESIS rtl/zvj_topo_pkg.sv rtl/zvj_topo_tables.sv rtl/zvj_topo_pair.sv --top zvj_topo_pair
prep -top zvj_topo_pair

equiv:
memory_map
async2sync
dffunmap
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
