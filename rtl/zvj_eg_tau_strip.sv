// Three- and seven-tower phi strips of one column for the e/gamma and tau windows.

module zvj_eg_tau_strip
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
    parameter int NSAT7_W = 3
) (
    input  logic                            i_clk,
    input  tower_t [N_PHI-1:0]              i_col_tower,
    output logic   [N_PHI-1:0][  EM3_W-1:0] o_em3,
    output logic   [N_PHI-1:0][  ET3_W-1:0] o_et3,
    output logic   [N_PHI-1:0][NSAT3_W-1:0] o_nsat3,
    output logic   [N_PHI-1:0][   EM_W-1:0] o_em_max3,
    output logic   [N_PHI-1:0][  TET_W-1:0] o_et_max3,
    output logic   [N_PHI-1:0][  ET7_W-1:0] o_et7,
    output logic   [N_PHI-1:0][NSAT7_W-1:0] o_nsat7,
    output logic   [N_PHI-1:0][   EM_W-1:0] o_em,
    output logic   [N_PHI-1:0][  TET_W-1:0] o_et,
    output logic   [N_PHI-1:0][        1:0] o_fg          // bit 0 EM, bit 1 hadronic
);

  typedef logic [EM_W-1:0] em_t;
  typedef logic [TET_W-1:0] et_t;

  function automatic int wrap(input int p);
    return (p + N_PHI) % N_PHI;
  endfunction

  // INPUT REGISTER
  em_t  [N_PHI-1:0]      em_r;
  et_t  [N_PHI-1:0]      et_r;
  logic [N_PHI-1:0]      sat_r;
  logic [N_PHI-1:0][1:0] fg_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      em_r[p]  <= i_col_tower[p].em;
      et_r[p]  <= i_col_tower[p].et;
      sat_r[p] <= i_col_tower[p].sat;
      fg_r[p]  <= i_col_tower[p].fg[1:0];
    end
  end

  // TRIPLES AND PAIR MAXIMA
  logic [N_PHI-1:0][EM3_W-1:0] em3_nxt, em3_r;
  logic [N_PHI-1:0][ET3_W-1:0] et3_nxt, et3_r;
  logic [N_PHI-1:0][NSAT3_W-1:0] nsat3_nxt, nsat3_r;
  em_t [N_PHI-1:0] em_pair_nxt, em_pair_r;
  et_t [N_PHI-1:0] et_pair_nxt, et_pair_r;
  em_t  [N_PHI-1:0]      em_d;
  et_t  [N_PHI-1:0]      et_d;
  logic [N_PHI-1:0]      sat_d;
  logic [N_PHI-1:0][1:0] fg_d;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      int lo;
      int hi;
      lo = wrap(p - 1);
      hi = wrap(p + 1);
      em3_nxt[p] = EM3_W'(em_r[lo]) + EM3_W'(em_r[p]) + EM3_W'(em_r[hi]);
      et3_nxt[p] = ET3_W'(et_r[lo]) + ET3_W'(et_r[p]) + ET3_W'(et_r[hi]);
      nsat3_nxt[p] = NSAT3_W'(sat_r[lo]) + NSAT3_W'(sat_r[p]) + NSAT3_W'(sat_r[hi]);
      em_pair_nxt[p] = (em_r[lo] > em_r[p]) ? em_r[lo] : em_r[p];
      et_pair_nxt[p] = (et_r[lo] > et_r[p]) ? et_r[lo] : et_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    em3_r     <= em3_nxt;
    et3_r     <= et3_nxt;
    nsat3_r   <= nsat3_nxt;
    em_pair_r <= em_pair_nxt;
    et_pair_r <= et_pair_nxt;
    em_d      <= em_r;
    et_d      <= et_r;
    sat_d     <= sat_r;
    fg_d      <= fg_r;
  end

  // STRIPS
  logic [N_PHI-1:0][ET7_W-1:0] et7_nxt;
  logic [N_PHI-1:0][NSAT7_W-1:0] nsat7_nxt;
  em_t [N_PHI-1:0] em_max3_nxt;
  et_t [N_PHI-1:0] et_max3_nxt;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      int lo;
      int hi;
      int next;
      lo = wrap(p - 2);
      hi = wrap(p + 2);
      next = wrap(p + 1);
      et7_nxt[p] = ET7_W'(et3_r[lo]) + ET7_W'(et_d[p]) + ET7_W'(et3_r[hi]);
      nsat7_nxt[p] = NSAT7_W'(nsat3_r[lo]) + NSAT7_W'(sat_d[p]) + NSAT7_W'(nsat3_r[hi]);
      em_max3_nxt[p] = (em_d[next] > em_pair_r[p]) ? em_d[next] : em_pair_r[p];
      et_max3_nxt[p] = (et_d[next] > et_pair_r[p]) ? et_d[next] : et_pair_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    o_em3     <= em3_r;
    o_et3     <= et3_r;
    o_nsat3   <= nsat3_r;
    o_em_max3 <= em_max3_nxt;
    o_et_max3 <= et_max3_nxt;
    o_et7     <= et7_nxt;
    o_nsat7   <= nsat7_nxt;
    o_em      <= em_d;
    o_et      <= et_d;
    o_fg      <= fg_d;
  end

  // ASSERTIONS
  initial begin
    assert (N_PHI >= 7)
    else $fatal(1, "a seven-tower phi strip needs at least seven distinct towers");
  end

endmodule
