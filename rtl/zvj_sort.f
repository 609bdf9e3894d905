rtl/zvj_pkg.sv
rtl/zvj_sort_net.sv
rtl/zvj_sort_rank.sv
rtl/zvj_sort_merge.sv
rtl/zvj_sort_topk.sv
rtl/zvj_sort.sv
