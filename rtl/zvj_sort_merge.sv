// Select half of a list merge, placing every entry by its rank.

module zvj_sort_merge #(
    parameter int N_A = 4,
    parameter int N_B = 4,
    parameter int N_OUT = 4,
    parameter int ELEM_W = 8
) (
    input  logic [  N_A-1:0][ELEM_W-1:0] i_a,
    input  logic [  N_B-1:0][ELEM_W-1:0] i_b,
    input  logic [  N_A-1:0][   N_B-1:0] i_b_ahead,
    output logic [N_OUT-1:0][ELEM_W-1:0] o_list
);

  // An entry lands at its own index plus the number of entries of the other
  // list ahead of it. Both lists are sorted, so each row and column of
  // i_b_ahead is a thermometer code and two neighbouring bits give that
  // number. Ties go to i_a, every output has exactly one taker, and an AND-OR
  // replaces the multiplexer.

  logic [N_OUT-1:0][N_A-1:0] take_a;
  logic [N_OUT-1:0][N_B-1:0] take_b;

  // PLACEMENT
  for (genvar i = 0; i < N_OUT; i++) begin : g_out
    for (genvar j = 0; j < N_A; j++) begin : g_a
      if (j <= i && i - j <= N_B) begin : g_reach
        localparam int AHEAD = i - j;
        logic enough;
        logic not_more;

        if (AHEAD == 0) begin : g_first
          assign enough = 1'b1;
        end else begin : g_later
          assign enough = i_b_ahead[j][AHEAD-1];
        end

        if (AHEAD == N_B) begin : g_all
          assign not_more = 1'b1;
        end else begin : g_some
          assign not_more = !i_b_ahead[j][AHEAD];
        end

        assign take_a[i][j] = enough & not_more;
      end else begin : g_out_of_reach
        assign take_a[i][j] = 1'b0;
      end
    end

    for (genvar k = 0; k < N_B; k++) begin : g_b
      if (k <= i && i - k <= N_A) begin : g_reach
        localparam int AHEAD = i - k;
        logic enough;
        logic not_more;

        if (AHEAD == 0) begin : g_first
          assign enough = 1'b1;
        end else begin : g_later
          assign enough = !i_b_ahead[AHEAD-1][k];
        end

        if (AHEAD == N_A) begin : g_all
          assign not_more = 1'b1;
        end else begin : g_some
          assign not_more = i_b_ahead[AHEAD][k];
        end

        assign take_b[i][k] = enough & not_more;
      end else begin : g_out_of_reach
        assign take_b[i][k] = 1'b0;
      end
    end
  end

  // SELECT
  always_comb begin
    o_list = '0;
    for (int i = 0; i < N_OUT; i++) begin
      for (int j = 0; j < N_A; j++) begin
        o_list[i] |= i_a[j] & {ELEM_W{take_a[i][j]}};
      end
      for (int k = 0; k < N_B; k++) begin
        o_list[i] |= i_b[k] & {ELEM_W{take_b[i][k]}};
      end
    end
  end

endmodule
