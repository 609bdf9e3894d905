# A jet slot never passes an isolation leg, whatever its record carries, so
# the isolation bit of a jet record has no load once the hierarchy is
# flattened, the nets of the object records are split to bits and the
# unused ones are purged.
gold:
read_slang -DSYNTHESIS -G N_JETS=4 -G N_EGS=2 -G N_TAUS=2 -G N_ALGO=4 -G N_ETA=32 gold/rtl/zvj_topo_pkg.sv gold/rtl/zvj_topo_tables.sv gold/rtl/zvj_topo_pair.sv gold/rtl/zvj_topo_slice.sv gold/rtl/zvj_topo_rx.sv gold/rtl/zvj_topo_regs_read.sv gold/rtl/zvj_topo_regs.sv gold/rtl/zvj_topo_qual.sv gold/rtl/zvj_topo_sched.sv gold/rtl/zvj_topo_check.sv gold/rtl/zvj_topo_out.sv gold/rtl/zvj_topo.sv --top zvj_topo
prep -top zvj_topo

gate:
read_slang -DSYNTHESIS -G N_JETS=4 -G N_EGS=2 -G N_TAUS=2 -G N_ALGO=4 -G N_ETA=32 rtl/zvj_topo_pkg.sv rtl/zvj_topo_tables.sv rtl/zvj_topo_pair.sv rtl/zvj_topo_slice.sv rtl/zvj_topo_rx.sv rtl/zvj_topo_regs_read.sv rtl/zvj_topo_regs.sv rtl/zvj_topo_qual.sv rtl/zvj_topo_sched.sv rtl/zvj_topo_check.sv rtl/zvj_topo_out.sv rtl/zvj_topo.sv --top zvj_topo
prep -top zvj_topo

equiv:
memory_map
opt -purge
splitnets w:objects w:u_rx.incoming w:u_qual.i_objects w:u_sched.i_objects
opt_clean -purge
async2sync
dffunmap
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
