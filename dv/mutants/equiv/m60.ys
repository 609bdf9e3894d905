# step_phase_r is left unmatched, because its reset value is the mutant.
# Every reader is gated by step_valid_r, which the same reset clears, so the
# readers are proved equal one cycle back. The sorter is the jet list of the
# 16 x 24 build.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 -G N_IN=5 -G K=12 -G KEY_W=29 -G OBJ_W=30 -G LATENCY=19 gold/rtl/zvj_pkg.sv gold/rtl/zvj_sort_net.sv gold/rtl/zvj_sort_rank.sv gold/rtl/zvj_sort_merge.sv gold/rtl/zvj_sort_topk.sv --top zvj_sort_topk
prep -top zvj_sort_topk

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 -G N_IN=5 -G K=12 -G KEY_W=29 -G OBJ_W=30 -G LATENCY=19 rtl/zvj_pkg.sv rtl/zvj_sort_net.sv rtl/zvj_sort_rank.sv rtl/zvj_sort_merge.sv rtl/zvj_sort_topk.sv --top zvj_sort_topk
prep -top zvj_sort_topk

equiv:
async2sync
dffunmap
rename -hide gold/w:step_phase_r gate/w:step_phase_r
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
