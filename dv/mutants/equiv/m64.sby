# Miter of zvj_sort_topk and its mutant inside the input contract of the
# sort_topk formal proofs, where keys are unique within an event as the
# design notes require (section "Tie order"). Only zero entries can then
# tie, and their order does not change a list. The cover task shows that the
# contract still lets both sides load a third event.
[tasks]
n3k2 small
n4k3
cover small

[options]
n3k2: mode prove
n3k2: depth 14
n4k3: mode prove
n4k3: depth 14
cover: mode cover
cover: depth 22

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DFORMAL -DSYNTHESIS -G N_IN=3 -G K=2 -G KEY_W=4 -G PAY_W=2 -G LATENCY=9 --top sort_topk_side gold/zvj_pkg.sv gold/zvj_sort_rank.sv gold/zvj_sort_merge.sv gold/zvj_sort_net.sv gold/zvj_sort_topk.sv gold/sort_topk_formal.sv gold/sort_topk_side.sv
n4k3: read_slang -DFORMAL -DSYNTHESIS -G N_IN=4 -G K=3 -G KEY_W=4 -G PAY_W=1 -G LATENCY=9 --top sort_topk_side gold/zvj_pkg.sv gold/zvj_sort_rank.sv gold/zvj_sort_merge.sv gold/zvj_sort_net.sv gold/zvj_sort_topk.sv gold/sort_topk_formal.sv gold/sort_topk_side.sv
prep -top sort_topk_side
flatten
~cover: chformal -cover -remove
rename -top gold
design -stash gold
small: read_slang -DFORMAL -DSYNTHESIS -G N_IN=3 -G K=2 -G KEY_W=4 -G PAY_W=2 -G LATENCY=9 --top sort_topk_side gate/zvj_pkg.sv gate/zvj_sort_rank.sv gate/zvj_sort_merge.sv gate/zvj_sort_net.sv gate/zvj_sort_topk.sv gate/sort_topk_formal.sv gate/sort_topk_side.sv
n4k3: read_slang -DFORMAL -DSYNTHESIS -G N_IN=4 -G K=3 -G KEY_W=4 -G PAY_W=1 -G LATENCY=9 --top sort_topk_side gate/zvj_pkg.sv gate/zvj_sort_rank.sv gate/zvj_sort_merge.sv gate/zvj_sort_net.sv gate/zvj_sort_topk.sv gate/sort_topk_formal.sv gate/sort_topk_side.sv
prep -top sort_topk_side
flatten
~cover: chformal -cover -remove
rename -top gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
gold/zvj_pkg.sv gold/rtl/zvj_pkg.sv
gold/zvj_sort_rank.sv gold/rtl/zvj_sort_rank.sv
gold/zvj_sort_merge.sv gold/rtl/zvj_sort_merge.sv
gold/zvj_sort_net.sv gold/rtl/zvj_sort_net.sv
gold/zvj_sort_topk.sv gold/rtl/zvj_sort_topk.sv
gold/sort_topk_formal.sv gold/dv/formal/sort_topk_formal.sv
gold/sort_topk_side.sv gold/dv/mutants/equiv/sort_topk_side.sv
gate/zvj_pkg.sv rtl/zvj_pkg.sv
gate/zvj_sort_rank.sv rtl/zvj_sort_rank.sv
gate/zvj_sort_merge.sv rtl/zvj_sort_merge.sv
gate/zvj_sort_net.sv rtl/zvj_sort_net.sv
gate/zvj_sort_topk.sv rtl/zvj_sort_topk.sv
gate/sort_topk_formal.sv dv/formal/sort_topk_formal.sv
gate/sort_topk_side.sv dv/mutants/equiv/sort_topk_side.sv
