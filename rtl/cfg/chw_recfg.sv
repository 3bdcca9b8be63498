// Reconfiguration: one sequencer lane per channel and the ARFM coordinator
module chw_recfg
  import chw_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    localparam int NUM_PORTS = 2 * NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  timing_t                         csr_shadow_timing,
    input  logic    [            15:0][7:0] csr_mr_shadow        [NUM_CHANNELS],
    input  logic                            csr_ecc_enable,
    input  logic                            csr_fill_enable,
    input  logic                            csr_init_req,
    input  logic    [NUM_CHANNELS-1:0]      csr_update_req,
    input  logic                            csr_arfm_req,
    input  logic    [             1:0]      csr_arfm_level,
    output logic                            recfg_csr_init_done,
    output logic    [NUM_CHANNELS-1:0]      recfg_csr_update_busy,
    output logic                            recfg_csr_arfm_busy,

    // Channel configuration
    output timing_t          recfg_timing    [NUM_CHANNELS],
    output dp_cfg_t          recfg_dp        [NUM_CHANNELS],
    output logic       [1:0] recfg_arfm_level,
    output chan_mode_e       recfg_mode      [NUM_CHANNELS],

    // Queues, refresh and data path
    output logic recfg_txq_quiesce     [NUM_CHANNELS],
    input  logic txq_recfg_idle        [NUM_CHANNELS],
    output logic recfg_refresh_enable  [NUM_CHANNELS],
    output logic recfg_refresh_hold    [NUM_CHANNELS],
    input  logic refresh_recfg_idle    [NUM_CHANNELS],
    output logic recfg_refresh_drain   [NUM_CHANNELS],
    input  logic refresh_recfg_raa_zero[NUM_CHANNELS],
    input  logic pack_chan_busy        [NUM_CHANNELS],
    input  logic dp_recfg_idle         [NUM_CHANNELS],

    // Command path
    output row_cand_t recfg_pack_row_cand [NUM_CHANNELS][2],
    input  logic      pack_recfg_row_grant[NUM_CHANNELS][2],
    output col_cand_t recfg_pack_mrs_cand [NUM_CHANNELS],
    input  logic      pack_recfg_mrs_grant[NUM_CHANNELS],
    output logic      recfg_dbi_reset     [NUM_CHANNELS],

    // Training
    input logic train_recfg_mr8_req[NUM_CHANNELS],
    input logic train_recfg_wdqs2ck[NUM_CHANNELS],
    output logic recfg_train_mr8_ack[NUM_CHANNELS],
    output logic recfg_train_block[NUM_CHANNELS],
    input logic train_recfg_active[NUM_CHANNELS],
    input logic train_recfg_init_hold[NUM_CHANNELS],
    output logic recfg_train_init_done[NUM_CHANNELS],

    // Ports and device
    output logic recfg_axi_fill_req [   NUM_PORTS],
    input  logic axi_recfg_fill_done[   NUM_PORTS],
    output logic recfg_axi_open     [   NUM_PORTS],
    output logic dram_reset_n       [NUM_CHANNELS]
);

  logic [NUM_CHANNELS-1:0] lane_open;
  logic [NUM_CHANNELS-1:0] lane_drained;
  logic [NUM_CHANNELS-1:0] lane_written;
  logic arfm_start;
  logic arfm_write;
  logic arfm_commit;
  logic [1:0] level_target;
  logic init_seen_q;
  logic init_start;

  // Initialization request, first cycle only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (csr_init_req) begin
      init_seen_q <= 1'b1;
    end
  end

  assign init_start = csr_init_req && !init_seen_q;

  chw_recfg_arfm #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_arfm (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_req    (init_start),
      .all_open    (recfg_csr_init_done),
      .arfm_req    (csr_arfm_req),
      .arfm_level  (csr_arfm_level),
      .lane_drained(lane_drained),
      .lane_written(lane_written),
      .arfm_start  (arfm_start),
      .arfm_write  (arfm_write),
      .arfm_commit (arfm_commit),
      .level_active(recfg_arfm_level),
      .level_target(level_target),
      .arfm_busy   (recfg_csr_arfm_busy)
  );

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_lane
    logic fill_req [2];
    logic fill_done[2];
    logic axi_open [2];

    assign fill_done[0] = axi_recfg_fill_done[2*ch];
    assign fill_done[1] = axi_recfg_fill_done[2*ch+1];
    assign recfg_axi_fill_req[2*ch] = fill_req[0];
    assign recfg_axi_fill_req[2*ch+1] = fill_req[1];
    assign recfg_axi_open[2*ch] = axi_open[0];
    assign recfg_axi_open[2*ch+1] = axi_open[1];

    chw_recfg_lane u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .shadow_timing    (csr_shadow_timing),
        .mr_shadow        (csr_mr_shadow[ch]),
        .ecc_enable       (csr_ecc_enable),
        .fill_enable      (csr_fill_enable),
        .init_req         (csr_init_req),
        .update_req       (csr_update_req[ch]),
        .arfm_start       (arfm_start),
        .arfm_write       (arfm_write),
        .arfm_commit      (arfm_commit),
        .arfm_level_active(recfg_arfm_level),
        .arfm_level_target(level_target),
        .arfm_drained     (lane_drained[ch]),
        .arfm_written     (lane_written[ch]),
        .lane_open        (lane_open[ch]),
        .update_busy      (recfg_csr_update_busy[ch]),
        .timing           (recfg_timing[ch]),
        .dp               (recfg_dp[ch]),
        .mode             (recfg_mode[ch]),
        .txq_quiesce      (recfg_txq_quiesce[ch]),
        .txq_idle         (txq_recfg_idle[ch]),
        .refresh_enable   (recfg_refresh_enable[ch]),
        .refresh_hold     (recfg_refresh_hold[ch]),
        .refresh_idle     (refresh_recfg_idle[ch]),
        .refresh_drain    (recfg_refresh_drain[ch]),
        .refresh_raa_zero (refresh_recfg_raa_zero[ch]),
        .chan_busy        (pack_chan_busy[ch]),
        .dp_idle          (dp_recfg_idle[ch]),
        .row_cand         (recfg_pack_row_cand[ch]),
        .row_grant        (pack_recfg_row_grant[ch]),
        .mrs_cand         (recfg_pack_mrs_cand[ch]),
        .mrs_grant        (pack_recfg_mrs_grant[ch]),
        .dbi_reset        (recfg_dbi_reset[ch]),
        .train_mr8_req    (train_recfg_mr8_req[ch]),
        .train_wdqs2ck    (train_recfg_wdqs2ck[ch]),
        .train_mr8_ack    (recfg_train_mr8_ack[ch]),
        .train_block      (recfg_train_block[ch]),
        .train_active     (train_recfg_active[ch]),
        .train_init_hold  (train_recfg_init_hold[ch]),
        .train_init_done  (recfg_train_init_done[ch]),
        .fill_req         (fill_req),
        .fill_done        (fill_done),
        .axi_open         (axi_open),
        .dram_reset_n     (dram_reset_n[ch])
    );
  end

  assign recfg_csr_init_done = (lane_open == '1);

endmodule
