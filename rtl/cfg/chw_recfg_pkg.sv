// Reconfiguration sequencer states and constants
package chw_recfg_pkg;

  localparam int NUM_MRS = 16;
  localparam int MR_INDEX_BITS = 4;
  localparam int MR8 = 8;

  // MR8 fields that only the sequencer writes (HBM3 operations chapter,
  // WDQS-to-CK alignment training)
  localparam int MR8_WDQS2CK = 3;
  localparam int MR8_ARFM_LOW = 4;

  // Cycles with quiesce asserted before the queue idle is trusted, so that a
  // pick already in flight when quiesce rose is seen in the idle status
  localparam int QUIESCE_SETTLE_CYCLES = 2;

  // Shadows an initialization or update request takes
  typedef struct packed {
    chw_pkg::timing_t timing;
    logic [NUM_MRS-1:0][7:0] mrs;
    logic ecc;
  } request_set_t;

  typedef enum logic [3:0] {
    LANE_RESET,
    LANE_POWER_UP,
    LANE_MRS,
    LANE_MOD,
    LANE_FILL,
    LANE_NORMAL,
    LANE_BLOCK,
    LANE_HOLD,
    LANE_QUIESCE,
    LANE_PREAB,
    LANE_DRAIN,
    LANE_ARFM_WAIT,
    LANE_WDQS
  } lane_state_e;

  typedef enum logic [2:0] {
    OP_INIT,
    OP_UPDATE,
    OP_ARFM,
    OP_TRAIN_SET,
    OP_TRAIN_CLEAR
  } lane_op_e;

  typedef enum logic [1:0] {
    ARFM_IDLE,
    ARFM_DRAIN,
    ARFM_WRITE
  } arfm_state_e;

endpackage
