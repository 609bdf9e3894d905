// Concurrent form of the topo_formal checks, for the Verilator run.

module topo_sva #(
    parameter int DELAY    = 32,
    parameter int OPEN_GAP = 11,
    parameter int SET_W    = 8
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             open_now,
    input logic             refused_now,
    input logic             stray_now,
    input logic             take_r,
    input logic             o_dec_valid,
    input logic [SET_W-1:0] active,
    input logic [SET_W-1:0] commit_set,
    input logic             apb_legal,
    input logic             decided_ok,
    input logic             opened_ok,
    input logic             header_ok,
    input logic             unshifted_ok,
    input logic             active_ok,
    input logic             active_held_ok,
    input logic             lock_ok,
    input logic             shadow_ok,
    input logic             receiver_ok,
    input logic             queue_ok,
    input logic             clean_receiver_ok,
    input logic             clean_queue_ok
);

  // STIMULUS
  m_apb_legal :
  assume property (@(posedge i_clk) apb_legal);

  // DECISIONS
  a_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decided_ok);
  a_decided_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_now |-> ##DELAY o_dec_valid);
  a_opened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) opened_ok);
  a_opened_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |-> $past(open_now, DELAY));
  a_spaced_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid |=> !o_dec_valid [* OPEN_GAP - 1]);
  a_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_ok);

  // REFUSED AND STRAY BEATS
  a_refused_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused_now |-> ##DELAY !o_dec_valid);
  a_stray_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stray_now |-> ##DELAY !o_dec_valid);
  a_unshifted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unshifted_ok);

  // COMMIT
  a_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_ok);
  a_active_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_held_ok);
  a_active_held_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_r |=> $stable(active));
  a_active_taken_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r |=> active == $past(commit_set));
  a_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_ok);

  // INDUCTION INVARIANTS
  a_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_ok);
  a_receiver :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) receiver_ok);
  a_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);
  a_clean_receiver :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_receiver_ok);
  a_clean_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_queue_ok);

endmodule

bind topo_formal topo_sva #(
    .DELAY   (DELAY),
    .OPEN_GAP(OPEN_GAP),
    .SET_W   ($bits(active_ref))
) u_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .open_now         (open_now),
    .refused_now      (refused_now),
    .stray_now        (stray_now),
    .take_r           (take_r),
    .o_dec_valid      (o_dec_valid),
    .active           (u_dut.active),
    .commit_set       (commit_ref),
    .apb_legal        (apb_legal),
    .decided_ok       (decided_ok),
    .opened_ok        (opened_ok),
    .header_ok        (header_ok),
    .unshifted_ok     (unshifted_ok),
    .active_ok        (active_ok),
    .active_held_ok   (active_held_ok),
    .lock_ok          (lock_ok),
    .shadow_ok        (shadow_ok),
    .receiver_ok      (receiver_ok),
    .queue_ok         (queue_ok),
    .clean_receiver_ok(clean_receiver_ok),
    .clean_queue_ok   (clean_queue_ok)
);
