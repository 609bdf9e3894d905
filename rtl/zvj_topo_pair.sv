// Pair engine, the Delta-eta, Delta-phi, Delta-R squared and mass code of two objects.

module zvj_topo_pair
  import zvj_topo_pkg::*, zvj_topo_tables::*;
(
    input  logic              i_clk,
    input  logic  [ ET_W-1:0] i_et_a,
    input  logic  [ETA_W-1:0] i_eta_a,
    input  logic  [PHI_W-1:0] i_phi_a,
    input  logic  [ ET_W-1:0] i_et_b,
    input  logic  [ETA_W-1:0] i_eta_b,
    input  logic  [PHI_W-1:0] i_phi_b,
    output pair_t             o_pair
);

  // WIDTHS
  localparam int HALF_ET_W = ET_W / 2;
  localparam int PART_W = ET_W + HALF_ET_W;  // ET times half an ET
  localparam int PROD_W = 2 * ET_W;
  localparam int POS_W = $clog2(PROD_W);
  localparam int DIFF_PAD = PROD_W - DIFF_W;  // D is normalized left-aligned in PROD_W bits
  localparam int HALF_MANT_W = MANT_W / 2;
  localparam int MANT_PART_W = MANT_W + HALF_MANT_W;
  localparam int R_TOP_W = MASS_FRAC_W + 2;  // R[31:20]
  localparam int R_TOP_LOW = MANT_PART_W - R_TOP_W;
  localparam int EXP_W = MASS_W - MASS_FRAC_W;
  localparam int SQUARE_W = 2 * DETA_W;
  localparam logic [PHI_W-1:0] PHI_TURN = PHI_W'(N_PHI);
  localparam logic [PHI_W-1:0] PHI_HALF_TURN = PHI_W'(N_PHI / 2);
  localparam logic [EXP_W-1:0] EXP_PAD = EXP_W'(DIFF_PAD);

  // Leading one by halving the window five times, so the depth grows with
  // the log of the width. A zero value gives position 0.
  function automatic logic [POS_W-1:0] leading_one(logic [PROD_W-1:0] value);
    logic [PROD_W-1:0] window;
    logic [PROD_W-1:0] upper;
    logic [PROD_W-1:0] lower;
    logic [ POS_W-1:0] position;
    window = value;
    for (int level = POS_W - 1; level >= 0; level--) begin
      upper = window >> (1 << level);
      lower = window & ({PROD_W{1'b1}} >> (PROD_W - (1 << level)));
      position[level] = |upper;
      window = position[level] ? upper : lower;
    end
    return position;
  endfunction

  // STAGE 1, INDEX DIFFERENCES AND PARTIAL PRODUCTS OF P
  logic [DETA_W-1:0] deta;
  logic [ PHI_W-1:0] phi_distance;
  logic [ PHI_W-1:0] phi_wrapped;
  logic [DPHI_W-1:0] dphi;
  logic [DETA_W-1:0] deta_r       [PAIR_LAT-1];
  logic [DPHI_W-1:0] dphi_r       [PAIR_LAT-1];
  logic [PART_W-1:0] p_low_s1_r;
  logic [PART_W-1:0] p_high_s1_r;

  assign deta         = (i_eta_a >= i_eta_b) ? i_eta_a - i_eta_b : i_eta_b - i_eta_a;
  assign phi_distance = (i_phi_a >= i_phi_b) ? i_phi_a - i_phi_b : i_phi_b - i_phi_a;
  assign phi_wrapped  = PHI_TURN - phi_distance;
  assign dphi         = DPHI_W'((phi_distance > PHI_HALF_TURN) ? phi_wrapped : phi_distance);

  always_ff @(posedge i_clk) begin
    deta_r[0]   <= deta;
    dphi_r[0]   <= dphi;
    p_low_s1_r  <= PART_W'(i_et_a) * PART_W'(i_et_b[HALF_ET_W-1:0]);
    p_high_s1_r <= PART_W'(i_et_a) * PART_W'(i_et_b[ET_W-1:HALF_ET_W]);
  end

  // INDEX DELAY
  always_ff @(posedge i_clk) begin
    for (int stage = 1; stage < PAIR_LAT - 1; stage++) begin
      deta_r[stage] <= deta_r[stage-1];
      dphi_r[stage] <= dphi_r[stage-1];
    end
  end

  // STAGE 2, P AND TABLE READS
  logic [PROD_W-1:0] product;
  logic [PROD_W-1:0] product_s2_r;
  logic [COSH_W-1:0] cosh_s2_r;
  logic signed [COS_W-1:0] cos_s2_r;

  assign product[HALF_ET_W-1:0] = p_low_s1_r[HALF_ET_W-1:0];
  assign product[PROD_W-1:HALF_ET_W] = p_high_s1_r + PART_W'(p_low_s1_r[PART_W-1:HALF_ET_W]);

  always_ff @(posedge i_clk) begin
    product_s2_r <= product;
    cosh_s2_r    <= COSH[deta_r[0]];
    cos_s2_r     <= COS[dphi_r[0]];
  end

  // STAGE 3, D AND LEADING ONE OF P
  // D is zero only at DETA = DPHI = 0, where both entries are exactly 2^18.
  logic [DIFF_W-1:0] diff;
  logic [PROD_W-1:0] product_s3_r;
  logic [ POS_W-1:0] p_s3_r;
  logic              p_nonzero_s3_r;
  logic [DIFF_W-1:0] diff_s3_r;

  assign diff = cosh_s2_r - {{(DIFF_W - COS_W) {cos_s2_r[COS_W-1]}}, cos_s2_r};

  always_ff @(posedge i_clk) begin
    product_s3_r   <= product_s2_r;
    p_s3_r         <= leading_one(product_s2_r);
    p_nonzero_s3_r <= |product_s2_r;
    diff_s3_r      <= diff;
  end

  // STAGE 4, NORMALIZED P AND LEADING ONE OF D
  logic [MANT_W-1:0] mp_s4_r;
  logic [ POS_W-1:0] p_s4_r;
  logic              p_nonzero_s4_r;
  logic [DIFF_W-1:0] diff_s4_r;
  logic [ POS_W-1:0] q_padded_s4_r;
  logic              d_nonzero_s4_r;

  always_ff @(posedge i_clk) begin
    mp_s4_r        <= MANT_W'((product_s3_r << ~p_s3_r) >> (PROD_W - MANT_W));
    p_s4_r         <= p_s3_r;
    p_nonzero_s4_r <= p_nonzero_s3_r;
    diff_s4_r      <= diff_s3_r;
    q_padded_s4_r  <= leading_one({diff_s3_r, DIFF_PAD'(0)});
    d_nonzero_s4_r <= |diff_s3_r;
  end

  // STAGE 5, NORMALIZED D AND EXPONENT
  // The leading one of D is found with D left-aligned in PROD_W bits, so
  // the exponent sum takes the pad back out.
  logic [MANT_W-1:0] mp_s5_r;
  logic [MANT_W-1:0] md_s5_r;
  logic [ EXP_W-1:0] exponent_s5_r;
  logic              zero_s5_r;

  always_ff @(posedge i_clk) begin
    mp_s5_r       <= mp_s4_r;
    md_s5_r       <= MANT_W'(({diff_s4_r, DIFF_PAD'(0)} << ~q_padded_s4_r) >> (PROD_W - MANT_W));
    exponent_s5_r <= EXP_W'(p_s4_r) + EXP_W'(q_padded_s4_r) - EXP_PAD;
    zero_s5_r     <= !p_nonzero_s4_r || !d_nonzero_s4_r;
  end

  // STAGE 6, PARTIAL PRODUCTS OF R
  // R[7:0] cannot carry into the bits kept, so the low partial product
  // drops its low half here.
  logic [MANT_PART_W-1:0] r_low;
  logic [     MANT_W-1:0] r_low_s6_r;
  logic [MANT_PART_W-1:0] r_high_s6_r;
  logic [      EXP_W-1:0] exponent_s6_r;
  logic                   zero_s6_r;

  assign r_low = MANT_PART_W'(mp_s5_r) * MANT_PART_W'(md_s5_r[HALF_MANT_W-1:0]);

  always_ff @(posedge i_clk) begin
    r_low_s6_r    <= MANT_W'(r_low >> HALF_MANT_W);
    r_high_s6_r   <= MANT_PART_W'(mp_s5_r) * MANT_PART_W'(md_s5_r[MANT_W-1:HALF_MANT_W]);
    exponent_s6_r <= exponent_s5_r;
    zero_s6_r     <= zero_s5_r;
  end

  // STAGE 7, R
  logic [MANT_PART_W-1:0] r_upper;
  logic [    R_TOP_W-1:0] r_top_s7_r;
  logic [      EXP_W-1:0] exponent_s7_r;
  logic                   zero_s7_r;

  assign r_upper = r_high_s6_r + MANT_PART_W'(r_low_s6_r);

  always_ff @(posedge i_clk) begin
    r_top_s7_r    <= R_TOP_W'(r_upper >> R_TOP_LOW);
    exponent_s7_r <= exponent_s6_r;
    zero_s7_r     <= zero_s6_r;
  end

  // STAGE 8, MASS CODE AND DELTA-R SQUARED
  logic                    r_bit;
  logic  [MASS_FRAC_W-1:0] fraction;
  logic  [      EXP_W-1:0] mass_exponent;
  logic  [   SQUARE_W-1:0] deta_square;
  logic  [   SQUARE_W-1:0] dphi_square;
  pair_t                   pair_nxt;
  pair_t                   pair_r;

  assign r_bit         = r_top_s7_r[R_TOP_W-1];
  assign fraction      = r_bit ? r_top_s7_r[R_TOP_W-2-:MASS_FRAC_W] : r_top_s7_r[MASS_FRAC_W-1:0];
  assign mass_exponent = exponent_s7_r + EXP_W'(r_bit);
  assign deta_square   = SQUARE_W'(deta_r[PAIR_LAT-2]) * SQUARE_W'(deta_r[PAIR_LAT-2]);
  assign dphi_square   = SQUARE_W'(dphi_r[PAIR_LAT-2]) * SQUARE_W'(dphi_r[PAIR_LAT-2]);

  always_comb begin
    pair_nxt.deta = deta_r[PAIR_LAT-2];
    pair_nxt.dphi = dphi_r[PAIR_LAT-2];
    pair_nxt.dr2  = DR2_W'(deta_square) + DR2_W'(dphi_square);
    pair_nxt.mass = zero_s7_r ? '0 : {mass_exponent, fraction};
  end

  always_ff @(posedge i_clk) pair_r <= pair_nxt;

  assign o_pair = pair_r;

  // ASSERTIONS
  if (COSH_TABLE_W != COSH_W || COSH_TABLE_ENTRIES != COSH_ENTRIES || COS_TABLE_W != COS_W
      || COS_TABLE_ENTRIES != COS_ENTRIES || TABLE_FRAC_BITS != TABLE_FRAC) begin : g_bad_tables
    $error("zvj_topo_tables does not match the table sizes of zvj_topo_pkg");
  end

  if (COSH_ENTRIES != 2 ** DETA_W || COS_ENTRIES != N_PHI / 2 + 1 || 2 ** DPHI_W <= N_PHI / 2
      || DIFF_W != COSH_W || DIFF_W > PROD_W) begin : g_bad_grid
    $error("zvj_topo_pair tables do not cover every DETA and DPHI");
  end

  if (ET_W % 2 != 0 || MANT_W % 2 != 0 || MANT_W > DIFF_W || R_TOP_W > MANT_PART_W
      || 2 ** EXP_W < PROD_W + DIFF_W - 1 || DPHI_W > DETA_W || DR2_W < SQUARE_W + 1) begin : g_bad_widths
    $error("zvj_topo_pair widths do not fit the mass code");
  end

`ifndef SYNTHESIS
  // Every stage is a function of the one before, and no flop is reset, so
  // each property starts from operands at the inputs rather than from a
  // stage register that may not have been written yet.
  localparam logic [DPHI_W-1:0] DPHI_MAX = DPHI_W'(N_PHI / 2);
  localparam logic [EXP_W-1:0] EXP_MIN = EXP_W'(9);  // q of COSH[0] - COS[1]

  logic phi_in_range;
  logic same_position;
  logic both_present;

  assign phi_in_range  = i_phi_a < PHI_TURN && i_phi_b < PHI_TURN;
  assign same_position = i_eta_a == i_eta_b && i_phi_a == i_phi_b;
  assign both_present  = i_et_a != '0 && i_et_b != '0;

  // verilog_format: off
  a_dphi_range : assert property (@(posedge i_clk)
      phi_in_range |-> ##PAIR_LAT o_pair.dphi <= DPHI_MAX);

  a_mp_normal : assert property (@(posedge i_clk)
      both_present |-> ##4 mp_s4_r[MANT_W-1]);

  a_md_normal : assert property (@(posedge i_clk)
      phi_in_range && !same_position |-> ##5 md_s5_r[MANT_W-1]);

  a_r_at_least_2_30 : assert property (@(posedge i_clk)
      both_present && phi_in_range && !same_position |-> ##7 r_top_s7_r[R_TOP_W-1-:2] != '0);

  a_mass_exponent : assert property (@(posedge i_clk)
      phi_in_range |-> ##PAIR_LAT o_pair.mass == '0 || o_pair.mass[MASS_W-1-:EXP_W] >= EXP_MIN);

  a_mass_zero : assert property (@(posedge i_clk)
      !both_present || same_position |-> ##PAIR_LAT o_pair.mass == '0);

  a_mass_not_zero : assert property (@(posedge i_clk)
      both_present && phi_in_range && !same_position |-> ##PAIR_LAT o_pair.mass != '0);
  // verilog_format: on
`endif

endmodule
