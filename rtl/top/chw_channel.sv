// One HBM3 channel: two pseudo-channel request paths sharing one command bus.
// Each PC has its AXI port, transaction queue and data paths; the slot packer
// merges both PCs' commands with refresh and reconfiguration onto the frame.
module chw_channel
  import chw_pkg::*;
#(
    parameter int SID_BITS = 2,
    parameter int QUEUE_DEPTH = 64,
    localparam int NUM_PCS = 2
) (
    input logic clk,
    input logic rst_n,

    // AXI4 per PC
    input  axi_ax_t             s_axi_aw     [NUM_PCS],
    input  logic    [NUM_PCS-1:0] s_axi_awvalid,
    output logic    [NUM_PCS-1:0] s_axi_awready,
    input  axi_w_t              s_axi_w      [NUM_PCS],
    input  logic    [NUM_PCS-1:0] s_axi_wvalid,
    output logic    [NUM_PCS-1:0] s_axi_wready,
    output axi_b_t              s_axi_b      [NUM_PCS],
    output logic    [NUM_PCS-1:0] s_axi_bvalid,
    input  logic    [NUM_PCS-1:0] s_axi_bready,
    input  axi_ax_t             s_axi_ar     [NUM_PCS],
    input  logic    [NUM_PCS-1:0] s_axi_arvalid,
    output logic    [NUM_PCS-1:0] s_axi_arready,
    output axi_r_t              s_axi_r      [NUM_PCS],
    output logic    [NUM_PCS-1:0] s_axi_rvalid,
    input  logic    [NUM_PCS-1:0] s_axi_rready,

    // Configuration
    input map_cfg_t     csr_map           [NUM_PCS],
    input sched_cfg_t   csr_sched,
    input refresh_cfg_t csr_refresh,
    input timing_t      recfg_timing,
    input dp_cfg_t      recfg_dp,
    input chan_mode_e   recfg_mode,
    input logic   [1:0] recfg_arfm_level,
    input train_cfg_t   csr_train,
    input logic         csr_train_wdqs_req,
    input logic   [1:0] csr_train_deskew_req,
    input phy_delay_t   csr_delay             [NUM_PCS],
    input pwr_cfg_t     csr_pwr,

    // Reconfiguration lane of this channel
    input  logic      recfg_txq_quiesce,
    output logic      txq_recfg_idle,
    input  logic      recfg_refresh_hold,
    input  logic      recfg_refresh_enable,
    output logic      refresh_recfg_idle,
    input  logic      recfg_refresh_drain,
    output logic      refresh_recfg_raa_zero,
    input  row_cand_t recfg_pack_row_cand   [NUM_PCS],
    output logic      pack_recfg_row_grant  [NUM_PCS],
    input  col_cand_t recfg_pack_mrs_cand,
    output logic      pack_recfg_mrs_grant,
    output logic      pack_chan_busy,
    output logic      dp_recfg_idle,
    input  logic      recfg_dbi_reset,
    input  logic      recfg_axi_fill_req    [NUM_PCS],
    output logic      axi_recfg_fill_done   [NUM_PCS],
    input  logic      recfg_axi_open        [NUM_PCS],
    input  logic      dram_reset_n,
    input  logic      recfg_train_init_done,
    output logic      train_recfg_mr8_req,
    output logic      train_recfg_wdqs2ck,
    output logic      train_recfg_active,
    input  logic      recfg_train_mr8_ack,
    input  logic      recfg_train_block,
    output logic      train_recfg_init_hold,
    input  logic      recfg_init_done,
    input  logic      recfg_busy,

    // Power-state requests and status
    input  logic        csr_pwr_sr_enter,
    input  logic        csr_pwr_sr_exit,
    output pwr_status_t pwr_csr_status,

    // Events
    output rd_events_t rdp_csr_events        [NUM_PCS],
    output logic       axi_csr_decerr        [NUM_PCS],
    output logic [1:0] refresh_csr_debt_alarm,
    output train_status_t train_csr_status,
    output train_result_t train_csr_result [NUM_PCS],

    // PHY frame
    output phy_cmd_t         phy_cmd,
    output phy_wr_t          phy_wr    [NUM_PCS],
    output logic      [11:0] phy_rd_en [NUM_PCS],
    input  phy_rd_t          phy_rd    [NUM_PCS],
    input  logic      [ 2:0] phy_derr  [NUM_PCS],
    output phy_delay_t       phy_delay [NUM_PCS],
    output logic      [ 2:0] train_csr_derr [NUM_PCS]
);

  // Per-PC wiring
  logic                            axi_txq_rd_valid             [NUM_PCS];
  logic                            txq_axi_rd_ready             [NUM_PCS];
  dram_line_t                      axi_txq_rd_line              [NUM_PCS];
  qidx_t                           axi_txq_rd_rob_row           [NUM_PCS];
  logic                            axi_txq_wr_valid             [NUM_PCS];
  logic                            txq_axi_wr_ready             [NUM_PCS];
  dram_line_t                      axi_txq_wr_line              [NUM_PCS];
  logic       [LINE_BYTES-1:0]     axi_txq_wr_strb              [NUM_PCS];
  logic                            txq_axi_wr_resp_valid        [NUM_PCS];
  qidx_t                           txq_axi_wr_resp_row          [NUM_PCS];
  logic                            txq_axi_wr_resp_merged       [NUM_PCS];
  logic                            txq_axi_wr_resp_settled      [NUM_PCS];
  logic                            txq_axi_settle_valid         [NUM_PCS];
  qidx_t                           txq_axi_settle_row           [NUM_PCS];
  logic                            txq_axi_settle_error         [NUM_PCS];
  logic                            wdp_axi_wbuf_rd_en           [NUM_PCS];
  qidx_t                           wdp_axi_wbuf_rd_row          [NUM_PCS];
  logic       [AXI_DATA_BITS-1:0]  axi_wdp_wbuf_rd_data         [NUM_PCS];
  logic                            rdp_fill_valid               [NUM_PCS];
  qidx_t                           rdp_fill_row                 [NUM_PCS];
  logic                            rdp_fill_half                [NUM_PCS];
  logic       [BURST_BYTES*8-1:0]  rdp_fill_data                [NUM_PCS];
  logic                            rdp_fill_uncorrectable       [NUM_PCS];
  logic                            rdp_axi_rob_valid            [NUM_PCS];
  qidx_t                           rdp_axi_rob_row              [NUM_PCS];
  logic       [AXI_DATA_BITS-1:0]  rdp_axi_rob_data             [NUM_PCS];
  line_halves_t                    rdp_axi_rob_poison           [NUM_PCS];
  logic                            txq_wdp_stage_valid          [NUM_PCS];
  win_t                            txq_wdp_stage_slot           [NUM_PCS];
  qidx_t                           txq_wdp_stage_row            [NUM_PCS];
  col_cand_t  [1:0]                txq_pack_col_cand            [NUM_PCS];
  row_cand_t                       txq_pack_row_cand            [NUM_PCS];
  logic       [1:0]                pack_txq_col_grant           [NUM_PCS];
  logic                            pack_txq_row_grant           [NUM_PCS];
  pc_grants_t                      pack_pc_grants               [NUM_PCS];
  logic       [MAX_BANKS-1:0]      pack_bank_open               [NUM_PCS];
  timer_ready_t                    pack_txq_ready               [NUM_PCS];
  logic       [MAX_BANKS-1:0]      refresh_txq_bank_hold        [NUM_PCS];
  logic       [MAX_BANKS-1:0]      refresh_txq_act_block        [NUM_PCS];
  logic       [MAX_BANKS-1:0]      txq_refresh_bank_demand      [NUM_PCS];
  row_cand_t                       refresh_pack_cand            [NUM_PCS];
  logic                            refresh_pack_urgent          [NUM_PCS];
  logic                            pack_refresh_grant           [NUM_PCS];
  logic                            txq_pc_idle                  [NUM_PCS];
  logic                            wdp_busy                     [NUM_PCS];
  logic                            rdp_busy                     [NUM_PCS];
  logic                            axi_busy                     [NUM_PCS];

  logic                            txq_quiesce                  [NUM_PCS];

  // Training
  row_cand_t                       train_pack_row_cand          [NUM_PCS];
  col_cand_t                       train_pack_col_cand          [NUM_PCS];
  logic                            pack_train_row_grant         [NUM_PCS];
  logic                            pack_train_col_grant         [NUM_PCS];
  logic                            pack_train_rfc_busy          [NUM_PCS];
  logic                            rdp_train_valid              [NUM_PCS];
  qidx_t                           rdp_train_index              [NUM_PCS];
  logic       [BURST_BYTES*8-1:0]  rdp_train_data               [NUM_PCS];
  logic       [BURST_UI*ECC_BITS-1:0] rdp_train_ecc             [NUM_PCS];
  logic                            rdp_train_error              [NUM_PCS];
  logic                            train_txq_hold               [NUM_PCS];
  logic                            txq_train_bank_wait          [NUM_PCS];
  logic                            refresh_train_urgent         [NUM_PCS];
  logic                            refresh_train_act_block      [NUM_PCS];
  logic                            dp_train_idle                [NUM_PCS];
  row_cand_t                       txq_row_cand_held            [NUM_PCS];
  logic                            train_pwr_pending;

  // Power states
  row_cand_t                       pwr_pack_row_cand            [NUM_PCS];
  logic                            pack_pwr_row_grant           [NUM_PCS];
  row_cand_t                       maint_pack_row_cand          [NUM_PCS];
  logic                            pack_maint_row_grant         [NUM_PCS];
  row_cand_t                       pwr_pack_cand;
  logic                            pwr_pack_exit;
  logic                            pack_pwr_grant;
  logic                            pwr_txq_hold;
  logic                            pwr_refresh_self_refresh;
  logic                            pwr_refresh_power_down;
  logic                            pwr_refresh_raa_clear;
  pwr_state_e                      pwr_train_state;
  logic                            pwr_train_entry;

  for (genvar pc = 0; pc < NUM_PCS; pc++) begin : g_pc
    // A training window holds the PC's queue, row commands included, so the
    // queue cannot close or reopen bank 0 under the window
    assign txq_row_cand_held[pc] = train_txq_hold[pc] ? '0 : txq_pack_row_cand[pc];
    assign refresh_train_urgent[pc] = refresh_pack_urgent[pc] || (refresh_txq_bank_hold[pc] != '0);
    assign refresh_train_act_block[pc] = refresh_txq_act_block[pc][0] || refresh_txq_bank_hold[pc][0];
    // Sweep codes go to the PHY only once the PC's last host burst is off the pins
    assign dp_train_idle[pc] = txq_pc_idle[pc] && !wdp_busy[pc] && !rdp_busy[pc];

    // Training and power share the slot packer's training row source
    assign maint_pack_row_cand[pc] = train_pack_row_cand[pc].valid ? train_pack_row_cand[pc] :
        pwr_pack_row_cand[pc];
    assign pack_train_row_grant[pc] = pack_maint_row_grant[pc] && train_pack_row_cand[pc].valid;
    assign pack_pwr_row_grant[pc] = pack_maint_row_grant[pc] && !train_pack_row_cand[pc].valid;
    assign txq_quiesce[pc] = recfg_txq_quiesce || pwr_txq_hold || train_txq_hold[pc];

    chw_axi_port #(
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .SID_BITS   (SID_BITS)
    ) u_axi_port (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .s_axi_aw               (s_axi_aw[pc]),
        .s_axi_awvalid          (s_axi_awvalid[pc]),
        .s_axi_awready          (s_axi_awready[pc]),
        .s_axi_w                (s_axi_w[pc]),
        .s_axi_wvalid           (s_axi_wvalid[pc]),
        .s_axi_wready           (s_axi_wready[pc]),
        .s_axi_b                (s_axi_b[pc]),
        .s_axi_bvalid           (s_axi_bvalid[pc]),
        .s_axi_bready           (s_axi_bready[pc]),
        .s_axi_ar               (s_axi_ar[pc]),
        .s_axi_arvalid          (s_axi_arvalid[pc]),
        .s_axi_arready          (s_axi_arready[pc]),
        .s_axi_r                (s_axi_r[pc]),
        .s_axi_rvalid           (s_axi_rvalid[pc]),
        .s_axi_rready           (s_axi_rready[pc]),
        .cfg_map                (csr_map[pc]),
        .axi_txq_rd_valid       (axi_txq_rd_valid[pc]),
        .txq_axi_rd_ready       (txq_axi_rd_ready[pc]),
        .axi_txq_rd_line        (axi_txq_rd_line[pc]),
        .axi_txq_rd_rob_row     (axi_txq_rd_rob_row[pc]),
        .axi_txq_wr_valid       (axi_txq_wr_valid[pc]),
        .txq_axi_wr_ready       (txq_axi_wr_ready[pc]),
        .axi_txq_wr_line        (axi_txq_wr_line[pc]),
        .axi_txq_wr_strb        (axi_txq_wr_strb[pc]),
        .txq_axi_wr_resp_valid  (txq_axi_wr_resp_valid[pc]),
        .txq_axi_wr_resp_row    (txq_axi_wr_resp_row[pc]),
        .txq_axi_wr_resp_merged (txq_axi_wr_resp_merged[pc]),
        .txq_axi_wr_resp_settled(txq_axi_wr_resp_settled[pc]),
        .txq_axi_settle_valid   (txq_axi_settle_valid[pc]),
        .txq_axi_settle_row     (txq_axi_settle_row[pc]),
        .txq_axi_settle_error   (txq_axi_settle_error[pc]),
        .wdp_axi_wbuf_rd_en     (wdp_axi_wbuf_rd_en[pc]),
        .wdp_axi_wbuf_rd_row    (wdp_axi_wbuf_rd_row[pc]),
        .axi_wdp_wbuf_rd_data   (axi_wdp_wbuf_rd_data[pc]),
        .rdp_fill_valid         (rdp_fill_valid[pc]),
        .rdp_fill_row           (rdp_fill_row[pc]),
        .rdp_fill_half          (rdp_fill_half[pc]),
        .rdp_fill_data          (rdp_fill_data[pc]),
        .rdp_fill_uncorrectable (rdp_fill_uncorrectable[pc]),
        .rdp_axi_rob_valid      (rdp_axi_rob_valid[pc]),
        .rdp_axi_rob_row        (rdp_axi_rob_row[pc]),
        .rdp_axi_rob_data       (rdp_axi_rob_data[pc]),
        .rdp_axi_rob_poison     (rdp_axi_rob_poison[pc]),
        .recfg_axi_fill_req     (recfg_axi_fill_req[pc]),
        .axi_recfg_fill_done    (axi_recfg_fill_done[pc]),
        .recfg_axi_open         (recfg_axi_open[pc]),
        .axi_csr_decerr         (axi_csr_decerr[pc]),
        .axi_busy               (axi_busy[pc])
    );

    chw_txq #(
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .SID_BITS   (SID_BITS)
    ) u_txq (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .cfg_sched                 (csr_sched),
        .cfg_timing                (recfg_timing),
        .axi_txq_rd_valid          (axi_txq_rd_valid[pc]),
        .txq_axi_rd_ready          (txq_axi_rd_ready[pc]),
        .axi_txq_rd_line           (axi_txq_rd_line[pc]),
        .axi_txq_rd_rob_row        (axi_txq_rd_rob_row[pc]),
        .axi_txq_wr_valid          (axi_txq_wr_valid[pc]),
        .txq_axi_wr_ready          (txq_axi_wr_ready[pc]),
        .axi_txq_wr_line           (axi_txq_wr_line[pc]),
        .axi_txq_wr_strb           (axi_txq_wr_strb[pc]),
        .txq_axi_wr_resp_valid     (txq_axi_wr_resp_valid[pc]),
        .txq_axi_wr_resp_row       (txq_axi_wr_resp_row[pc]),
        .txq_axi_wr_resp_merged    (txq_axi_wr_resp_merged[pc]),
        .txq_axi_wr_resp_settled   (txq_axi_wr_resp_settled[pc]),
        .txq_axi_settle_valid      (txq_axi_settle_valid[pc]),
        .txq_axi_settle_row        (txq_axi_settle_row[pc]),
        .txq_axi_settle_error      (txq_axi_settle_error[pc]),
        .rdp_txq_fill_valid        (rdp_fill_valid[pc]),
        .rdp_txq_fill_row          (rdp_fill_row[pc]),
        .rdp_txq_fill_half         (rdp_fill_half[pc]),
        .rdp_txq_fill_uncorrectable(rdp_fill_uncorrectable[pc]),
        .txq_wdp_stage_valid       (txq_wdp_stage_valid[pc]),
        .txq_wdp_stage_slot        (txq_wdp_stage_slot[pc]),
        .txq_wdp_stage_row         (txq_wdp_stage_row[pc]),
        .txq_pack_col_cand         (txq_pack_col_cand[pc]),
        .txq_pack_row_cand         (txq_pack_row_cand[pc]),
        .pack_txq_col_grant        (pack_txq_col_grant[pc]),
        .pack_txq_row_grant        (pack_txq_row_grant[pc]),
        .pack_pc_grants            (pack_pc_grants[pc]),
        .pack_txq_ready            (pack_txq_ready[pc]),
        .refresh_txq_bank_hold     (refresh_txq_bank_hold[pc]),
        .refresh_txq_act_block     (refresh_txq_act_block[pc]),
        .txq_refresh_bank_demand   (txq_refresh_bank_demand[pc]),
        .recfg_txq_quiesce         (txq_quiesce[pc]),
        .txq_recfg_idle            (txq_pc_idle[pc]),
        .txq_train_bank_wait       (txq_train_bank_wait[pc])
    );

    chw_wdp u_wdp (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cfg_timing          (recfg_timing),
        .cfg_dp              (recfg_dp),
        .txq_wdp_stage_valid (txq_wdp_stage_valid[pc]),
        .txq_wdp_stage_slot  (txq_wdp_stage_slot[pc]),
        .txq_wdp_stage_row   (txq_wdp_stage_row[pc]),
        .wdp_axi_wbuf_rd_en  (wdp_axi_wbuf_rd_en[pc]),
        .wdp_axi_wbuf_rd_row (wdp_axi_wbuf_rd_row[pc]),
        .axi_wdp_wbuf_rd_data(axi_wdp_wbuf_rd_data[pc]),
        .pack_pc_grants      (pack_pc_grants[pc]),
        .dram_reset_n        (dram_reset_n),
        .phy_wr              (phy_wr[pc]),
        .wdp_busy            (wdp_busy[pc])
    );

    chw_rdp #(
        .SID_BITS(SID_BITS)
    ) u_rdp (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg_timing            (recfg_timing),
        .cfg_dp                (recfg_dp),
        .pack_pc_grants        (pack_pc_grants[pc]),
        .phy_rd_en             (phy_rd_en[pc]),
        .phy_rd                (phy_rd[pc]),
        .rdp_axi_rob_valid     (rdp_axi_rob_valid[pc]),
        .rdp_axi_rob_row       (rdp_axi_rob_row[pc]),
        .rdp_axi_rob_data      (rdp_axi_rob_data[pc]),
        .rdp_axi_rob_poison    (rdp_axi_rob_poison[pc]),
        .rdp_fill_valid        (rdp_fill_valid[pc]),
        .rdp_fill_row          (rdp_fill_row[pc]),
        .rdp_fill_half         (rdp_fill_half[pc]),
        .rdp_fill_data         (rdp_fill_data[pc]),
        .rdp_fill_uncorrectable(rdp_fill_uncorrectable[pc]),
        .dbi_state_reset       (recfg_dbi_reset),
        .rdp_csr_events        (rdp_csr_events[pc]),
        .rdp_busy              (rdp_busy[pc]),
        .rdp_train_valid       (rdp_train_valid[pc]),
        .rdp_train_index       (rdp_train_index[pc]),
        .rdp_train_data        (rdp_train_data[pc]),
        .rdp_train_ecc         (rdp_train_ecc[pc]),
        .rdp_train_error       (rdp_train_error[pc])
    );

  end

  // Command bus
  chw_slot_pack #(
      .SID_BITS(SID_BITS)
  ) u_slot_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_timing          (recfg_timing),
      .cfg_dp              (recfg_dp),
      .cfg_mode            (recfg_mode),
      .txq_pack_col_cand   (txq_pack_col_cand),
      .txq_pack_row_cand   (txq_row_cand_held),
      .pack_txq_col_grant  (pack_txq_col_grant),
      .pack_txq_row_grant  (pack_txq_row_grant),
      .refresh_pack_cand   (refresh_pack_cand),
      .refresh_pack_urgent (refresh_pack_urgent),
      .pack_refresh_grant  (pack_refresh_grant),
      .recfg_pack_row_cand (recfg_pack_row_cand),
      .pack_recfg_row_grant(pack_recfg_row_grant),
      .recfg_pack_mrs_cand (recfg_pack_mrs_cand),
      .pack_recfg_mrs_grant(pack_recfg_mrs_grant),
      .train_pack_row_cand (maint_pack_row_cand),
      .train_pack_col_cand (train_pack_col_cand),
      .pack_train_row_grant(pack_maint_row_grant),
      .pack_train_col_grant(pack_train_col_grant),
      .pack_train_rfc_busy (pack_train_rfc_busy),
      .pwr_pack_cand       (pwr_pack_cand),
      .pwr_pack_exit       (pwr_pack_exit),
      .pack_pwr_grant      (pack_pwr_grant),
      .pack_pc_grants      (pack_pc_grants),
      .pack_bank_open      (pack_bank_open),
      .pack_txq_ready      (pack_txq_ready),
      .pack_chan_busy      (pack_chan_busy),
      .phy_cmd             (phy_cmd)
  );

  chw_refresh #(
      .SID_BITS(SID_BITS)
  ) u_refresh (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_refresh             (csr_refresh),
      .cfg_timing              (recfg_timing),
      .cfg_arfm_level          (recfg_arfm_level),
      .pack_pc_grants          (pack_pc_grants),
      .txq_refresh_bank_demand (txq_refresh_bank_demand),
      .pack_bank_open          (pack_bank_open),
      .refresh_txq_bank_hold   (refresh_txq_bank_hold),
      .refresh_txq_act_block   (refresh_txq_act_block),
      .refresh_pack_cand       (refresh_pack_cand),
      .refresh_pack_urgent     (refresh_pack_urgent),
      .pack_refresh_grant      (pack_refresh_grant),
      .recfg_refresh_hold      (recfg_refresh_hold),
      .recfg_refresh_enable    (recfg_refresh_enable),
      .refresh_recfg_idle      (refresh_recfg_idle),
      .recfg_refresh_drain     (recfg_refresh_drain),
      .refresh_recfg_raa_zero  (refresh_recfg_raa_zero),
      .pwr_refresh_self_refresh(pwr_refresh_self_refresh),
      .pwr_refresh_power_down  (pwr_refresh_power_down),
      .pwr_refresh_raa_clear   (pwr_refresh_raa_clear),
      .refresh_csr_debt_alarm  (refresh_csr_debt_alarm)
  );

  // Power states
  logic axi_pwr_wake;
  logic axi_pwr_busy;
  logic txq_pwr_idle;
  logic refresh_pwr_pending;
  logic recfg_pwr_pending;

  assign axi_pwr_wake = (|s_axi_arvalid) || (|s_axi_awvalid) || (|s_axi_wvalid);
  assign axi_pwr_busy = axi_busy[0] || axi_busy[1];
  assign txq_pwr_idle = txq_recfg_idle && (txq_refresh_bank_demand[0] == '0) &&
      (txq_refresh_bank_demand[1] == '0);
  assign refresh_pwr_pending = refresh_pack_cand[0].valid || refresh_pack_cand[1].valid;
  assign recfg_pwr_pending = recfg_busy || recfg_txq_quiesce || recfg_refresh_hold ||
      recfg_refresh_drain;

  chw_pwr u_pwr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_pwr                 (csr_pwr),
      .cfg_timing              (recfg_timing),
      .cfg_refresh             (csr_refresh),
      .cfg_mode                (recfg_mode),
      .csr_pwr_sr_enter        (csr_pwr_sr_enter),
      .csr_pwr_sr_exit         (csr_pwr_sr_exit),
      .recfg_pwr_init_done     (recfg_init_done),
      .axi_pwr_wake            (axi_pwr_wake),
      .axi_pwr_busy            (axi_pwr_busy),
      .txq_pwr_idle            (txq_pwr_idle),
      .dp_pwr_idle             (dp_recfg_idle),
      .refresh_pwr_pending     (refresh_pwr_pending),
      .recfg_pwr_pending       (recfg_pwr_pending),
      .train_pwr_pending       (train_pwr_pending),
      .pack_bank_open          (pack_bank_open),
      .pwr_txq_hold            (pwr_txq_hold),
      .pwr_pack_row_cand       (pwr_pack_row_cand),
      .pack_pwr_row_grant      (pack_pwr_row_grant),
      .pwr_pack_cand           (pwr_pack_cand),
      .pwr_pack_exit           (pwr_pack_exit),
      .pack_pwr_grant          (pack_pwr_grant),
      .pwr_refresh_self_refresh(pwr_refresh_self_refresh),
      .pwr_refresh_power_down  (pwr_refresh_power_down),
      .pwr_refresh_raa_clear   (pwr_refresh_raa_clear),
      .pwr_train_state         (pwr_train_state),
      .pwr_train_entry         (pwr_train_entry),
      .pwr_csr_status          (pwr_csr_status)
  );

  chw_train #(
      .SID_BITS(SID_BITS)
  ) u_train (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_train            (csr_train),
      .cfg_map              (csr_map),
      .cfg_timing           (recfg_timing),
      .cfg_dp               (recfg_dp),
      .cfg_mode             (recfg_mode),
      .csr_train_wdqs_req   (csr_train_wdqs_req),
      .csr_train_deskew_req (csr_train_deskew_req),
      .recfg_train_init_done(recfg_train_init_done),
      .train_recfg_mr8_req  (train_recfg_mr8_req),
      .train_recfg_wdqs2ck  (train_recfg_wdqs2ck),
      .train_recfg_active   (train_recfg_active),
      .recfg_train_mr8_ack  (recfg_train_mr8_ack),
      .recfg_train_block    (recfg_train_block),
      .train_recfg_init_hold(train_recfg_init_hold),
      .train_txq_hold       (train_txq_hold),
      .txq_train_idle       (dp_train_idle),
      .txq_train_bank_wait  (txq_train_bank_wait),
      .refresh_train_urgent (refresh_train_urgent),
      .refresh_train_act_block(refresh_train_act_block),
      .pwr_train_state      (pwr_train_state),
      .pwr_train_entry      (pwr_train_entry),
      .train_pwr_pending    (train_pwr_pending),
      .train_pack_row_cand  (train_pack_row_cand),
      .pack_train_row_grant (pack_train_row_grant),
      .train_pack_col_cand  (train_pack_col_cand),
      .pack_train_col_grant (pack_train_col_grant),
      .pack_train_rfc_busy  (pack_train_rfc_busy),
      .pack_bank_open       (pack_bank_open),
      .rdp_train_valid      (rdp_train_valid),
      .rdp_train_index      (rdp_train_index),
      .rdp_train_data       (rdp_train_data),
      .rdp_train_ecc        (rdp_train_ecc),
      .phy_derr             (phy_derr),
      .csr_delay            (csr_delay),
      .train_phy_delay      (phy_delay),
      .train_csr_derr       (train_csr_derr),
      .train_csr_status     (train_csr_status),
      .train_csr_result     (train_csr_result)
  );

  assign txq_recfg_idle = txq_pc_idle[0] && txq_pc_idle[1];
  assign dp_recfg_idle = !(wdp_busy[0] || wdp_busy[1] || rdp_busy[0] || rdp_busy[1]);

endmodule
