// Register block types, word offsets and reset values
package chw_csr_pkg;

  import chw_pkg::*;

  localparam int EVENT_CLASSES = 12;
  localparam int COUNT_BITS = 16;
  localparam int COUNT_BYTES = COUNT_BITS / 8;
  localparam int SOURCE_BITS = 3;
  localparam int DETAIL_BITS = 28;
  localparam int MR_COUNT = 16;
  localparam int MAP_SEL_REGS = 7;
  localparam int WORD_BITS = 8;
  localparam int PORT_WORD_BITS = 6;

  // Event classes, also the IRQ_STATUS bit order
  typedef enum logic [3:0] {
    EVT_ECC_CORR,
    EVT_ECC_UNCORR,
    EVT_RMW_UNCORR,
    EVT_DPAR,
    EVT_DBI,
    EVT_SEV,
    EVT_AERR,
    EVT_DERR,
    EVT_TRAIN_FAIL,
    EVT_ILLEGAL_CFG,
    EVT_DECERR,
    EVT_REFRESH_ALARM
  } event_class_e;

  localparam logic [DETAIL_BITS-1:0] ILLEGAL_ARFM_LEVEL = DETAIL_BITS'(1);
  localparam logic [DETAIL_BITS-1:0] ILLEGAL_MAP = DETAIL_BITS'(2);
  localparam logic [DETAIL_BITS-1:0] ILLEGAL_LATENCY = DETAIL_BITS'(3);

  // Global block word offsets (byte offset / 4)
  localparam logic [WORD_BITS-1:0] WORD_ID = 8'h00;
  localparam logic [WORD_BITS-1:0] WORD_BUILD = 8'h01;
  localparam logic [WORD_BITS-1:0] WORD_CTRL = 8'h04;
  localparam logic [WORD_BITS-1:0] WORD_STATUS = 8'h05;
  localparam logic [WORD_BITS-1:0] WORD_UPDATE = 8'h06;
  localparam logic [WORD_BITS-1:0] WORD_ARFM = 8'h07;
  localparam logic [WORD_BITS-1:0] WORD_IRQ_STATUS = 8'h08;
  localparam logic [WORD_BITS-1:0] WORD_IRQ_ENABLE = 8'h09;
  localparam logic [WORD_BITS-1:0] WORD_MAP_STATUS = 8'h0A;
  localparam logic [WORD_BITS-1:0] WORD_SCHED0 = 8'h10;
  localparam logic [WORD_BITS-1:0] WORD_SCHED1 = 8'h11;
  localparam logic [WORD_BITS-1:0] WORD_REFRESH = 8'h14;
  localparam logic [WORD_BITS-1:0] WORD_RAASRF = 8'h15;
  localparam logic [WORD_BITS-1:0] WORD_RAA_LEVEL0 = 8'h18;
  localparam logic [WORD_BITS-1:0] WORD_RAA_LEVEL1 = 8'h19;
  localparam logic [WORD_BITS-1:0] WORD_RAA_LEVEL2 = 8'h1A;
  localparam logic [WORD_BITS-1:0] WORD_RAA_LEVEL3 = 8'h1B;
  localparam logic [WORD_BITS-1:0] WORD_PWR_IDLE = 8'h20;
  localparam logic [WORD_BITS-1:0] WORD_PWR_CTRL = 8'h21;
  localparam logic [WORD_BITS-1:0] WORD_PWR_MIN = 8'h22;
  localparam logic [WORD_BITS-1:0] WORD_PWR_STATUS = 8'h23;
  localparam logic [WORD_BITS-1:0] WORD_DESKEW_INTERVAL = 8'h24;
  localparam logic [WORD_BITS-1:0] WORD_DESKEW_LENGTH = 8'h25;
  localparam logic [WORD_BITS-1:0] WORD_DESKEW_GAP = 8'h26;
  localparam logic [WORD_BITS-1:0] WORD_TRAIN_CTRL = 8'h27;
  localparam logic [WORD_BITS-1:0] WORD_TRAIN_STATUS = 8'h28;
  localparam logic [WORD_BITS-1:0] WORD_WDQS_SWEEP = 8'h29;
  localparam logic [WORD_BITS-1:0] WORD_WDQS_FILTER = 8'h2A;
  localparam logic [WORD_BITS-1:0] WORD_DESKEW_SWEEP = 8'h2B;
  localparam logic [WORD_BITS-1:0] WORD_PWR_COUNT0 = 8'h30;
  localparam logic [WORD_BITS-1:0] WORD_T_RL = 8'h40;
  localparam logic [WORD_BITS-1:0] WORD_T_WL = 8'h41;
  localparam logic [WORD_BITS-1:0] WORD_T_RAS = 8'h42;
  localparam logic [WORD_BITS-1:0] WORD_T_RP = 8'h43;
  localparam logic [WORD_BITS-1:0] WORD_T_RTP = 8'h44;
  localparam logic [WORD_BITS-1:0] WORD_T_WR = 8'h45;
  localparam logic [WORD_BITS-1:0] WORD_T_RC = 8'h46;
  localparam logic [WORD_BITS-1:0] WORD_T_RCDRD = 8'h47;
  localparam logic [WORD_BITS-1:0] WORD_T_RCDWR = 8'h48;
  localparam logic [WORD_BITS-1:0] WORD_T_RRD = 8'h49;
  localparam logic [WORD_BITS-1:0] WORD_T_FAW = 8'h4A;
  localparam logic [WORD_BITS-1:0] WORD_T_CCDS = 8'h4B;
  localparam logic [WORD_BITS-1:0] WORD_T_CCDL = 8'h4C;
  localparam logic [WORD_BITS-1:0] WORD_T_CCDR = 8'h4D;
  localparam logic [WORD_BITS-1:0] WORD_T_WTRS = 8'h4E;
  localparam logic [WORD_BITS-1:0] WORD_T_WTRL = 8'h4F;
  localparam logic [WORD_BITS-1:0] WORD_T_RTW = 8'h50;
  localparam logic [WORD_BITS-1:0] WORD_T_RREFD = 8'h51;
  localparam logic [WORD_BITS-1:0] WORD_T_RFCAB = 8'h52;
  localparam logic [WORD_BITS-1:0] WORD_T_RFCPB = 8'h53;
  localparam logic [WORD_BITS-1:0] WORD_T_MRD = 8'h54;
  localparam logic [WORD_BITS-1:0] WORD_T_MOD = 8'h55;
  localparam logic [WORD_BITS-1:0] WORD_T_RDMRS = 8'h56;
  localparam logic [WORD_BITS-1:0] WORD_T_XP = 8'h57;
  localparam logic [WORD_BITS-1:0] WORD_T_XS = 8'h58;
  localparam logic [WORD_BITS-1:0] WORD_T_REFI = 8'h59;
  localparam logic [WORD_BITS-1:0] WORD_T_AP_RTP = 8'h5A;
  localparam logic [WORD_BITS-1:0] WORD_T_AP_WR = 8'h5B;
  localparam logic [WORD_BITS-1:0] WORD_T_AP_RAS = 8'h5C;
  localparam logic [WORD_BITS-1:0] WORD_T_BG_SEL = 8'h5D;
  localparam logic [WORD_BITS-1:0] WORD_T_POWER_UP = 8'h5E;
  localparam logic [WORD_BITS-1:0] WORD_ERR_FIRST = 8'h80;
  localparam logic [WORD_BITS-1:0] WORD_ERR_LAST = 8'h97;

  // Port block word offsets
  localparam logic [PORT_WORD_BITS-1:0] PWORD_XOR0 = 6'h08;
  localparam logic [PORT_WORD_BITS-1:0] PWORD_CAPACITY = 6'h0E;
  localparam logic [PORT_WORD_BITS-1:0] PWORD_TRAIN = 6'h0F;
  localparam logic [PORT_WORD_BITS-1:0] PWORD_WDQS = 6'h10;
  localparam logic [PORT_WORD_BITS-1:0] PWORD_RD_CODE0 = 6'h11;
  localparam logic [PORT_WORD_BITS-1:0] PWORD_RD_CODE1 = 6'h12;
  localparam logic [PORT_WORD_BITS-1:0] PWORD_WR_CODE0 = 6'h13;
  localparam logic [PORT_WORD_BITS-1:0] PWORD_WR_CODE1 = 6'h14;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h4348_5701;

  // Standard timing set at tCK 0.7 ns
  localparam timing_t TIMING_RESET = '{
      rl: 8'd16,
      wl: 8'd8,
      ras_h: 9'd95,
      rp_h: 9'd43,
      rtp_h: 9'd15,
      wr_h: 9'd46,
      rc: 8'd69,
      rcdrd: 8'd20,
      rcdwr: 8'd15,
      rrd: 8'd3,
      faw: 8'd25,
      ccds: 8'd2,
      ccdl: 8'd4,
      ccdr: 8'd3,
      wtrs: 8'd4,
      wtrl: 8'd8,
      rtw: 8'd12,
      rrefd: 8'd12,
      rfcab: 12'd372,
      rfcpb: 12'd172,
      mrd: 8'd8,
      mod: 8'd16,
      rdmrs: 8'd12,
      xp: 8'd10,
      xs: 12'd382,
      refi: 14'd5571,
      ap_rtp: 8'd8,
      ap_wr: 8'd23,
      ap_ras: 8'd48,
      bg_sel: {2'd3, 2'd2},
      power_up: 20'd200
  };

  // MR1 WL, MR2 RL, MR3 WR, MR4 RAS, MR6 RTP of the standard set
  localparam logic [MR_COUNT-1:0][7:0] MR_RESET = {
    8'd0,
    8'd0,
    8'd0,
    8'd0,
    8'd0,
    8'd0,
    8'd0,
    8'd0,
    8'd0,
    8'd8,
    8'd0,
    8'd48,
    8'd23,
    8'd16,
    8'd8,
    8'd0
  };

  // RAA placeholders for the default level and levels A to C
  localparam raa_thresholds_t [3:0] RAA_RESET = '{
      '{imt: 8'd16, mmt: 8'd48, dec: 8'd16},
      '{imt: 8'd32, mmt: 8'd96, dec: 8'd32},
      '{imt: 8'd48, mmt: 8'd144, dec: 8'd48},
      '{imt: 8'd64, mmt: 8'd192, dec: 8'd64}
  };

endpackage
