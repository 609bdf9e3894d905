// Column info delay line and the event masks of a sliding window.

module zvj_win_info
  import zvj_pkg::*;
#(
    parameter int LAT = 12,  // last stage, cycles after i_col_info
    parameter int WIN_COLS = 9,
    parameter int CENTRE_LAT = 7  // stage of the centre column while the masks are in use
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  col_info_t                i_col_info,
    output col_info_t [       LAT:1] o_info,      // i_col_info delayed by the index
    output logic      [WIN_COLS-1:0] o_col_mask   // by age, registered
);

  localparam int STRIP_LAT = CENTRE_LAT - WIN_COLS / 2;  // stage of window age 0

  // COLUMN INFO
  col_info_t [LAT:1] info_pipe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_pipe <= '0;
    end else begin
      info_pipe[1] <= i_col_info;
      for (int k = 2; k <= LAT; k++) begin
        info_pipe[k] <= info_pipe[k-1];
      end
    end
  end

  assign o_info = info_pipe;

  // EVENT MASKS
  // A window column is used only when it is valid and carries the centre's
  // tag. The masks are registered the cycle before the window needs them.
  logic [WIN_COLS-1:0] col_mask_nxt, col_mask_r;

  always_comb begin
    for (int age = 0; age < WIN_COLS; age++) begin
      col_mask_nxt[age] = info_pipe[STRIP_LAT-1+age].valid
                        && (info_pipe[STRIP_LAT-1+age].tag == info_pipe[CENTRE_LAT-1].tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_mask_r <= '0;
    end else begin
      col_mask_r <= col_mask_nxt;
    end
  end

  assign o_col_mask = col_mask_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (STRIP_LAT >= 2 && STRIP_LAT + WIN_COLS - 1 <= LAT)
    else $fatal(1, "window does not fit the info pipe");
  end

  // Input info delayed by exactly LAT, and cycles since reset so the
  // timing checks never look at a cycle inside reset.
  col_info_t [LAT:1] expect_info;
  int                settled;

  always_ff @(posedge i_clk) begin
    expect_info[1] <= i_col_info;
    for (int k = 2; k <= LAT; k++) begin
      expect_info[k] <= expect_info[k-1];
    end
    if (!i_rst_n) begin
      settled <= 0;
    end else if (settled < LAT) begin
      settled <= settled + 1;
    end
  end

  a_info_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (settled == LAT) |-> (o_info[LAT] == expect_info[LAT]));

  a_quiet_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (settled < LAT) |-> !o_info[LAT].valid);

  for (genvar age = 0; age < WIN_COLS; age++) begin : g_mask_check
    a_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (settled == LAT) |-> o_col_mask[age] == (expect_info[STRIP_LAT+age].valid
        && expect_info[STRIP_LAT+age].tag == expect_info[CENTRE_LAT].tag));
  end
`endif

endmodule
