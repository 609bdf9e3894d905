gold:
read_slang -G N_A=12 -G N_B=12 -G N_OUT=12 gold/rtl/zvj_sort_merge.sv --top zvj_sort_merge
prep -top zvj_sort_merge

gate:
read_slang -G N_A=12 -G N_B=12 -G N_OUT=12 rtl/zvj_sort_merge.sv --top zvj_sort_merge
prep -top zvj_sort_merge
