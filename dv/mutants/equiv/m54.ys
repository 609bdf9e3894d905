# zvj_readout registers beat_first_r as i_frame_valid && i_frame_first in the
# cycle that loads beat_valid_r, so the dropped valid term is implied one
# cycle back. The readout runs at the size of its formal proofs, where the
# rings are small enough to map to flip-flops.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 -G SLOTS=4 -G EVENTS=2 -G EXPIRY=44 -G REFUSED=2 gold/rtl/zvj_pkg.sv gold/rtl/zvj_fifo.sv gold/rtl/zvj_ram_sp.sv gold/rtl/zvj_readout_match.sv gold/rtl/zvj_readout_stream.sv gold/rtl/zvj_readout.sv --top zvj_readout
prep -top zvj_readout
memory_map

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 -G SLOTS=4 -G EVENTS=2 -G EXPIRY=44 -G REFUSED=2 rtl/zvj_pkg.sv rtl/zvj_fifo.sv rtl/zvj_ram_sp.sv rtl/zvj_readout_match.sv rtl/zvj_readout_stream.sv rtl/zvj_readout.sv --top zvj_readout
prep -top zvj_readout
memory_map
