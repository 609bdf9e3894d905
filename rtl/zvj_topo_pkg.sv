// Frame format, widths, latencies and shared types of the zvj_topo correlator.

package zvj_topo_pkg;

  // INPUT FRAME
  localparam int BEAT_W = 256;
  localparam int FRAME_BEATS = 5;
  localparam int SPACING = 11;  // cycles from one opened first beat to the next
  localparam int FRAME_JETS = 12;  // list entries in the frame
  localparam int FRAME_EGS = 8;
  localparam int FRAME_TAUS = 8;
  localparam int JET_FIELD_W = 30;
  localparam int CLU_FIELD_W = 25;
  localparam int EG_BASE = 360;  // bit of e/gamma 0 in the list field
  localparam int TAU_BASE = 560;
  localparam int N_FLAGS = 5;  // header beat bits [44:40]

  // GRID
  localparam int N_PHI = 72;
  localparam int ETA_W = 6;
  localparam int PHI_W = 7;
  localparam int COSH_ENTRIES = 64;  // every Delta-eta of a 6-bit index
  localparam int COS_ENTRIES = N_PHI / 2 + 1;

  // FIELD WIDTHS
  localparam int ET_W = 16;  // 0.5 GeV, clusters zero-extended
  localparam int CLU_ET_W = 10;
  localparam int RANK_W = 4;
  localparam int DETA_W = ETA_W;
  localparam int DPHI_W = 6;  // 0 to N_PHI / 2
  localparam int DR2_W = 13;
  localparam int MASS_W = 16;  // exponent and mantissa code
  localparam int MASS_FRAC_W = 10;
  localparam int TABLE_FRAC = 18;  // fraction bits of COSH and COS
  localparam int COSH_W = 25;
  localparam int COS_W = 20;  // signed
  localparam int DIFF_W = 25;
  localparam int MANT_W = 16;

  // ALGORITHMS
  localparam int N_ALGO_MAX = 8;
  localparam int N_LEGS = 2;

  // LATENCY, cycles after the first beat at the inputs
  localparam int OPEN_LAT = 1;  // frame opened or refused
  localparam int OBJ_LAT = 5;  // object array, header and frame status
  localparam int PAIR_LAT = 8;  // pair engine, operands to pair quantities
  localparam int FIRE_LAT = 31;  // algorithm bits at the output unit
  localparam int DECISION_LAT = 32;

  // LISTS
  typedef enum logic [1:0] {
    LIST_JET  = 2'd0,
    LIST_EG   = 2'd1,
    LIST_TAU  = 2'd2,
    LIST_NONE = 2'd3
  } list_t;

  // OBJECT RECORD
  typedef struct packed {
    logic              present;  // ET not zero
    list_t             list;
    logic [RANK_W-1:0] rank;
    logic [ET_W-1:0]   et;
    logic [ETA_W-1:0]  eta;
    logic [PHI_W-1:0]  phi;
    logic              iso;
    logic              fg;
    logic              sat;
  } object_t;

  // HEADER, passed to the decision
  typedef struct packed {
    logic [N_FLAGS-1:0] flags;
    logic [23:0]        evnum;
    logic [11:0]        bx;
  } header_t;

  // SETTINGS
  typedef struct packed {
    logic [ET_W-1:0]   et_min;
    logic [ETA_W-1:0]  eta_max;
    logic [ETA_W-1:0]  eta_min;
    logic              iso;
    logic [RANK_W-1:0] rank;
    list_t             list;
  } leg_t;

  typedef struct packed {
    logic [MASS_W-1:0] mass_max;
    logic [MASS_W-1:0] mass_min;
    logic [DR2_W-1:0]  dr2_max;
    logic [DR2_W-1:0]  dr2_min;
    logic [DPHI_W-1:0] dphi_max;
    logic [DPHI_W-1:0] dphi_min;
    logic [DETA_W-1:0] deta_max;
    logic [DETA_W-1:0] deta_min;
  } windows_t;

  typedef struct packed {
    windows_t windows;
    leg_t     leg_b;
    leg_t     leg_a;
    logic     enable;
  } algo_t;

  // PAIR QUANTITIES
  typedef struct packed {
    logic [MASS_W-1:0] mass;
    logic [DR2_W-1:0]  dr2;
    logic [DPHI_W-1:0] dphi;
    logic [DETA_W-1:0] deta;
  } pair_t;

  // WINDOW LIMITS
  typedef struct packed {
    windows_t windows;
    logic     enable;
  } limits_t;

endpackage
