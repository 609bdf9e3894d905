# Either compare gives a fan-in whose levels end in a single word within the
# same number of registered levels, so the event OR and its latency do not
# change. Proved at the full and the reduced size.
gold:
read_slang -DSYNTHESIS -G N_ENGINES=3 -G N_ALGO=4 gold/rtl/zvj_topo_pkg.sv gold/rtl/zvj_topo_check.sv --top zvj_topo_check
prep -top zvj_topo_check

gate:
read_slang -DSYNTHESIS -G N_ENGINES=3 -G N_ALGO=4 rtl/zvj_topo_pkg.sv rtl/zvj_topo_check.sv --top zvj_topo_check
prep -top zvj_topo_check
