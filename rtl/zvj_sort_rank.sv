// Pairwise order of two sorted lists, the compare half of a list merge.

module zvj_sort_rank #(
    parameter int N_A   = 4,
    parameter int N_B   = 4,
    parameter int CMP_W = 8
) (
    input  logic [N_A-1:0][CMP_W-1:0] i_a,
    input  logic [N_B-1:0][CMP_W-1:0] i_b,
    output logic [N_A-1:0][  N_B-1:0] o_b_ahead  // i_b[k] strictly above i_a[j]
);

  for (genvar j = 0; j < N_A; j++) begin : g_a
    for (genvar k = 0; k < N_B; k++) begin : g_b
      assign o_b_ahead[j][k] = i_b[k] > i_a[j];
    end
  end

endmodule
