[tasks]
timing
header
unshifted
commit
cover

[options]
timing: mode prove
header: mode prove
header: depth 34
unshifted: mode prove
unshifted: depth 34
commit: mode prove
cover: mode cover
cover: depth 60
cover: vcd off

[engines]
timing: abc pdr
header: smtbmc yices
unshifted: smtbmc yices
commit: abc pdr
cover: smtbmc yices

[script]
timing: read_slang -DFORMAL -DSYNTHESIS -G N_JETS=2 -G N_EGS=1 -G N_TAUS=1 -G N_ETA=32 -G N_ALGO=1 -G HEADER_CHECKS=0 -G CLEAN_COPY=0 -G COMMIT_CHECKS=0 -G INVARIANTS=0 --top topo_formal -f rtl/zvj_topo.f topo_formal.sv
header: read_slang -DFORMAL -DSYNTHESIS -G N_JETS=2 -G N_EGS=1 -G N_TAUS=1 -G N_ETA=32 -G N_ALGO=1 -G CLEAN_COPY=0 -G COMMIT_CHECKS=0 --top topo_formal -f rtl/zvj_topo.f topo_formal.sv
unshifted: read_slang -DFORMAL -DSYNTHESIS -G N_JETS=2 -G N_EGS=1 -G N_TAUS=1 -G N_ETA=32 -G N_ALGO=1 -G HEADER_CHECKS=0 -G COMMIT_CHECKS=0 --top topo_formal -f rtl/zvj_topo.f topo_formal.sv
commit: read_slang -DFORMAL -DSYNTHESIS -G N_JETS=2 -G N_EGS=1 -G N_TAUS=1 -G N_ETA=32 -G N_ALGO=2 -G TIMING_CHECKS=0 -G HEADER_CHECKS=0 -G CLEAN_COPY=0 -G INVARIANTS=0 --top topo_formal -f rtl/zvj_topo.f topo_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -G N_JETS=2 -G N_EGS=1 -G N_TAUS=1 -G N_ETA=32 -G N_ALGO=2 -G CLEAN_COPY=0 --top topo_formal -f rtl/zvj_topo.f topo_formal.sv
prep -top topo_formal
cutpoint w:*.u_pair.o_pair
opt_clean

[files]
rtl ../../rtl
topo_formal.sv
