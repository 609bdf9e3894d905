// Column line buffer, 3 x 3 clusters, 7 x 7 isolation and e/gamma and tau seeds.

module zvj_eg_tau_window
  import zvj_pkg::*;
#(
    // The grid parameter shadows the package name on purpose, as in every unit.
    /* verilator lint_off VARHIDDEN */
    parameter int N_PHI = zvj_pkg::N_PHI,
    /* verilator lint_on VARHIDDEN */
    parameter int EM_W = 9,
    parameter int EM3_W = EM_W + 2,
    parameter int ET3_W = TET_W + 2,
    parameter int ET7_W = TET_W + 3,
    parameter int NSAT3_W = 2,
    parameter int NSAT7_W = 3,
    parameter int CORE_ET_W = TET_W + 4,
    parameter int CORE_NSAT_W = 4,
    parameter int WIN_COLS = 7
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic [   N_PHI-1:0][      EM3_W-1:0] i_em3,
    input  logic [   N_PHI-1:0][      ET3_W-1:0] i_et3,
    input  logic [   N_PHI-1:0][    NSAT3_W-1:0] i_nsat3,
    input  logic [   N_PHI-1:0][       EM_W-1:0] i_em_max3,
    input  logic [   N_PHI-1:0][      TET_W-1:0] i_et_max3,
    input  logic [   N_PHI-1:0][      ET7_W-1:0] i_et7,
    input  logic [   N_PHI-1:0][    NSAT7_W-1:0] i_nsat7,
    input  logic [   N_PHI-1:0][       EM_W-1:0] i_em,
    input  logic [   N_PHI-1:0][      TET_W-1:0] i_et,
    input  logic [   N_PHI-1:0][            1:0] i_fg,
    input  logic [WIN_COLS-1:0]                  i_col_mask,       // by age, centre at CENTRE
    input  logic [    EM_W-1:0]                  i_eg_threshold,
    input  logic [   TET_W-1:0]                  i_tau_threshold,
    output logic [   N_PHI-1:0]                  o_eg_valid,
    output logic [   N_PHI-1:0][   CLU_ET_W-1:0] o_eg_et,
    output logic [   N_PHI-1:0][      ISO_W-1:0] o_eg_iso,
    output logic [   N_PHI-1:0]                  o_tau_valid,
    output logic [   N_PHI-1:0][   CLU_ET_W-1:0] o_tau_et,
    output logic [   N_PHI-1:0][  CORE_ET_W-1:0] o_tau_core_et,
    output logic [   N_PHI-1:0][CORE_NSAT_W-1:0] o_tau_core_nsat,
    output logic [   N_PHI-1:0][            1:0] o_fg
);

  localparam int CENTRE = WIN_COLS / 2;
  localparam int LEFT = CENTRE + 1;  // column before the centre in eta
  localparam int RIGHT = CENTRE - 1;  // column after the centre in eta
  localparam int EM9_W = EM3_W + 2;
  localparam int SIDE_ET_W = ET7_W + 2;
  localparam int SIDE_NSAT_W = NSAT7_W + 2;
  localparam int RING_ET_W = TET_W + 6;
  localparam int RING_NSAT_W = 6;

  typedef logic [EM_W-1:0] em_t;
  typedef logic [TET_W-1:0] et_t;

  // LINE BUFFER
  // Age 0 is the strip output. Entries shift every cycle, valid or not, and
  // the masks pick the ages that belong to the centre's event.
  logic [WIN_COLS-1:1][N_PHI-1:0][ET7_W-1:0] et7_line;
  logic [WIN_COLS-1:1][N_PHI-1:0][NSAT7_W-1:0] nsat7_line;
  logic [LEFT:1][N_PHI-1:0][EM3_W-1:0] em3_line;
  logic [LEFT:1][N_PHI-1:0][ET3_W-1:0] et3_line;
  logic [LEFT:1][N_PHI-1:0][NSAT3_W-1:0] nsat3_line;
  logic [LEFT:1][N_PHI-1:0][EM_W-1:0] em_max3_line;
  logic [LEFT:1][N_PHI-1:0][TET_W-1:0] et_max3_line;
  logic [CENTRE:1][N_PHI-1:0][EM_W-1:0] em_line;
  logic [CENTRE:1][N_PHI-1:0][TET_W-1:0] et_line;
  logic [CENTRE:1][N_PHI-1:0][1:0] fg_line;

  always_ff @(posedge i_clk) begin
    et7_line[1]     <= i_et7;
    nsat7_line[1]   <= i_nsat7;
    em3_line[1]     <= i_em3;
    et3_line[1]     <= i_et3;
    nsat3_line[1]   <= i_nsat3;
    em_max3_line[1] <= i_em_max3;
    et_max3_line[1] <= i_et_max3;
    em_line[1]      <= i_em;
    et_line[1]      <= i_et;
    fg_line[1]      <= i_fg;
    for (int age = 2; age < WIN_COLS; age++) begin
      et7_line[age]   <= et7_line[age-1];
      nsat7_line[age] <= nsat7_line[age-1];
    end
    for (int age = 2; age <= LEFT; age++) begin
      em3_line[age]     <= em3_line[age-1];
      et3_line[age]     <= et3_line[age-1];
      nsat3_line[age]   <= nsat3_line[age-1];
      em_max3_line[age] <= em_max3_line[age-1];
      et_max3_line[age] <= et_max3_line[age-1];
    end
    for (int age = 2; age <= CENTRE; age++) begin
      em_line[age] <= em_line[age-1];
      et_line[age] <= et_line[age-1];
      fg_line[age] <= fg_line[age-1];
    end
  end

  logic [WIN_COLS-1:0][N_PHI-1:0][  ET7_W-1:0] et7_age;
  logic [WIN_COLS-1:0][N_PHI-1:0][NSAT7_W-1:0] nsat7_age;

  always_comb begin
    et7_age[0]   = i_et7;
    nsat7_age[0] = i_nsat7;
    for (int age = 1; age < WIN_COLS; age++) begin
      et7_age[age]   = et7_line[age];
      nsat7_age[age] = nsat7_line[age];
    end
  end

  // CORE SUMS, RING PARTIALS AND SEEDS
  logic [N_PHI-1:0][EM9_W-1:0] em9_nxt, em9_r;
  logic [N_PHI-1:0][CORE_ET_W-1:0] et9_nxt, et9_r;
  logic [N_PHI-1:0][CORE_NSAT_W-1:0] nsat9_nxt, nsat9_r;
  logic [N_PHI-1:0][SIDE_ET_W-1:0] left_et_nxt, left_et_r;
  logic [N_PHI-1:0][SIDE_ET_W-1:0] right_et_nxt, right_et_r;
  logic [N_PHI-1:0][SIDE_NSAT_W-1:0] left_nsat_nxt, left_nsat_r;
  logic [N_PHI-1:0][SIDE_NSAT_W-1:0] right_nsat_nxt, right_nsat_r;
  logic [N_PHI-1:0][ET7_W-1:0] centre_et7_r;
  logic [N_PHI-1:0][NSAT7_W-1:0] centre_nsat7_r;
  logic [N_PHI-1:0][1:0] fg_r;
  logic [N_PHI-1:0] eg_seed_nxt, eg_seed_r;
  logic [N_PHI-1:0] tau_seed_nxt, tau_seed_r;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      logic [SIDE_ET_W-1:0]   left_et   [3];
      logic [SIDE_ET_W-1:0]   right_et  [3];
      logic [SIDE_NSAT_W-1:0] left_nsat [3];
      logic [SIDE_NSAT_W-1:0] right_nsat[3];
      em_t em_centre;
      em_t em_below;
      em_t em_above;
      et_t et_centre;
      et_t et_below;
      et_t et_above;
      logic eg_left_ok;
      logic eg_right_ok;
      logic eg_column_ok;
      logic tau_left_ok;
      logic tau_right_ok;
      logic tau_column_ok;

      // 3 x 3 core, masked columns add nothing
      em9_nxt[p] = EM9_W'(em3_line[CENTRE][p])
                 + (i_col_mask[LEFT] ? EM9_W'(em3_line[LEFT][p]) : '0)
                 + (i_col_mask[RIGHT] ? EM9_W'(em3_line[RIGHT][p]) : '0);
      et9_nxt[p] = CORE_ET_W'(et3_line[CENTRE][p])
                 + (i_col_mask[LEFT] ? CORE_ET_W'(et3_line[LEFT][p]) : '0)
                 + (i_col_mask[RIGHT] ? CORE_ET_W'(et3_line[RIGHT][p]) : '0);
      nsat9_nxt[p] = CORE_NSAT_W'(nsat3_line[CENTRE][p])
                   + (i_col_mask[LEFT] ? CORE_NSAT_W'(nsat3_line[LEFT][p]) : '0)
                   + (i_col_mask[RIGHT] ? CORE_NSAT_W'(nsat3_line[RIGHT][p]) : '0);

      // 7 x 7 sides, three columns each
      for (int k = 0; k < 3; k++) begin
        left_et[k]    = i_col_mask[LEFT+k] ? SIDE_ET_W'(et7_age[LEFT+k][p]) : '0;
        left_nsat[k]  = i_col_mask[LEFT+k] ? SIDE_NSAT_W'(nsat7_age[LEFT+k][p]) : '0;
        right_et[k]   = i_col_mask[k] ? SIDE_ET_W'(et7_age[k][p]) : '0;
        right_nsat[k] = i_col_mask[k] ? SIDE_NSAT_W'(nsat7_age[k][p]) : '0;
      end
      left_et_nxt[p]    = left_et[0] + left_et[1] + left_et[2];
      right_et_nxt[p]   = right_et[0] + right_et[1] + right_et[2];
      left_nsat_nxt[p]  = left_nsat[0] + left_nsat[1] + left_nsat[2];
      right_nsat_nxt[p] = right_nsat[0] + right_nsat[1] + right_nsat[2];

      // Local maxima. The column before the centre is strict and the column
      // after is not. In the centre column phi p-1 is strict except at phi 0,
      // where it wraps to the last phi, which comes after the centre.
      em_centre = em_line[CENTRE][p];
      em_below = em_line[CENTRE][(p+N_PHI-1)%N_PHI];
      em_above = em_line[CENTRE][(p+1)%N_PHI];
      et_centre = et_line[CENTRE][p];
      et_below = et_line[CENTRE][(p+N_PHI-1)%N_PHI];
      et_above = et_line[CENTRE][(p+1)%N_PHI];

      eg_left_ok = !i_col_mask[LEFT] || (em_centre > em_max3_line[LEFT][p]);
      eg_right_ok = !i_col_mask[RIGHT] || (em_centre >= em_max3_line[RIGHT][p]);
      tau_left_ok = !i_col_mask[LEFT] || (et_centre > et_max3_line[LEFT][p]);
      tau_right_ok = !i_col_mask[RIGHT] || (et_centre >= et_max3_line[RIGHT][p]);
      if (p == 0) begin
        eg_column_ok  = (em_centre >= em_below) && (em_centre >= em_above);
        tau_column_ok = (et_centre >= et_below) && (et_centre >= et_above);
      end else if (p == N_PHI - 1) begin
        eg_column_ok  = (em_centre > em_below) && (em_centre > em_above);
        tau_column_ok = (et_centre > et_below) && (et_centre > et_above);
      end else begin
        eg_column_ok  = (em_centre > em_below) && (em_centre >= em_above);
        tau_column_ok = (et_centre > et_below) && (et_centre >= et_above);
      end

      eg_seed_nxt[p] = i_col_mask[CENTRE]
                     && (em_centre >= i_eg_threshold)
                     && eg_left_ok
                     && eg_right_ok
                     && eg_column_ok;
      tau_seed_nxt[p] = i_col_mask[CENTRE]
                      && (et_centre >= i_tau_threshold)
                      && tau_left_ok
                      && tau_right_ok
                      && tau_column_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_seed_r  <= '0;
      tau_seed_r <= '0;
    end else begin
      eg_seed_r  <= eg_seed_nxt;
      tau_seed_r <= tau_seed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    em9_r          <= em9_nxt;
    et9_r          <= et9_nxt;
    nsat9_r        <= nsat9_nxt;
    left_et_r      <= left_et_nxt;
    right_et_r     <= right_et_nxt;
    left_nsat_r    <= left_nsat_nxt;
    right_nsat_r   <= right_nsat_nxt;
    centre_et7_r   <= et7_age[CENTRE];
    centre_nsat7_r <= nsat7_age[CENTRE];
    fg_r           <= fg_line[CENTRE];
  end

  // CLUSTER ET AND 7 x 7 TOTALS
  logic [N_PHI-1:0][RING_ET_W-1:0] ring_et_nxt, ring_et_r;
  logic [N_PHI-1:0][RING_NSAT_W-1:0] ring_nsat_nxt, ring_nsat_r;
  logic [N_PHI-1:0][CLU_ET_W-1:0] eg_et_nxt, eg_et_r;
  logic [N_PHI-1:0][CLU_ET_W-1:0] tau_et_nxt, tau_et_r;
  logic [N_PHI-1:0] eg_found_nxt, eg_found_r;
  logic [N_PHI-1:0] tau_found_nxt, tau_found_r;
  logic [N_PHI-1:0][CORE_ET_W-1:0] et9_d;
  logic [N_PHI-1:0][CORE_NSAT_W-1:0] nsat9_d;
  logic [N_PHI-1:0][1:0] fg_d;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      logic core_sat;
      core_sat = (nsat9_r[p] != '0);
      ring_et_nxt[p] = RING_ET_W'(left_et_r[p]) + RING_ET_W'(centre_et7_r[p])
                     + RING_ET_W'(right_et_r[p]);
      ring_nsat_nxt[p] = RING_NSAT_W'(left_nsat_r[p]) + RING_NSAT_W'(centre_nsat7_r[p])
                       + RING_NSAT_W'(right_nsat_r[p]);

      if (core_sat || (em9_r[p][EM9_W-1:CLU_ET_W] != '0)) begin
        eg_et_nxt[p] = '1;
      end else begin
        eg_et_nxt[p] = em9_r[p][CLU_ET_W-1:0];
      end
      if (core_sat || (et9_r[p][CORE_ET_W-1:CLU_ET_W] != '0)) begin
        tau_et_nxt[p] = '1;
      end else begin
        tau_et_nxt[p] = et9_r[p][CLU_ET_W-1:0];
      end

      eg_found_nxt[p]  = eg_seed_r[p] && (core_sat || (em9_r[p] != '0));
      tau_found_nxt[p] = tau_seed_r[p] && (core_sat || (et9_r[p] != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_found_r  <= '0;
      tau_found_r <= '0;
    end else begin
      eg_found_r  <= eg_found_nxt;
      tau_found_r <= tau_found_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ring_et_r   <= ring_et_nxt;
    ring_nsat_r <= ring_nsat_nxt;
    eg_et_r     <= eg_et_nxt;
    tau_et_r    <= tau_et_nxt;
    et9_d       <= et9_r;
    nsat9_d     <= nsat9_r;
    fg_d        <= fg_r;
  end

  // E/GAMMA ISOLATION
  // The 7 x 7 sum stays below 0xFFFF, so the unsaturated value needs no clamp.
  logic [N_PHI-1:0][ISO_W-1:0] eg_iso_nxt;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      if (ring_nsat_r[p] > RING_NSAT_W'(nsat9_d[p])) begin
        eg_iso_nxt[p] = '1;
      end else begin
        eg_iso_nxt[p] = ring_et_r[p] - RING_ET_W'(et9_d[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eg_valid  <= '0;
      o_tau_valid <= '0;
    end else begin
      o_eg_valid  <= eg_found_r;
      o_tau_valid <= tau_found_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eg_et         <= eg_et_r;
    o_eg_iso        <= eg_iso_nxt;
    o_tau_et        <= tau_et_r;
    o_tau_core_et   <= et9_d;
    o_tau_core_nsat <= nsat9_d;
    o_fg            <= fg_d;
  end

  // ASSERTIONS
  initial begin
    assert (WIN_COLS == 7)
    else $fatal(1, "side sums are written for three columns a side");
    assert (RING_ET_W <= ISO_W)
    else $fatal(1, "7 x 7 sum wider than the isolation field");
  end

endmodule
