# Every merge of the sorter keeps as many entries as each input list holds
# (8 for clusters, 12 for jets), so an entry of i_b never lands behind all of
# i_a and the mutated branch is never built.
gold:
read_slang -G N_A=8 -G N_B=8 -G N_OUT=8 gold/rtl/zvj_sort_merge.sv --top zvj_sort_merge
prep -top zvj_sort_merge

gate:
read_slang -G N_A=8 -G N_B=8 -G N_OUT=8 rtl/zvj_sort_merge.sv --top zvj_sort_merge
prep -top zvj_sort_merge
