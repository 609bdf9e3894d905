# The registered last flag is read only inside an opened frame, and no frame
# is open in the cycle after reset, where the reset value shows. The flag is
# left unmatched, and its readers are proved equal three cycles back.
gold:
read_slang -DSYNTHESIS gold/rtl/zvj_topo_pkg.sv gold/rtl/zvj_topo_rx.sv --top zvj_topo_rx
prep -top zvj_topo_rx

gate:
read_slang -DSYNTHESIS rtl/zvj_topo_pkg.sv rtl/zvj_topo_rx.sv --top zvj_topo_rx
prep -top zvj_topo_rx

equiv:
async2sync
dffunmap
rename -hide gold/w:gt_last_r gate/w:gt_last_r
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
