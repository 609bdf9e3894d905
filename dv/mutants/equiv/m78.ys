# write_en already carries i_rst_n, so in a reset cycle the write flags load
# 0 with or without their reset branch.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 gold/rtl/zvj_pkg.sv gold/rtl/zvj_regs_read.sv gold/rtl/zvj_regs.sv --top zvj_regs
prep -top zvj_regs

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 rtl/zvj_pkg.sv rtl/zvj_regs_read.sv rtl/zvj_regs.sv --top zvj_regs
prep -top zvj_regs
