// Grid sizes, latencies and shared types of the zvj trigger processor.

`ifndef ZVJ_N_ETA
`define ZVJ_N_ETA 64
`endif
`ifndef ZVJ_N_PHI
`define ZVJ_N_PHI 72
`endif

package zvj_pkg;

  // GRID
  localparam int N_ETA = `ZVJ_N_ETA;
  localparam int N_PHI = `ZVJ_N_PHI;
  localparam int N_SLOT = N_ETA + 2;  // header, columns, trailer
  localparam int ETA_W = 6;
  localparam int PHI_W = 7;
  localparam int LANES_MAX = 72;  // width of the lane masks in the frame

  // LANE WORD
  localparam int WORD_W = 24;
  localparam logic [7:0] HDR_MARKER = 8'hBC;
  localparam logic [7:0] TRL_MARKER = 8'h7C;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam int RAW_MAX = 511;

  // LISTS AND CANDIDATE LANES
  localparam int N_JET = 12;
  localparam int N_EG = 8;
  localparam int N_TAU = 8;
  localparam int N_JET_LANES = (N_PHI + 4) / 5;
  localparam int N_CLU_LANES = N_PHI / 2;

  // FIELD WIDTHS
  localparam int TET_W = 10;  // tower ET, 0.5 GeV
  localparam int RHO_FRAC = 4;
  localparam int RHO_W = TET_W + RHO_FRAC;
  localparam int RECIP_SHIFT = 18;
  localparam int SUM9_W = 17;
  localparam int NSAT9_W = 7;
  localparam int JET_ET_W = 16;
  localparam int CLU_ET_W = 10;
  localparam int ISO_W = 16;
  localparam int CNT_W = 16;  // per-lane error counters

  // ISOLATION TABLES
  localparam int ISO_ETA_BINS = 8;
  localparam int ISO_ET_BINS = 16;

  // TABLE PORT, register block to the unit that holds a table
  // A write arrives one cycle after its APB transfer completed, and the data
  // of a read comes back in the cycle after the request. APB carries one
  // transfer at a time, so write and read never meet on the port.
  localparam int TABLE_ADDR_W = 10;  // word address, PADDR[11:2]
  localparam int TABLE_READ_LAT = 1;

  typedef struct packed {
    logic                    write;
    logic                    read;
    logic [TABLE_ADDR_W-1:0] addr;
    logic [31:0]             wdata;
    logic [3:0]              wstrb;
  } table_req_t;

  // LATENCY, cycles
  localparam int RX_LAT = 4;  // lane pins to link_rx column stream
  localparam int CAL_LAT = 3;  // link_rx stream to calib stream
  localparam int RHO_LAT = 6;  // rho behind its column at the calib output
  localparam int WIN_LAT = 12;  // centre column at the calib output to its candidates
  localparam int CLU_LAT = WIN_LAT + 1;  // same for e/gamma and tau clusters
  localparam int SORT_HOLD = 37;  // lists held, cycles after T
  localparam int FRAME_FIRST = 38;  // header beat, cycles after T
  localparam int FRAME_BEATS = 5;
  localparam int FRAME_LAST = FRAME_FIRST + FRAME_BEATS - 1;
  localparam int SAT_LAT = 2;  // event SAT flag behind the last calib beat
  localparam int EVQ_PUSH = RX_LAT;  // event info pushed, cycles after T

  // EVENTS IN FLIGHT
  // An event lives from its header to its last frame beat. Every per-event
  // store (event-info queue, threshold snapshots, tags) is sized for the
  // number of events alive at once, which grows as the frame shrinks.
  localparam int EV_LIFE = N_ETA + 1 + FRAME_LAST + 1;
  localparam int EV_ALIVE = (EV_LIFE + N_SLOT - 1) / N_SLOT;
  localparam int TAG_W = (EV_ALIVE <= 2) ? 1 : $clog2(EV_ALIVE);
  localparam int EV_DEPTH = 2 ** TAG_W;

  typedef logic [TAG_W-1:0] tag_t;

  // THRESHOLDS, snapshot per event
  typedef struct packed {
    logic [15:0] ht_threshold;
    logic [9:0]  met_threshold;
    logic [9:0]  pu_threshold;
    logic [9:0]  tau_seed;
    logic [8:0]  eg_seed;
    logic [9:0]  jet_seed;
  } thresholds_t;

  // COLUMN STREAM
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic [ETA_W-1:0] eta;
    tag_t             tag;
  } col_info_t;

  typedef struct packed {
    logic       dead;
    logic [3:0] fg;
    logic [8:0] had;
    logic [8:0] em;
  } raw_tower_t;

  typedef struct packed {
    logic              dead;
    logic              sat;
    logic [3:0]        fg;
    logic [TET_W-1:0]  et;
    logic [8:0]        had;
    logic [8:0]        em;
  } tower_t;

  // EVENT INFO
  typedef struct packed {
    logic [LANES_MAX-1:0] trl_err_mask;
    logic [LANES_MAX-1:0] hdr_err_mask;
    logic                 bx_split;
    logic                 lost_valid;
    logic                 link_error;
    logic [23:0]          evnum;
    logic [11:0]          bx;
    tag_t                 tag;
  } event_info_t;

  // OBJECTS, in frame layout
  typedef struct packed {
    logic              sat;
    logic [PHI_W-1:0]  phi;
    logic [ETA_W-1:0]  eta;
    logic [JET_ET_W-1:0] et;
  } jet_t;

  typedef struct packed {
    logic              fg;
    logic              iso;
    logic [PHI_W-1:0]  phi;
    logic [ETA_W-1:0]  eta;
    logic [CLU_ET_W-1:0] et;
  } cluster_t;

  typedef struct packed {
    logic [11:0] mht_phi;
    logic [24:0] mht;
    logic [11:0] met_phi;
    logic [24:0] met;
    logic [23:0] ht;
    logic [23:0] et_total;
  } sums_t;

  localparam int JET_OBJ_W = $bits(jet_t);
  localparam int CLU_OBJ_W = $bits(cluster_t);

  // FRAME FLAGS, header beat bits [47:40]
  localparam int FLAG_LINK_ERROR = 0;
  localparam int FLAG_SAT = 1;
  localparam int FLAG_BX_SPLIT = 2;
  localparam int FLAG_LOST_VALID = 3;
  localparam int FLAG_TRAILER = 4;

endpackage
