# Without its reset a lane count holds a stale value for at most two cycles
# after reset, while enable_r3 keeps every frame closed. The two counts and
# the BX reference taken from the header count are left unmatched, and
# their readers are proved equal up to five cycles back.
gold:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 gold/rtl/zvj_pkg.sv gold/rtl/zvj_crc16.sv gold/rtl/zvj_fifo.sv gold/rtl/zvj_evq.sv gold/rtl/zvj_lane_count.sv gold/rtl/zvj_link_rx.sv --top zvj_link_rx
prep -top zvj_link_rx

gate:
read_slang -DZVJ_N_ETA=16 -DZVJ_N_PHI=24 rtl/zvj_pkg.sv rtl/zvj_crc16.sv rtl/zvj_fifo.sv rtl/zvj_evq.sv rtl/zvj_lane_count.sv rtl/zvj_link_rx.sv --top zvj_link_rx
prep -top zvj_link_rx

equiv:
async2sync
dffunmap
rename -hide gold/w:u_header_count.* gold/w:u_enable_count.* gold/w:header_count gold/w:enable_count
rename -hide gold/w:reference_nxt gold/w:reference_r
rename -hide gate/w:u_header_count.* gate/w:u_enable_count.* gate/w:header_count gate/w:enable_count
rename -hide gate/w:reference_nxt gate/w:reference_r
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_simple -seq 5
equiv_induct -seq 3
equiv_status -assert
