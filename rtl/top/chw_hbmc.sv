// Chippewa-HBMC top: one AXI4 port per pseudo channel, one APB4 register
// port, and one PHY frame per HBM3 channel. The register block and the
// reconfiguration sequencer are shared; everything else is per channel.
module chw_hbmc
  import chw_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int SID_BITS = 2,
    parameter int QUEUE_DEPTH = 64,
    localparam int NUM_PORTS = 2 * NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // AXI4, port p = channel p/2, PC p%2
    input  axi_ax_t                 s_axi_aw     [NUM_PORTS],
    input  logic    [NUM_PORTS-1:0] s_axi_awvalid,
    output logic    [NUM_PORTS-1:0] s_axi_awready,
    input  axi_w_t                  s_axi_w      [NUM_PORTS],
    input  logic    [NUM_PORTS-1:0] s_axi_wvalid,
    output logic    [NUM_PORTS-1:0] s_axi_wready,
    output axi_b_t                  s_axi_b      [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] s_axi_bvalid,
    input  logic    [NUM_PORTS-1:0] s_axi_bready,
    input  axi_ax_t                 s_axi_ar     [NUM_PORTS],
    input  logic    [NUM_PORTS-1:0] s_axi_arvalid,
    output logic    [NUM_PORTS-1:0] s_axi_arready,
    output axi_r_t                  s_axi_r      [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] s_axi_rvalid,
    input  logic    [NUM_PORTS-1:0] s_axi_rready,

    // APB4 registers
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [APB_ADDR_BITS-1:0] paddr,
    input  logic [APB_DATA_BITS-1:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [APB_DATA_BITS-1:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq,

    // PHY frame
    output phy_cmd_t                      phy_cmd    [NUM_CHANNELS],
    output phy_wr_t                       phy_wr     [   NUM_PORTS],
    output logic       [UI_PER_CYCLE-1:0] phy_rd_en  [   NUM_PORTS],
    input  phy_rd_t                       phy_rd     [   NUM_PORTS],
    input  logic       [CK_PER_CYCLE-1:0] phy_aerr   [NUM_CHANNELS],
    input  logic       [CK_PER_CYCLE-1:0] phy_derr   [   NUM_PORTS],
    output phy_delay_t                    phy_delay  [   NUM_PORTS],
    output logic       [NUM_CHANNELS-1:0] phy_reset_n
);

  logic rst_sync_n;

  // Configuration and status
  timing_t                      csr_shadow_timing;
  logic         [15:0][7:0]     csr_mr_shadow           [NUM_CHANNELS];
  logic                         csr_ecc_enable;
  logic                         csr_fill_enable;
  logic                         csr_init_req;
  logic         [NUM_CHANNELS-1:0] csr_update_req;
  logic                         csr_arfm_req;
  logic         [1:0]           csr_arfm_level;
  logic                         recfg_csr_init_done;
  logic         [NUM_CHANNELS-1:0] recfg_csr_update_busy;
  logic                         recfg_csr_arfm_busy;
  map_cfg_t                     csr_map                 [NUM_PORTS];
  sched_cfg_t                   csr_sched;
  refresh_cfg_t                 csr_refresh;
  phy_delay_t                   csr_delay               [NUM_CHANNELS][2];
  logic         [CK_PER_CYCLE-1:0] channel_derr         [NUM_CHANNELS][2];

  // Reconfiguration lanes
  timing_t                      recfg_timing            [NUM_CHANNELS];
  dp_cfg_t                      recfg_dp                [NUM_CHANNELS];
  logic         [1:0]           recfg_arfm_level;
  chan_mode_e                   recfg_mode              [NUM_CHANNELS];
  logic                         recfg_txq_quiesce       [NUM_CHANNELS];
  logic                         txq_recfg_idle          [NUM_CHANNELS];
  logic                         recfg_refresh_hold      [NUM_CHANNELS];
  logic                         refresh_recfg_idle      [NUM_CHANNELS];
  logic                         recfg_refresh_drain     [NUM_CHANNELS];
  logic                         refresh_recfg_raa_zero  [NUM_CHANNELS];
  row_cand_t                    recfg_pack_row_cand     [NUM_CHANNELS][2];
  logic                         pack_recfg_row_grant    [NUM_CHANNELS][2];
  col_cand_t                    recfg_pack_mrs_cand     [NUM_CHANNELS];
  logic                         pack_recfg_mrs_grant    [NUM_CHANNELS];
  logic                         pack_chan_busy          [NUM_CHANNELS];
  logic                         dp_recfg_idle           [NUM_CHANNELS];
  logic                         recfg_dbi_reset         [NUM_CHANNELS];
  logic                         recfg_axi_fill_req      [NUM_PORTS];
  logic                         axi_recfg_fill_done     [NUM_PORTS];
  logic                         recfg_axi_open          [NUM_PORTS];
  logic                         dram_reset_n            [NUM_CHANNELS];

  // Training
  train_cfg_t                   csr_train;
  logic         [NUM_CHANNELS-1:0] csr_train_wdqs_req;
  logic         [NUM_PORTS-1:0] csr_train_deskew_req;
  train_status_t                train_csr_status        [NUM_CHANNELS];
  train_result_t                train_csr_result        [NUM_PORTS];
  train_result_t                channel_train_result    [NUM_CHANNELS][2];
  logic                         recfg_csr_fill_done;
  logic                         recfg_refresh_enable    [NUM_CHANNELS];
  logic                         train_recfg_mr8_req     [NUM_CHANNELS];
  logic                         train_recfg_wdqs2ck     [NUM_CHANNELS];
  logic                         train_recfg_active      [NUM_CHANNELS];
  logic                         recfg_train_mr8_ack     [NUM_CHANNELS];
  logic                         recfg_train_block       [NUM_CHANNELS];
  logic                         train_recfg_init_hold   [NUM_CHANNELS];
  logic                         recfg_train_init_done   [NUM_CHANNELS];
  logic         [CK_PER_CYCLE-1:0] channel_csr_derr     [NUM_CHANNELS][2];

  // Power states
  pwr_cfg_t                     csr_pwr;
  logic         [NUM_CHANNELS-1:0] csr_pwr_sr_enter;
  logic         [NUM_CHANNELS-1:0] csr_pwr_sr_exit;
  pwr_status_t                  pwr_csr_status          [NUM_CHANNELS];
  logic         [NUM_CHANNELS-1:0] recfg_channel_busy;

  // Events
  rd_events_t                   rdp_csr_events          [NUM_PORTS];
  logic                         axi_csr_decerr          [NUM_PORTS];
  logic         [1:0]           refresh_csr_debt_alarm  [NUM_CHANNELS];

  // Per-channel views of per-port outputs
  axi_b_t                       channel_axi_b           [NUM_CHANNELS][2];
  axi_r_t                       channel_axi_r           [NUM_CHANNELS][2];
  logic                         channel_fill_done       [NUM_CHANNELS][2];
  rd_events_t                   channel_rd_events       [NUM_CHANNELS][2];
  logic                         channel_decerr          [NUM_CHANNELS][2];
  phy_wr_t                      channel_phy_wr          [NUM_CHANNELS][2];
  logic         [UI_PER_CYCLE-1:0] channel_phy_rd_en    [NUM_CHANNELS][2];
  phy_delay_t                   channel_phy_delay       [NUM_CHANNELS][2];

  chw_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  chw_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SID_BITS    (SID_BITS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .csr_shadow_timing     (csr_shadow_timing),
      .csr_mr_shadow         (csr_mr_shadow),
      .csr_ecc_enable        (csr_ecc_enable),
      .csr_fill_enable       (csr_fill_enable),
      .csr_init_req          (csr_init_req),
      .csr_update_req        (csr_update_req),
      .csr_arfm_req          (csr_arfm_req),
      .csr_arfm_level        (csr_arfm_level),
      .recfg_csr_init_done   (recfg_csr_init_done),
      .recfg_csr_update_busy (recfg_csr_update_busy),
      .recfg_csr_arfm_busy   (recfg_csr_arfm_busy),
      .recfg_csr_fill_done   (recfg_csr_fill_done),
      .csr_map               (csr_map),
      .csr_sched             (csr_sched),
      .csr_refresh           (csr_refresh),
      .csr_delay             (csr_delay),
      .csr_train             (csr_train),
      .csr_train_wdqs_req    (csr_train_wdqs_req),
      .csr_train_deskew_req  (csr_train_deskew_req),
      .train_csr_status      (train_csr_status),
      .train_csr_result      (train_csr_result),
      .csr_pwr               (csr_pwr),
      .csr_pwr_sr_enter      (csr_pwr_sr_enter),
      .csr_pwr_sr_exit       (csr_pwr_sr_exit),
      .pwr_csr_status        (pwr_csr_status),
      .rdp_csr_events        (rdp_csr_events),
      .axi_csr_decerr        (axi_csr_decerr),
      .phy_aerr              (phy_aerr),
      .phy_derr              (channel_csr_derr),
      .refresh_csr_debt_alarm(refresh_csr_debt_alarm),
      .irq                   (irq)
  );

  always_comb begin
    recfg_csr_fill_done = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      recfg_csr_fill_done &= axi_recfg_fill_done[port];
    end
  end


  chw_recfg #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_recfg (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .csr_shadow_timing     (csr_shadow_timing),
      .csr_mr_shadow         (csr_mr_shadow),
      .csr_ecc_enable        (csr_ecc_enable),
      .csr_fill_enable       (csr_fill_enable),
      .csr_init_req          (csr_init_req),
      .csr_update_req        (csr_update_req),
      .csr_arfm_req          (csr_arfm_req),
      .csr_arfm_level        (csr_arfm_level),
      .recfg_csr_init_done   (recfg_csr_init_done),
      .recfg_csr_update_busy (recfg_csr_update_busy),
      .recfg_csr_arfm_busy   (recfg_csr_arfm_busy),
      .recfg_timing          (recfg_timing),
      .recfg_dp              (recfg_dp),
      .recfg_arfm_level      (recfg_arfm_level),
      .recfg_mode            (recfg_mode),
      .recfg_txq_quiesce     (recfg_txq_quiesce),
      .txq_recfg_idle        (txq_recfg_idle),
      .recfg_refresh_hold    (recfg_refresh_hold),
      .recfg_refresh_enable  (recfg_refresh_enable),
      .refresh_recfg_idle    (refresh_recfg_idle),
      .recfg_refresh_drain   (recfg_refresh_drain),
      .refresh_recfg_raa_zero(refresh_recfg_raa_zero),
      .recfg_pack_row_cand   (recfg_pack_row_cand),
      .pack_recfg_row_grant  (pack_recfg_row_grant),
      .recfg_pack_mrs_cand   (recfg_pack_mrs_cand),
      .pack_recfg_mrs_grant  (pack_recfg_mrs_grant),
      .pack_chan_busy        (pack_chan_busy),
      .dp_recfg_idle         (dp_recfg_idle),
      .train_recfg_mr8_req   (train_recfg_mr8_req),
      .train_recfg_wdqs2ck   (train_recfg_wdqs2ck),
      .recfg_train_mr8_ack   (recfg_train_mr8_ack),
      .recfg_train_block     (recfg_train_block),
      .train_recfg_active    (train_recfg_active),
      .train_recfg_init_hold (train_recfg_init_hold),
      .recfg_train_init_done (recfg_train_init_done),
      .recfg_dbi_reset       (recfg_dbi_reset),
      .recfg_axi_fill_req    (recfg_axi_fill_req),
      .axi_recfg_fill_done   (axi_recfg_fill_done),
      .recfg_axi_open        (recfg_axi_open),
      .dram_reset_n          (dram_reset_n)
  );

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    localparam int P0 = 2 * ch;
    localparam int P1 = 2 * ch + 1;

    chw_channel #(
        .SID_BITS   (SID_BITS),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_channel (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .s_axi_aw              ('{s_axi_aw[P0], s_axi_aw[P1]}),
        .s_axi_awvalid         (s_axi_awvalid[P1:P0]),
        .s_axi_awready         (s_axi_awready[P1:P0]),
        .s_axi_w               ('{s_axi_w[P0], s_axi_w[P1]}),
        .s_axi_wvalid          (s_axi_wvalid[P1:P0]),
        .s_axi_wready          (s_axi_wready[P1:P0]),
        .s_axi_b               (channel_axi_b[ch]),
        .s_axi_bvalid          (s_axi_bvalid[P1:P0]),
        .s_axi_bready          (s_axi_bready[P1:P0]),
        .s_axi_ar              ('{s_axi_ar[P0], s_axi_ar[P1]}),
        .s_axi_arvalid         (s_axi_arvalid[P1:P0]),
        .s_axi_arready         (s_axi_arready[P1:P0]),
        .s_axi_r               (channel_axi_r[ch]),
        .s_axi_rvalid          (s_axi_rvalid[P1:P0]),
        .s_axi_rready          (s_axi_rready[P1:P0]),
        .csr_map               ('{csr_map[P0], csr_map[P1]}),
        .csr_sched             (csr_sched),
        .csr_refresh           (csr_refresh),
        .recfg_timing          (recfg_timing[ch]),
        .recfg_dp              (recfg_dp[ch]),
        .recfg_mode            (recfg_mode[ch]),
        .recfg_arfm_level      (recfg_arfm_level),
        .csr_pwr               (csr_pwr),
        .recfg_txq_quiesce     (recfg_txq_quiesce[ch]),
        .txq_recfg_idle        (txq_recfg_idle[ch]),
        .recfg_refresh_hold    (recfg_refresh_hold[ch]),
        .recfg_refresh_enable  (recfg_refresh_enable[ch]),
        .refresh_recfg_idle    (refresh_recfg_idle[ch]),
        .recfg_refresh_drain   (recfg_refresh_drain[ch]),
        .refresh_recfg_raa_zero(refresh_recfg_raa_zero[ch]),
        .recfg_pack_row_cand   (recfg_pack_row_cand[ch]),
        .pack_recfg_row_grant  (pack_recfg_row_grant[ch]),
        .recfg_pack_mrs_cand   (recfg_pack_mrs_cand[ch]),
        .pack_recfg_mrs_grant  (pack_recfg_mrs_grant[ch]),
        .pack_chan_busy        (pack_chan_busy[ch]),
        .dp_recfg_idle         (dp_recfg_idle[ch]),
        .recfg_dbi_reset       (recfg_dbi_reset[ch]),
        .recfg_axi_fill_req    ('{recfg_axi_fill_req[P0], recfg_axi_fill_req[P1]}),
        .axi_recfg_fill_done   (channel_fill_done[ch]),
        .recfg_axi_open        ('{recfg_axi_open[P0], recfg_axi_open[P1]}),
        .dram_reset_n          (dram_reset_n[ch]),
        .csr_train             (csr_train),
        .csr_train_wdqs_req    (csr_train_wdqs_req[ch]),
        .csr_train_deskew_req  (csr_train_deskew_req[P1:P0]),
        .csr_delay             (csr_delay[ch]),
        .recfg_train_init_done (recfg_train_init_done[ch]),
        .train_recfg_mr8_req   (train_recfg_mr8_req[ch]),
        .train_recfg_wdqs2ck   (train_recfg_wdqs2ck[ch]),
        .train_recfg_active    (train_recfg_active[ch]),
        .recfg_train_mr8_ack   (recfg_train_mr8_ack[ch]),
        .recfg_train_block     (recfg_train_block[ch]),
        .train_recfg_init_hold (train_recfg_init_hold[ch]),
        .train_csr_status      (train_csr_status[ch]),
        .train_csr_result      (channel_train_result[ch]),
        .recfg_init_done       (recfg_csr_init_done),
        .recfg_busy            (recfg_channel_busy[ch]),
        .csr_pwr_sr_enter      (csr_pwr_sr_enter[ch]),
        .csr_pwr_sr_exit       (csr_pwr_sr_exit[ch]),
        .pwr_csr_status        (pwr_csr_status[ch]),
        .rdp_csr_events        (channel_rd_events[ch]),
        .axi_csr_decerr        (channel_decerr[ch]),
        .refresh_csr_debt_alarm(refresh_csr_debt_alarm[ch]),
        .phy_cmd               (phy_cmd[ch]),
        .phy_wr                (channel_phy_wr[ch]),
        .phy_rd_en             (channel_phy_rd_en[ch]),
        .phy_rd                ('{phy_rd[P0], phy_rd[P1]}),
        .phy_derr              (channel_derr[ch]),
        .phy_delay             (channel_phy_delay[ch]),
        .train_csr_derr        (channel_csr_derr[ch])
    );


    // Per-PC outputs back to port order
    for (genvar pc = 0; pc < 2; pc++) begin : g_port
      assign s_axi_b[P0+pc] = channel_axi_b[ch][pc];
      assign s_axi_r[P0+pc] = channel_axi_r[ch][pc];
      assign axi_recfg_fill_done[P0+pc] = channel_fill_done[ch][pc];
      assign rdp_csr_events[P0+pc] = channel_rd_events[ch][pc];
      assign axi_csr_decerr[P0+pc] = channel_decerr[ch][pc];
      assign phy_wr[P0+pc] = channel_phy_wr[ch][pc];
      assign phy_rd_en[P0+pc] = channel_phy_rd_en[ch][pc];
      assign phy_delay[P0+pc] = channel_phy_delay[ch][pc];
      assign train_csr_result[P0+pc] = channel_train_result[ch][pc];
      assign channel_derr[ch][pc] = phy_derr[P0+pc];
    end

    assign phy_reset_n[ch] = dram_reset_n[ch];
    assign recfg_channel_busy[ch] = recfg_csr_update_busy[ch] || recfg_csr_arfm_busy;
  end

endmodule
