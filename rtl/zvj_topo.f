rtl/zvj_topo_pkg.sv
rtl/zvj_topo_tables.sv
rtl/zvj_topo_pair.sv
rtl/zvj_topo_slice.sv
rtl/zvj_topo_rx.sv
rtl/zvj_topo_regs_read.sv
rtl/zvj_topo_regs.sv
rtl/zvj_topo_qual.sv
rtl/zvj_topo_sched.sv
rtl/zvj_topo_check.sv
rtl/zvj_topo_out.sv
rtl/zvj_topo.sv
