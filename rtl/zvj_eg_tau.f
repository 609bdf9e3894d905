rtl/zvj_pkg.sv
rtl/zvj_win_info.sv
rtl/zvj_eg_tau_strip.sv
rtl/zvj_eg_tau_window.sv
rtl/zvj_iso_table.sv
rtl/zvj_eg_tau_iso.sv
rtl/zvj_eg_tau.sv
