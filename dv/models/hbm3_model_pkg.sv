// Shared types, violation kinds and helpers of the HBM3 channel model
package hbm3_model_pkg;

  import chw_pkg::*;

  localparam longint NEVER = -64'sd1_000_000_000;
  localparam int MAX_PCS = 2;
  localparam int BURST_BITS = BURST_UI * DQ_BITS;
  localparam int MR_COUNT = 32;
  localparam int NUM_LEVELS = 4;

  // Decoded commands, as kept in the command log
  typedef enum int {
    CMD_ACT,
    CMD_PREPB,
    CMD_PREAB,
    CMD_REFPB,
    CMD_REFAB,
    CMD_RFMPB,
    CMD_RFMAB,
    CMD_PDE,
    CMD_SRE,
    CMD_PDX,
    CMD_SRX,
    CMD_RD,
    CMD_RDA,
    CMD_WR,
    CMD_WRA,
    CMD_MRS
  } cmd_e;

  typedef struct {
    cmd_e   cmd;
    int     pc;
    int     bank;
    int     row;
    int     col;
    int     mr_addr;
    int     mr_op;
    longint half;
  } cmd_log_t;

  // Violation kinds, each counted on its own
  typedef enum int {
    V_DECODE,
    V_ACT_BROKEN,
    V_FALLING_EDGE,
    V_PAIRING,
    V_ACT_OPEN_BANK,
    V_COL_CLOSED_BANK,
    V_REF_OPEN_BANK,
    V_MRS_OPEN_BANK,
    V_POWER_STATE,
    V_TRAIN_MODE,
    V_CNOP_BESIDE,
    V_RNOP_BESIDE_MRS,
    V_TRAS,
    V_TRTP,
    V_TWR,
    V_TRP,
    V_TRC,
    V_TRCDRD,
    V_TRCDWR,
    V_TRRD,
    V_TFAW,
    V_TCCDS,
    V_TCCDL,
    V_TCCDR,
    V_TWTRS,
    V_TWTRL,
    V_TRTW,
    V_TRREFD,
    V_TRFCAB,
    V_TRFCPB,
    V_TMRD,
    V_TMOD,
    V_TRDMRS,
    V_TXP,
    V_TXS,
    V_REF_POSTPONED,
    V_REF_WINDOW,
    V_REFPB_TWICE,
    V_RAA_MMT,
    V_RFM_IGNORED,
    V_ARFM_ILLEGAL,
    V_ARFM_RAA,
    V_WR_MISSING,
    V_WR_STRAY,
    V_RD_UNCAPTURED,
    V_RD_STRAY,
    V_BUS_COLLISION,
    V_WR_DPAR,
    V_WR_DBI_RULE,
    V_WR_ECC,
    V_WR_OFF_EYE,
    V_CA_PARITY,
    V_APAR_UNCHECKED,
    V_NUM_KINDS
  } viol_e;

  typedef enum int {
    PWR_ACTIVE,
    PWR_POWER_DOWN,
    PWR_SELF_REFRESH
  } pwr_e;

  // Host ECC as the controller was set up, which decides what the ECC pins
  // of a write must carry
  typedef enum int {
    HOST_ECC_UNCHECKED,
    HOST_ECC_ON,
    HOST_ECC_OFF
  } host_ecc_e;

  // Pin fault injected on reads
  typedef enum int {
    PIN_STUCK_0,
    PIN_STUCK_1,
    PIN_FLIP
  } pin_fault_e;

  // One 32 B burst as stored: data after the DBI decode, the ECC pins, and
  // the DBI and DPAR pins as they were written
  typedef struct packed {
    logic [BURST_BITS-1:0] data;
    logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
    logic [BURST_UI-1:0][DBI_BITS-1:0] dbi;
    logic [BURST_UI-1:0] dpar;
  } burst_t;

  // RAA thresholds of one ARFM level
  typedef struct {
    int imt;
    int mmt;
    int dec;
  } raa_level_t;

  // Device configuration set by the testbench
  typedef struct {
    timing_t    timing;
    bit         dev_rfm;
    bit         dev_arfm;
    raa_level_t level[NUM_LEVELS];
    int         raasrf_ck;
    bit         raa_limit_always;
    bit         random_init;
    int         seed;
    int         wdqs2ck_bit;
  } model_cfg_t;

  // Standard timing set at tCK 0.7 ns
  function automatic timing_t default_timing();
    timing_t t;
    t.rl = 16;
    t.wl = 8;
    t.ras_h = 95;
    t.rp_h = 43;
    t.rtp_h = 15;
    t.wr_h = 46;
    t.rc = 69;
    t.rcdrd = 20;
    t.rcdwr = 15;
    t.rrd = 3;
    t.faw = 25;
    t.ccds = 2;
    t.ccdl = 4;
    t.ccdr = 3;
    t.wtrs = 4;
    t.wtrl = 8;
    t.rtw = 12;
    t.rrefd = 12;
    t.rfcab = 372;
    t.rfcpb = 172;
    t.mrd = 8;
    t.mod = 16;
    t.rdmrs = 12;
    t.xp = 10;
    t.xs = 382;
    t.refi = 5571;
    t.ap_rtp = 8;
    t.ap_wr = 23;
    t.ap_ras = 48;
    t.bg_sel[1] = 2'd3;
    t.bg_sel[0] = 2'd2;
    return t;
  endfunction

  function automatic model_cfg_t default_cfg();
    model_cfg_t c;
    c.timing   = default_timing();
    c.dev_rfm  = 1'b0;
    c.dev_arfm = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      c.level[level].imt = 32 >> level;
      c.level[level].mmt = 96 >> level;
      c.level[level].dec = 16 >> level;
    end
    c.raasrf_ck = 1024;
    c.raa_limit_always = 1'b0;
    c.random_init = 1'b1;
    c.seed = 1;
    c.wdqs2ck_bit = 3;
    return c;
  endfunction

  // Time in CK, with the falling edge shown as .5
  function automatic string fmt_half(longint half);
    return $sformatf("T%0d%s", half >>> 1, half[0] ? ".5" : "");
  endfunction

  function automatic int popcount8(logic [7:0] value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(value[i]);
    return count;
  endfunction

  // DBIac decision for one byte lane against the previous UI on the bus
  function automatic logic dbi_invert(logic [7:0] raw, logic [7:0] previous, logic previous_dbi);
    int changes = popcount8(raw ^ previous);
    return (changes > 4) || (changes == 4 && previous_dbi);
  endfunction

  // Order-free pseudo-random fill, so a never-written burst reads the same
  // value whatever the access order
  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Violation counting and reporting
  class hbm3_report;
    string name;
    int count[V_NUM_KINDS];
    bit expected[V_NUM_KINDS];
    int total;
    string last_message;

    function new(string instance_name);
      name  = instance_name;
      total = 0;
      foreach (count[i]) begin
        count[i] = 0;
        expected[i] = 1'b0;
      end
    endfunction

    // A kind that a directed test provokes on purpose is reported as info,
    // so only unexpected violations end the run with an error
    function void flag(viol_e kind, longint half, string message);
      count[kind]++;
      total++;
      last_message = $sformatf("%s %s %s: %s", name, fmt_half(half), kind.name(), message);
      if (expected[kind]) $info("expected violation: %s", last_message);
      else $error("violation: %s", last_message);
    endfunction
  endclass

endpackage
