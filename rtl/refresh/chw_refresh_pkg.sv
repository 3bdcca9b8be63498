// Refresh ledger limits and types
package chw_refresh_pkg;

  import chw_pkg::*;

  // Debt is kept in REFpb units: one tREFI adds one round of a SID
  localparam int REFS_PER_ROUND = BANKS_PER_SID;
  localparam int POSTPONE_LIMIT = 8;
  localparam int PULL_IN_LIMIT = 8;
  localparam int WINDOW_LIMIT = 9;

  // REFpb mode falls back to REFab at this debt, in tREFI, leaving two tREFI
  // before the postponement limit is broken
  localparam int FALLBACK_LIMIT = POSTPONE_LIMIT - 1;
  localparam int DEBT_BITS = 10;
  localparam int DEBT_MAX = POSTPONE_LIMIT * REFS_PER_ROUND;
  localparam int DEBT_MIN = -PULL_IN_LIMIT * REFS_PER_ROUND;
  localparam int DEBT_FALLBACK = FALLBACK_LIMIT * REFS_PER_ROUND;
  localparam int DEBT_SATURATE = 255;

  // Time stamps in CK for the rolling tREFI window
  localparam int TIME_BITS = 16;
  localparam int RAA_BITS = 8;

  // Margin for the grant-to-pin offset of a row command, in CK
  localparam int GRANT_TO_PIN_CK = 9;

  // Margin of the spare time of an all-bank hold beyond tRCD, in CK
  localparam int SPARE_MARGIN_CK = 24;

  typedef logic signed [DEBT_BITS-1:0] debt_t;

  // Row command of the grant broadcast, as the ledgers and counters need it
  typedef struct packed {
    logic valid;
    row_cmd_e cmd;
    bank_t bank;
  } refresh_grant_t;
  typedef logic [TIME_BITS-1:0] ck_time_t;
  typedef logic [RAA_BITS-1:0] raa_t;

endpackage
