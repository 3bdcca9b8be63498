// Chippewa-HBMC shared types, limits and the structs that pass between units
package chw_pkg;

  // Build limits
  // Structs are sized for the large build. The small build ties the unused
  // SID bits and queue index bits to zero and synthesis removes them.
  localparam int MAX_CHANNELS = 4;
  localparam int MAX_PORTS = 2 * MAX_CHANNELS;
  localparam int MAX_SID_BITS = 2;
  localparam int BA_BITS = 4;
  localparam int BANK_BITS = BA_BITS + MAX_SID_BITS;
  localparam int MAX_BANKS = 1 << BANK_BITS;
  localparam int BANKS_PER_SID = 1 << BA_BITS;
  localparam int ROW_BITS = 15;
  localparam int COL_BITS = 5;
  localparam int COL_PAIR_BITS = COL_BITS - 1;
  localparam int LINE_ADDR_BITS = COL_PAIR_BITS + BANK_BITS + ROW_BITS;
  localparam int LINE_ADDR_SEL_BITS = 5;
  localparam int MAX_QUEUE_DEPTH = 64;
  localparam int QIDX_BITS = 6;
  localparam int WINDOW_DEPTH = 4;
  localparam int WIN_BITS = 2;
  localparam int EXCL_ENTRIES = 8;

  // AXI4
  localparam int AXI_ADDR_BITS = 32;
  localparam int AXI_ID_BITS = 8;
  localparam int AXI_DATA_BITS = 512;
  localparam int AXI_STRB_BITS = AXI_DATA_BITS / 8;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_BITS = 6;
  localparam int BURST_BYTES = 32;
  localparam int BURST_OFFSET_BITS = 5;
  localparam int LINE_HALVES = LINE_BYTES / BURST_BYTES;

  // APB4
  localparam int APB_ADDR_BITS = 16;
  localparam int APB_DATA_BITS = 32;

  // PHY frame, per controller cycle
  localparam int CK_PER_CYCLE = 3;
  localparam int HALVES_PER_CYCLE = 6;
  localparam int UI_PER_CK = 4;
  localparam int UI_PER_CYCLE = 12;
  localparam int BURST_UI = 8;
  localparam int DQ_BITS = 32;
  localparam int DBI_BITS = 4;
  localparam int ECC_BITS = 2;
  localparam int SEV_BITS = 2;
  localparam int RS_SYMBOLS = DQ_BITS + ECC_BITS;
  localparam int ROW_PINS = 10;
  localparam int COL_PINS = 8;
  localparam int DESKEW_GROUPS = 6;
  localparam int DELAY_CODE_BITS = 8;

  // Timer widths
  localparam int CK_TIMER_BITS = 8;
  localparam int HALF_TIMER_BITS = 9;
  localparam int LONG_TIMER_BITS = 12;
  localparam int REFI_BITS = 14;
  localparam int POWER_UP_BITS = 20;

  // Latencies the data paths follow, RL in MR2 OP[7:0] and WL in MR1 OP[4:0]
  localparam int RL_MIN = 4;
  localparam int RL_MAX = 63;
  localparam int WL_MIN = 4;

  typedef logic [BANK_BITS-1:0] bank_t;  // {SID, BA}
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [COL_BITS-1:0] col_t;
  typedef logic [QIDX_BITS-1:0] qidx_t;
  typedef logic [WIN_BITS-1:0] win_t;
  typedef logic [2:0] half_t;  // row half-slot 0..5
  typedef logic [1:0] cslot_t;  // column slot 0..2
  typedef logic [LINE_HALVES-1:0] line_halves_t;  // one bit per 32 B burst, half 0 in bit 0

  typedef struct packed {
    row_t row;
    bank_t bank;
    logic [COL_PAIR_BITS-1:0] col_pair;
  } dram_line_t;

  // ---------------------------------------------------------------------------
  // AXI4 channel payloads (valid and ready are separate ports)

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [AXI_ADDR_BITS-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_BITS-1:0] data;
    logic [AXI_STRB_BITS-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [AXI_DATA_BITS-1:0] data;
    logic [1:0] resp;
    logic last;
    logic user;  // poisoned beat
  } axi_r_t;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // PHY frame

  typedef struct packed {
    logic [HALVES_PER_CYCLE-1:0][ROW_PINS-1:0] row;  // R[9:0] per half-slot
    logic [HALVES_PER_CYCLE-1:0] arfu;
    logic [HALVES_PER_CYCLE-1:0] apar;  // even parity over R, ARFU and the C edge of that half
    logic [CK_PER_CYCLE-1:0][1:0][COL_PINS-1:0] col;  // [ck][0 rise, 1 fall]
  } phy_cmd_t;

  typedef struct packed {
    logic [UI_PER_CYCLE-1:0] valid;
    logic [UI_PER_CYCLE-1:0][DQ_BITS-1:0] dq;
    logic [UI_PER_CYCLE-1:0][DBI_BITS-1:0] dbi;
    logic [UI_PER_CYCLE-1:0][ECC_BITS-1:0] ecc;
    logic [UI_PER_CYCLE-1:0] dpar;
  } phy_wr_t;

  typedef struct packed {
    logic [UI_PER_CYCLE-1:0] valid;
    logic [UI_PER_CYCLE-1:0][DQ_BITS-1:0] dq;
    logic [UI_PER_CYCLE-1:0][DBI_BITS-1:0] dbi;
    logic [UI_PER_CYCLE-1:0][ECC_BITS-1:0] ecc;
    logic [UI_PER_CYCLE-1:0][SEV_BITS-1:0] sev;
    logic [UI_PER_CYCLE-1:0] dpar;
  } phy_rd_t;

  typedef struct packed {
    logic [CK_PER_CYCLE-1:0] wdqs_run;  // WDQS free-run per CK
    logic [DELAY_CODE_BITS-1:0] wdqs_code;
    logic [DESKEW_GROUPS-1:0][DELAY_CODE_BITS-1:0] rd_code;
    logic [DESKEW_GROUPS-1:0][DELAY_CODE_BITS-1:0] wr_code;
  } phy_delay_t;

  // ---------------------------------------------------------------------------
  // Commands

  typedef enum logic [3:0] {
    ROW_NOP,
    ROW_ACT,
    ROW_PREPB,
    ROW_PREAB,
    ROW_REFPB,
    ROW_REFAB,
    ROW_RFMPB,
    ROW_RFMAB,
    ROW_PDE,
    ROW_SRE,
    ROW_PDX,
    ROW_SRX
  } row_cmd_e;

  typedef enum logic [1:0] {
    COL_NOP,
    COL_RD,
    COL_WR,
    COL_MRS
  } col_cmd_e;

  typedef enum logic [1:0] {
    TAG_ROB,
    TAG_RMW,
    TAG_TRAIN
  } tag_dest_e;

  // Identifies the 32 B burst a read returns
  typedef struct packed {
    tag_dest_e dest;
    qidx_t index;  // ROB row, write-queue entry or training step
    logic half;  // which 32 B half of the 64 B line
  } read_tag_t;

  typedef struct packed {
    row_cmd_e cmd;
    bank_t bank;
    row_t row;
  } row_req_t;

  typedef struct packed {
    col_cmd_e cmd;
    bank_t bank;
    col_t col;
    logic auto_pre;
    logic [4:0] mr_addr;
    logic [7:0] mr_op;
  } col_req_t;

  // Column candidate from the txq issue window (or training), one burst
  typedef struct packed {
    logic valid;
    col_req_t req;
    read_tag_t tag;  // reads
    win_t win_slot;  // window slot holding the staged write data
    qidx_t wq_index;  // writes: write-queue entry
    logic last;  // last burst of its request
  } col_cand_t;

  typedef struct packed {
    logic valid;
    row_req_t req;
  } row_cand_t;

  // Registered grant broadcast, visible in the cycle after the grant, which
  // is the cycle before the command appears on the PHY frame
  typedef struct packed {
    logic valid;
    row_req_t req;
    half_t half;
  } row_grant_t;

  typedef struct packed {
    logic valid;
    col_req_t req;
    cslot_t slot;
    read_tag_t tag;
    win_t win_slot;
    qidx_t wq_index;
    logic last;
  } col_grant_t;

  typedef struct packed {
    row_grant_t row;
    col_grant_t [1:0] col;
  } pc_grants_t;

  // Bank readiness that a bank timer registers for its queue. A bank bit is
  // set when the command will be legal by the time the queue's candidate for
  // it reaches the grant stage, and is cleared for a cycle after any grant
  // that changes the bank's state. The PC bits cover tRRD, tFAW and tRFC,
  // the second one as if one more ACT were granted in the current cycle.
  typedef struct packed {
    logic [MAX_BANKS-1:0] act;
    logic [MAX_BANKS-1:0] pre;
    logic [MAX_BANKS-1:0] rd;
    logic [MAX_BANKS-1:0] wr;
    logic pc_act;
    logic pc_act_next;
  } timer_ready_t;

  typedef enum logic [2:0] {
    MODE_NORMAL,
    MODE_QUIESCED,
    MODE_WDQS_TRAIN,
    MODE_POWER_DOWN,
    MODE_SELF_REFRESH,
    MODE_RESET
  } chan_mode_e;

  // ---------------------------------------------------------------------------
  // Configuration

  // Active timing set of a channel. Row timings marked _h are in halves,
  // RU(2t/tCK); the rest are in CK. The ap_ fields are the MR3, MR4 and MR6
  // values in CK that the device uses for auto-precharge.
  typedef struct packed {
    logic [CK_TIMER_BITS-1:0] rl;
    logic [CK_TIMER_BITS-1:0] wl;
    logic [HALF_TIMER_BITS-1:0] ras_h;
    logic [HALF_TIMER_BITS-1:0] rp_h;
    logic [HALF_TIMER_BITS-1:0] rtp_h;
    logic [HALF_TIMER_BITS-1:0] wr_h;
    logic [CK_TIMER_BITS-1:0] rc;
    logic [CK_TIMER_BITS-1:0] rcdrd;
    logic [CK_TIMER_BITS-1:0] rcdwr;
    logic [CK_TIMER_BITS-1:0] rrd;
    logic [CK_TIMER_BITS-1:0] faw;
    logic [CK_TIMER_BITS-1:0] ccds;
    logic [CK_TIMER_BITS-1:0] ccdl;
    logic [CK_TIMER_BITS-1:0] ccdr;
    logic [CK_TIMER_BITS-1:0] wtrs;
    logic [CK_TIMER_BITS-1:0] wtrl;
    logic [CK_TIMER_BITS-1:0] rtw;
    logic [CK_TIMER_BITS-1:0] rrefd;
    logic [LONG_TIMER_BITS-1:0] rfcab;
    logic [LONG_TIMER_BITS-1:0] rfcpb;
    logic [CK_TIMER_BITS-1:0] mrd;
    logic [CK_TIMER_BITS-1:0] mod;
    logic [CK_TIMER_BITS-1:0] rdmrs;
    logic [CK_TIMER_BITS-1:0] xp;
    logic [LONG_TIMER_BITS-1:0] xs;
    logic [REFI_BITS-1:0] refi;
    logic [CK_TIMER_BITS-1:0] ap_rtp;
    logic [CK_TIMER_BITS-1:0] ap_wr;
    logic [CK_TIMER_BITS-1:0] ap_ras;
    logic [1:0][1:0] bg_sel;  // which BA bits form bank-group bit 1 and bit 0
    logic [POWER_UP_BITS-1:0] power_up;  // cycles from RESET_n release to the first MRS
  } timing_t;

  // Data-path options committed with the timing set
  typedef struct packed {
    logic rd_dbi;
    logic wr_dbi;
    logic rd_dpar;
    logic wr_dpar;
    logic ca_parity;
    logic ecc;
  } dp_cfg_t;

  // Address map of one port. Each DRAM line-address field bit takes the line
  // address bit that its select names; each bank bit is then XORed with the
  // parity of the row bits its mask selects.
  typedef struct packed {
    logic [LINE_ADDR_BITS-1:0][LINE_ADDR_SEL_BITS-1:0] sel;  // index = dram_line_t bit
    logic [BANK_BITS-1:0][ROW_BITS-1:0] xor_mask;
    logic [LINE_ADDR_BITS:0] capacity_lines;
    logic train_row_en;
    row_t train_row;
  } map_cfg_t;

  typedef struct packed {
    logic [7:0] age_cap;  // cycles a request may wait before it is served first
    logic [QIDX_BITS:0] wr_high_wm;
    logic [QIDX_BITS:0] wr_low_wm;
    logic [7:0] idle_close;  // cycles an open row may stay unused, 0 = never
    logic bg_aware;
  } sched_cfg_t;

  typedef struct packed {
    logic [7:0] imt;
    logic [7:0] mmt;
    logic [7:0] dec;
  } raa_thresholds_t;

  typedef struct packed {
    logic per_bank;  // REFpb mode
    logic [3:0] urgent_level;  // postponed REFab equivalents at which refresh turns urgent
    logic dev_rfm;  // DEVICE_ID RFM bit
    logic dev_arfm;  // DEVICE_ID ARFM bit
    logic [3:0] raa_enable;
    raa_thresholds_t [3:0] level;  // default, A, B, C
    logic [LONG_TIMER_BITS-1:0] raasrf;  // tRAASRF in cycles of 1024 CK
  } refresh_cfg_t;

  // Training settings, shared by every channel. Codes and steps are delay
  // codes, the rest are controller cycles.
  typedef struct packed {
    logic [DELAY_CODE_BITS-1:0] wdqs_low;
    logic [DELAY_CODE_BITS-1:0] wdqs_high;
    logic [DELAY_CODE_BITS-1:0] wdqs_step;
    logic [7:0] settle;  // wait after each WDQS code change
    logic [7:0] samples;  // cycles of DERR filtered per WDQS step
    logic [DELAY_CODE_BITS-1:0] deskew_low;
    logic [DELAY_CODE_BITS-1:0] deskew_high;
    logic [DELAY_CODE_BITS-1:0] deskew_step;
    logic [DELAY_CODE_BITS-1:0] coarse_step;
    logic [23:0] interval;  // end of one periodic sweep to the start of the next, 0 = off
    logic [11:0] length;  // longest deskew window
    logic [15:0] gap;  // shortest gap between two windows of one PC
    logic wdqs_at_init;
    logic deskew_at_init;
  } train_cfg_t;

  typedef enum logic [1:0] {
    TRAIN_KIND_WDQS = 2'd1,
    TRAIN_KIND_WRITE = 2'd2,
    TRAIN_KIND_READ = 2'd3
  } train_kind_e;

  // Training state of one channel, level signals
  typedef struct packed {
    logic wdqs_busy;
    logic [1:0] deskew_busy;  // per PC
    logic [1:0] wdqs_fail;  // per PC, outcome of the last alignment
    logic [1:0] deskew_fail;  // per PC, outcome of the last sweep
  } train_status_t;

  // One-cycle report of one PC: codes to load into the PHY code registers,
  // and a failure to log. Failed groups carry their old codes.
  typedef struct packed {
    logic load_wdqs;
    logic load_rd;
    logic load_wr;
    logic fail;
    train_kind_e fail_kind;
    logic [DESKEW_GROUPS-1:0] fail_groups;
    phy_delay_t code;
  } train_result_t;

  // Power-state settings, shared by every channel
  typedef struct packed {
    logic [15:0] pd_idle;  // idle cycles before power-down, 0 = off
    logic [15:0] sr_idle;  // idle time before self-refresh in units of 1024 cycles, 0 = off
    logic [7:0] pd_min;  // shortest stay in power-down, cycles
    logic [15:0] sr_min;  // shortest stay in self-refresh, cycles
  } pwr_cfg_t;

  typedef enum logic [1:0] {
    PSTATE_ACTIVE,
    PSTATE_POWER_DOWN,
    PSTATE_SELF_REFRESH,
    PSTATE_EXITING
  } pwr_state_e;

  typedef struct packed {
    pwr_state_e state;
    logic pd_entry;  // one-cycle pulse at each PDE grant
    logic sr_entry;  // one-cycle pulse at each SRE grant
  } pwr_status_t;

  // ---------------------------------------------------------------------------
  // Error and event reports to chw_csr, counted in bursts per cycle

  // Two bursts can report one class in a cycle. The count is thermometer
  // coded (2'b01 one burst, 2'b11 two), so bit 0 is the class's valid and
  // the error log adds the bits without decoding them.
  localparam int EVENT_COUNT_BITS = 2;
  typedef logic [EVENT_COUNT_BITS-1:0] event_count_t;

  typedef struct packed {
    event_count_t ecc_corrected;
    event_count_t ecc_uncorrectable;
    event_count_t rmw_uncorrectable;
    event_count_t dpar_error;
    event_count_t dbi_error;
    event_count_t sev_reported;
    logic [SEV_BITS-1:0] sev_code;
    dram_line_t line;
  } rd_events_t;

endpackage
