// Training engine states, limits and the deskew pin groups
package chw_train_pkg;

  import chw_pkg::*;

  // Codes plus one step, so a sweep that passes the top code cannot wrap
  localparam int CODE_SUM_BITS = DELAY_CODE_BITS + 1;

  // DERR bits counted per WDQS step: up to 255 cycles of three
  localparam int DERR_COUNT_BITS = 10;

  // Aborted windows in a row that end a sweep
  localparam int MAX_ABORTS = 4;
  localparam int ABORT_BITS = 3;

  // Cycles with the hold raised before the queue's idle is trusted, as for a
  // reconfiguration quiesce
  localparam int QUIESCE_SETTLE_CYCLES = 2;
  localparam int SETTLE_BITS = 2;

  // Cycles from a frame on the PHY to its DERR, as the frame interface
  // returns read data
  localparam int DERR_LATENCY = 2;

  // Window timing in CK. Elapsed time counts three per cycle up to the
  // longest window of 4095 cycles.
  localparam int ELAPSED_BITS = 14;
  // RD grant to the compare result, beyond RL
  localparam int READ_RETURN_CK = 54;
  // WR grant to the end of its burst, beyond WL and tWR
  localparam int WRITE_RETURN_CK = 12;
  // Abort decision, PREpb grant and release
  localparam int CLOSE_MARGIN_CK = 30;

  typedef logic [DESKEW_GROUPS-1:0][DELAY_CODE_BITS-1:0] group_codes_t;
  typedef logic [DESKEW_GROUPS-1:0] group_mask_t;

  // DQ and ECC pins of groups T0 to T5 of one PC (HBM3 operations chapter,
  // Tables 38 and 39, DWORD0 numbering). Reads and writes group DQ and ECC
  // alike.
  localparam logic [DESKEW_GROUPS-1:0][DQ_BITS-1:0] GROUP_DQ = {
    32'he0e0_0000,  // T5: DQ21-23, DQ29-31
    32'h1818_0000,  // T4: DQ19-20, DQ27-28
    32'h0707_0000,  // T3: DQ16-18, DQ24-26
    32'h0000_e0e0,  // T2: DQ5-7, DQ13-15
    32'h0000_1818,  // T1: DQ3-4, DQ11-12
    32'h0000_0707  // T0: DQ0-2, DQ8-10
  };
  localparam logic [DESKEW_GROUPS-1:0][ECC_BITS-1:0] GROUP_ECC = {
    2'b00, 2'b00, 2'b00, 2'b00, 2'b00, 2'b11
  };

  // Groups that carry the DBI pins: T2 has DBI0 and DBI1, T5 DBI2 and DBI3.
  // With DBI on, each one's timing reaches every bit of its two bytes.
  localparam group_mask_t DBI_GROUPS = 6'b100100;

  typedef enum logic [2:0] {
    WIN_IDLE,
    WIN_HOLD,
    WIN_OPEN,
    WIN_READS,
    WIN_CLOSE
  } window_state_e;

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_CHECK,
    SWEEP_COARSE,
    SWEEP_WRITE,
    SWEEP_WRITE_DBI,
    SWEEP_READ,
    SWEEP_READ_DBI,
    SWEEP_REPORT
  } sweep_phase_e;

  typedef enum logic [3:0] {
    ALIGN_IDLE,
    ALIGN_WAIT,
    ALIGN_SET,
    ALIGN_SETTLE,
    ALIGN_SAMPLE,
    ALIGN_DECIDE,
    ALIGN_CLEAR,
    ALIGN_TAIL,
    ALIGN_REPORT
  } align_state_e;

endpackage
