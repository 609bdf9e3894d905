rtl/zvj_pkg.sv
rtl/zvj_fifo.sv
rtl/zvj_ram_sp.sv
rtl/zvj_readout_match.sv
rtl/zvj_readout_stream.sv
rtl/zvj_readout.sv
