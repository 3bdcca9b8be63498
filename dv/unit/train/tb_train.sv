// Training engine in a channel of its own: chw_train with the slot packer,
// refresh, the reconfiguration lane and both data paths, against the HBM3
// channel model with an eye per deskew group and a WDQS edge per PC. The
// queues are a stub that is busy at random and drains under a hold. Expected
// codes come from a reference sweep over the eyes written here. For the
// alignment from any start code the testbench drives DERR from a phase
// detector of its own, which repeats every CK of delay like the device's.
module tb_train #(
    parameter int SID_BITS = 2
);

  import chw_pkg::*;
  import chw_csr_pkg::*;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int NUM_PCS = 2;

  typedef struct {
    int low;
    int high;
  } eye_t;

  typedef struct {
    bit ok;
    bit write_fail;
    bit read_fail;
    int wr;
    int rd;
  } group_expect_t;

  typedef struct {
    int cycle;
    train_result_t result;
  } report_t;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  string scenario;

  // Registers as the register block would hold them
  train_cfg_t cfg_train;
  map_cfg_t cfg_map[NUM_PCS];
  phy_delay_t csr_delay[NUM_PCS];
  refresh_cfg_t cfg_refresh;
  logic [15:0][7:0] mr_shadow[1];
  logic ecc_enable;
  logic init_req;
  logic [0:0] update_req;
  logic wdqs_req;
  logic [1:0] deskew_req;
  pwr_state_e pwr_state;
  logic pwr_entry;

  // Reconfiguration lane
  logic recfg_init_done;
  logic [0:0] recfg_update_busy;
  logic recfg_arfm_busy;
  timing_t recfg_timing[1];
  dp_cfg_t recfg_dp[1];
  logic [1:0] recfg_arfm_level;
  chan_mode_e recfg_mode[1];
  logic recfg_txq_quiesce[1];
  logic txq_recfg_idle[1];
  logic recfg_refresh_enable[1];
  logic recfg_refresh_hold[1];
  logic refresh_recfg_idle[1];
  logic recfg_refresh_drain[1];
  logic refresh_recfg_raa_zero[1];
  logic pack_chan_busy[1];
  logic dp_recfg_idle[1];
  row_cand_t recfg_pack_row_cand[1][NUM_PCS];
  logic pack_recfg_row_grant[1][NUM_PCS];
  col_cand_t recfg_pack_mrs_cand[1];
  logic pack_recfg_mrs_grant[1];
  logic recfg_dbi_reset[1];
  logic train_recfg_mr8_req[1];
  logic train_recfg_wdqs2ck[1];
  logic recfg_train_mr8_ack[1];
  logic recfg_train_block[1];
  logic train_recfg_active[1];
  logic train_recfg_init_hold[1];
  logic recfg_train_init_done[1];
  logic recfg_axi_fill_req[NUM_PCS];
  logic axi_recfg_fill_done[NUM_PCS];
  logic recfg_axi_open[NUM_PCS];
  logic dram_reset_n[1];

  // Command path
  col_cand_t [1:0] txq_pack_col_cand[NUM_PCS];
  row_cand_t txq_pack_row_cand[NUM_PCS];
  logic [1:0] pack_txq_col_grant[NUM_PCS];
  logic pack_txq_row_grant[NUM_PCS];
  row_cand_t refresh_pack_cand[NUM_PCS];
  logic refresh_pack_urgent[NUM_PCS];
  logic pack_refresh_grant[NUM_PCS];
  row_cand_t train_pack_row_cand[NUM_PCS];
  col_cand_t train_pack_col_cand[NUM_PCS];
  logic pack_train_row_grant[NUM_PCS];
  logic pack_train_col_grant[NUM_PCS];
  logic pack_train_rfc_busy[NUM_PCS];
  logic pack_pwr_grant;
  pc_grants_t pack_pc_grants[NUM_PCS];
  logic [MAX_BANKS-1:0] pack_bank_open[NUM_PCS];
  phy_cmd_t phy_cmd;

  // Refresh
  logic [MAX_BANKS-1:0] refresh_txq_bank_hold[NUM_PCS];
  logic [MAX_BANKS-1:0] refresh_txq_act_block[NUM_PCS];
  logic [MAX_BANKS-1:0] txq_refresh_bank_demand[NUM_PCS];
  logic [1:0] refresh_csr_debt_alarm;

  // Data paths
  phy_wr_t wdp_wr[NUM_PCS];
  phy_wr_t phy_wr[NUM_PCS];
  logic [UI_PER_CYCLE-1:0] phy_rd_en[NUM_PCS];
  phy_rd_t model_rd[NUM_PCS];
  phy_rd_t phy_rd[NUM_PCS];
  logic wdp_busy[NUM_PCS];
  logic rdp_busy[NUM_PCS];
  logic rdp_train_valid[NUM_PCS];
  qidx_t rdp_train_index[NUM_PCS];
  logic [BURST_BYTES*8-1:0] rdp_train_data[NUM_PCS];
  logic [BURST_UI*ECC_BITS-1:0] rdp_train_ecc[NUM_PCS];

  // Training
  logic train_txq_hold[NUM_PCS];
  logic txq_idle[NUM_PCS];
  logic txq_train_idle[NUM_PCS];
  logic txq_train_bank_wait[NUM_PCS];
  logic refresh_train_urgent[NUM_PCS];
  logic refresh_train_act_block[NUM_PCS];
  logic [2:0] train_csr_derr[NUM_PCS];
  logic train_pwr_pending;
  logic [2:0] phy_aerr;
  logic [2:0] model_derr[NUM_PCS];
  logic [2:0] derr_noise[NUM_PCS];
  logic [2:0] phy_derr[NUM_PCS];
  phy_delay_t train_phy_delay[NUM_PCS];
  train_status_t train_csr_status;
  train_result_t train_csr_result[NUM_PCS];

  // Testbench state
  eye_t write_eye[NUM_PCS][DESKEW_GROUPS];
  eye_t read_eye[NUM_PCS][DESKEW_GROUPS];
  // Read eyes applied by the testbench instead of the model, with each
  // off-eye pin received low, and a read eye of each DBI pin of its own
  bit read_stuck;
  eye_t dbi_read_eye[NUM_PCS][DBI_BITS];
  eye_t dbi_write_eye[NUM_PCS][DBI_BITS];
  int wdqs_edge[NUM_PCS];
  // Codes per CK of the testbench's phase detector, 0 for the model's
  // single edge
  int wdqs_period;
  int edge_noise_band;
  int edge_noise_percent;
  logic [2:0] detector_derr[NUM_PCS];
  report_t reports[NUM_PCS][$];
  int txq_busy_left[NUM_PCS];
  bit txq_traffic;
  bit bank_requests;
  int bank_pick_left[NUM_PCS];
  logic bank_wait_before[NUM_PCS];
  int bank_waits[NUM_PCS];
  int derr_noise_percent;
  int windows[NUM_PCS];
  int derr_raw;
  int rfm_grants;
  int derr_logged;
  int open_rise_cycle;
  int aborted[NUM_PCS];
  int window_reads[NUM_PCS];
  int completed[NUM_PCS];
  int abort_run[NUM_PCS];
  int abandoned_after[NUM_PCS];
  longint hold_total;
  int hold_max;
  int hold_count[NUM_PCS];
  int gap_min;
  int gap_count[NUM_PCS];
  bit released[NUM_PCS];

  // ---------------------------------------------------------------------------
  // Design

  chw_recfg #(
      .NUM_CHANNELS(1)
  ) u_recfg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_shadow_timing     (TIMING_RESET),
      .csr_mr_shadow         (mr_shadow),
      .csr_ecc_enable        (ecc_enable),
      .csr_fill_enable       (1'b0),
      .csr_init_req          (init_req),
      .csr_update_req        (update_req),
      .csr_arfm_req          (1'b0),
      .csr_arfm_level        (2'd0),
      .recfg_csr_init_done   (recfg_init_done),
      .recfg_csr_update_busy (recfg_update_busy),
      .recfg_csr_arfm_busy   (recfg_arfm_busy),
      .recfg_timing          (recfg_timing),
      .recfg_dp              (recfg_dp),
      .recfg_arfm_level      (recfg_arfm_level),
      .recfg_mode            (recfg_mode),
      .recfg_txq_quiesce     (recfg_txq_quiesce),
      .txq_recfg_idle        (txq_recfg_idle),
      .recfg_refresh_enable  (recfg_refresh_enable),
      .recfg_refresh_hold    (recfg_refresh_hold),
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

  assign axi_recfg_fill_done = '{1'b1, 1'b1};
  assign txq_recfg_idle[0] = txq_idle[0] && txq_idle[1];
  assign dp_recfg_idle[0] = !(wdp_busy[0] || wdp_busy[1] || rdp_busy[0] || rdp_busy[1]);
  assign txq_pack_col_cand = '{default: '0};
  assign txq_pack_row_cand = '{default: '0};
  assign txq_refresh_bank_demand = '{default: '0};

  chw_slot_pack #(
      .SID_BITS(SID_BITS)
  ) u_slot_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_timing          (recfg_timing[0]),
      .cfg_dp              (recfg_dp[0]),
      .cfg_mode            (recfg_mode[0]),
      .txq_pack_col_cand   (txq_pack_col_cand),
      .txq_pack_row_cand   (txq_pack_row_cand),
      .pack_txq_col_grant  (pack_txq_col_grant),
      .pack_txq_row_grant  (pack_txq_row_grant),
      .refresh_pack_cand   (refresh_pack_cand),
      .refresh_pack_urgent (refresh_pack_urgent),
      .pack_refresh_grant  (pack_refresh_grant),
      .recfg_pack_row_cand (recfg_pack_row_cand[0]),
      .pack_recfg_row_grant(pack_recfg_row_grant[0]),
      .recfg_pack_mrs_cand (recfg_pack_mrs_cand[0]),
      .pack_recfg_mrs_grant(pack_recfg_mrs_grant[0]),
      .train_pack_row_cand (train_pack_row_cand),
      .train_pack_col_cand (train_pack_col_cand),
      .pack_train_row_grant(pack_train_row_grant),
      .pack_train_col_grant(pack_train_col_grant),
      .pack_train_rfc_busy (pack_train_rfc_busy),
      .pwr_pack_cand       ('0),
      .pwr_pack_exit       (1'b0),
      .pack_pwr_grant      (pack_pwr_grant),
      .pack_pc_grants      (pack_pc_grants),
      .pack_bank_open      (pack_bank_open),
      .pack_chan_busy      (pack_chan_busy[0]),
      .phy_cmd             (phy_cmd)
  );

  chw_refresh #(
      .SID_BITS(SID_BITS)
  ) u_refresh (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_refresh             (cfg_refresh),
      .cfg_timing              (recfg_timing[0]),
      .cfg_arfm_level          (recfg_arfm_level),
      .pack_pc_grants          (pack_pc_grants),
      .txq_refresh_bank_demand (txq_refresh_bank_demand),
      .pack_bank_open          (pack_bank_open),
      .refresh_txq_bank_hold   (refresh_txq_bank_hold),
      .refresh_txq_act_block   (refresh_txq_act_block),
      .refresh_pack_cand       (refresh_pack_cand),
      .refresh_pack_urgent     (refresh_pack_urgent),
      .pack_refresh_grant      (pack_refresh_grant),
      .recfg_refresh_hold      (recfg_refresh_hold[0]),
      .recfg_refresh_enable    (recfg_refresh_enable[0]),
      .refresh_recfg_idle      (refresh_recfg_idle[0]),
      .recfg_refresh_drain     (recfg_refresh_drain[0]),
      .refresh_recfg_raa_zero  (refresh_recfg_raa_zero[0]),
      .pwr_refresh_self_refresh(1'b0),
      .pwr_refresh_power_down  (1'b0),
      .pwr_refresh_raa_clear   (1'b0),
      .refresh_csr_debt_alarm  (refresh_csr_debt_alarm)
  );

  for (genvar pc = 0; pc < NUM_PCS; pc++) begin : g_pc
    logic [AXI_DATA_BITS-1:0] no_data;
    logic wbuf_rd_en;
    qidx_t wbuf_rd_row;
    logic rob_valid;
    qidx_t rob_row;
    logic [AXI_DATA_BITS-1:0] rob_data;
    line_halves_t rob_poison;
    logic fill_valid;
    qidx_t fill_row;
    logic fill_half;
    logic [BURST_BYTES*8-1:0] fill_data;
    logic fill_uncorrectable;
    logic train_error;
    rd_events_t events;

    assign no_data = '0;
    assign refresh_train_urgent[pc] = refresh_pack_urgent[pc] || (refresh_txq_bank_hold[pc] != '0);
    assign refresh_train_act_block[pc] = refresh_txq_act_block[pc][0] ||
        refresh_txq_bank_hold[pc][0];
    assign txq_train_idle[pc] = txq_idle[pc] && !wdp_busy[pc] && !rdp_busy[pc];

    chw_wdp u_wdp (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cfg_timing          (recfg_timing[0]),
        .cfg_dp              (recfg_dp[0]),
        .txq_wdp_stage_valid (1'b0),
        .txq_wdp_stage_slot  ('0),
        .txq_wdp_stage_row   ('0),
        .wdp_axi_wbuf_rd_en  (wbuf_rd_en),
        .wdp_axi_wbuf_rd_row (wbuf_rd_row),
        .axi_wdp_wbuf_rd_data(no_data),
        .pack_pc_grants      (pack_pc_grants[pc]),
        .dram_reset_n        (dram_reset_n[0]),
        .phy_wr              (wdp_wr[pc]),
        .wdp_busy            (wdp_busy[pc])
    );

    chw_rdp #(
        .SID_BITS(SID_BITS)
    ) u_rdp (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg_timing            (recfg_timing[0]),
        .cfg_dp                (recfg_dp[0]),
        .pack_pc_grants        (pack_pc_grants[pc]),
        .phy_rd_en             (phy_rd_en[pc]),
        .phy_rd                (phy_rd[pc]),
        .rdp_axi_rob_valid     (rob_valid),
        .rdp_axi_rob_row       (rob_row),
        .rdp_axi_rob_data      (rob_data),
        .rdp_axi_rob_poison    (rob_poison),
        .rdp_fill_valid        (fill_valid),
        .rdp_fill_row          (fill_row),
        .rdp_fill_half         (fill_half),
        .rdp_fill_data         (fill_data),
        .rdp_fill_uncorrectable(fill_uncorrectable),
        .rdp_train_valid       (rdp_train_valid[pc]),
        .rdp_train_index       (rdp_train_index[pc]),
        .rdp_train_data        (rdp_train_data[pc]),
        .rdp_train_ecc         (rdp_train_ecc[pc]),
        .rdp_train_error       (train_error),
        .dbi_state_reset       (recfg_dbi_reset[0]),
        .rdp_csr_events        (events),
        .rdp_busy              (rdp_busy[pc])
    );

    // Only training reads are issued, so nothing reaches the ROB or the fill port
    always @(posedge clk) begin
      if (rst_n && (rob_valid || fill_valid)) begin
        errors++;
        $error("PC%0d: a read left the data path outside the training port", pc);
      end
    end
  end

  chw_train #(
      .SID_BITS(SID_BITS)
  ) u_train (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_train              (cfg_train),
      .cfg_map                (cfg_map),
      .cfg_timing             (recfg_timing[0]),
      .cfg_dp                 (recfg_dp[0]),
      .cfg_mode               (recfg_mode[0]),
      .csr_train_wdqs_req     (wdqs_req),
      .csr_train_deskew_req   (deskew_req),
      .recfg_train_init_done  (recfg_train_init_done[0]),
      .train_recfg_mr8_req    (train_recfg_mr8_req[0]),
      .train_recfg_wdqs2ck    (train_recfg_wdqs2ck[0]),
      .train_recfg_active     (train_recfg_active[0]),
      .recfg_train_mr8_ack    (recfg_train_mr8_ack[0]),
      .recfg_train_block      (recfg_train_block[0]),
      .train_recfg_init_hold  (train_recfg_init_hold[0]),
      .train_txq_hold         (train_txq_hold),
      .txq_train_idle         (txq_train_idle),
      .txq_train_bank_wait    (txq_train_bank_wait),
      .refresh_train_urgent   (refresh_train_urgent),
      .refresh_train_act_block(refresh_train_act_block),
      .pwr_train_state        (pwr_state),
      .pwr_train_entry        (pwr_entry),
      .train_pwr_pending      (train_pwr_pending),
      .train_pack_row_cand    (train_pack_row_cand),
      .pack_train_row_grant   (pack_train_row_grant),
      .train_pack_col_cand    (train_pack_col_cand),
      .pack_train_col_grant   (pack_train_col_grant),
      .pack_train_rfc_busy    (pack_train_rfc_busy),
      .pack_bank_open         (pack_bank_open),
      .rdp_train_valid        (rdp_train_valid),
      .rdp_train_index        (rdp_train_index),
      .rdp_train_data         (rdp_train_data),
      .rdp_train_ecc          (rdp_train_ecc),
      .phy_derr               (phy_derr),
      .csr_delay              (csr_delay),
      .train_phy_delay        (train_phy_delay),
      .train_csr_derr         (train_csr_derr),
      .train_csr_status       (train_csr_status),
      .train_csr_result       (train_csr_result)
  );

  hbm3_channel_model #(
      .SID_BITS(SID_BITS),
      .CHANNEL (0)
  ) u_model (
      .clk        (clk),
      .phy_cmd    (phy_cmd),
      .phy_wr     (phy_wr),
      .phy_rd_en  (phy_rd_en),
      .phy_rd     (model_rd),
      .phy_aerr   (phy_aerr),
      .phy_derr   (model_derr),
      .phy_delay  (train_phy_delay),
      .phy_reset_n(dram_reset_n[0])
  );

  // Every DQ pin, and with DBI on every DBI pin, toggles within each training
  // burst as it leaves the controller and as the device drives it back, so a
  // late or early sample of any pin can be seen. A read burst is counted
  // only when its window wrote on every write eye.
  typedef struct {
    int count;
    logic [DQ_BITS-1:0] dq_previous;
    logic [DBI_BITS-1:0] dbi_previous;
    logic [DQ_BITS-1:0] dq_toggled;
    logic [DBI_BITS-1:0] dbi_toggled;
  } toggle_t;

  toggle_t write_toggle[NUM_PCS];
  toggle_t read_toggle[NUM_PCS];
  int toggle_bursts;

  function automatic void toggle_ui(ref toggle_t state, input logic [DQ_BITS-1:0] dq,
                                    input logic [DBI_BITS-1:0] dbi, input bit dbi_on,
                                    input string what);
    if (state.count != 0) begin
      state.dq_toggled |= dq ^ state.dq_previous;
      state.dbi_toggled |= dbi ^ state.dbi_previous;
    end else begin
      state.dq_toggled  = '0;
      state.dbi_toggled = '0;
    end
    state.dq_previous = dq;
    state.dbi_previous = dbi;
    state.count++;
    if (state.count == BURST_UI) begin
      state.count = 0;
      toggle_bursts++;
      if (state.dq_toggled != '1 || (dbi_on && state.dbi_toggled != '1)) begin
        errors++;
        $error("cycle %0d: %s burst leaves DQ %h DBI %b without a toggle", cycle, what,
               ~state.dq_toggled, ~state.dbi_toggled);
      end
    end
  endfunction

  // A read burst carries the pattern only when the window wrote it on the eye
  function automatic bit writes_in_eye(int pc);
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      if (!in_eye(write_eye[pc][group], int'(train_phy_delay[pc].wr_code[group]))) return 1'b0;
    end
    for (int lane = 0; lane < DBI_BITS; lane++) begin
      if (recfg_dp[0].wr_dbi && !in_eye(dbi_write_eye[pc][lane],
                                        int'(train_phy_delay[pc].wr_code[dbi_group(lane)]))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_toggle = '{default: '{0, '0, '0, '0, '0}};
      read_toggle  = '{default: '{0, '0, '0, '0, '0}};
    end else begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
          if (wdp_wr[pc].valid[ui]) begin
            toggle_ui(write_toggle[pc], wdp_wr[pc].dq[ui], wdp_wr[pc].dbi[ui], recfg_dp[0].wr_dbi,
                      "write");
          end
          if (model_rd[pc].valid[ui] && writes_in_eye(pc)) begin
            toggle_ui(read_toggle[pc], model_rd[pc].dq[ui], model_rd[pc].dbi[ui],
                      recfg_dp[0].rd_dbi, "read");
          end
        end
      end
    end
  end

  // A DBI pin off its own write eye is received low by the device. The
  // model checks DBIac on the pins it receives, so a write DBI rule report
  // on such a burst is expected.
  always_comb begin
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      phy_wr[pc] = wdp_wr[pc];
      for (int lane = 0; lane < DBI_BITS; lane++) begin
        if (!in_eye(dbi_write_eye[pc][lane],
                    int'(train_phy_delay[pc].wr_code[dbi_group(lane)]))) begin
          for (int ui = 0; ui < UI_PER_CYCLE; ui++) phy_wr[pc].dbi[ui][lane] = 1'b0;
        end
      end
    end
  end

  // Read skew of the testbench. The model inverts the pins of an off-eye
  // group, and read DBI decode undoes an inversion of a whole byte, so for
  // DBI the pins are received low instead, which no skew of another pin can
  // cancel.
  always_comb begin
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      phy_rd[pc] = model_rd[pc];
      if (read_stuck) begin
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          if (!in_eye(read_eye[pc][group], int'(train_phy_delay[pc].rd_code[group]))) begin
            for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
              phy_rd[pc].dq[ui] &= ~chw_train_pkg::GROUP_DQ[group];
              phy_rd[pc].ecc[ui] &= ~chw_train_pkg::GROUP_ECC[group];
            end
          end
        end
        for (int lane = 0; lane < DBI_BITS; lane++) begin
          if (!dbi_read_pass(pc, lane, int'(train_phy_delay[pc].rd_code[dbi_group(lane)]))) begin
            for (int ui = 0; ui < UI_PER_CYCLE; ui++) phy_rd[pc].dbi[ui][lane] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Surroundings

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  // DERR with optional noise between the device and the training engine.
  // With a period set, the testbench's phase detector replaces the model's
  // in WDQS-to-CK mode, with the model's delay of one registered frame.
  bit wdqs_mode;

  assign wdqs_mode = u_model.mr_value(8) [3];

  always_comb begin
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      phy_derr[pc] = ((wdqs_period != 0) ? detector_derr[pc] : model_derr[pc]) ^ derr_noise[pc];
    end
  end

  always @(posedge clk) begin
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      int code;
      int percent;
      code = int'(train_phy_delay[pc].wdqs_code);
      percent = (edge_distance(pc, code) <= edge_noise_band) ? edge_noise_percent :
          derr_noise_percent;
      for (int ck = 0; ck < CK_PER_CYCLE; ck++) begin
        derr_noise[pc][ck] <= wdqs_mode && ($urandom_range(0, 99) < percent);
        detector_derr[pc][ck] <= wdqs_mode && train_phy_delay[pc].wdqs_run[ck] &&
            detector_early(pc, code);
      end
    end
  end

  // Power unit stand-in. Like chw_pwr it sees training work a cycle late, so
  // work that rises during an entry stops it only from the second cycle on,
  // and power-down ends when training work comes.
  bit power_states;
  logic training_seen;

  always @(posedge clk) begin
    training_seen <= train_pwr_pending;
    if (!rst_n || !power_states) begin
      pwr_state <= PSTATE_ACTIVE;
      pwr_entry <= 1'b0;
    end else begin
      unique case (pwr_state)
        PSTATE_ACTIVE: begin
          if (pwr_entry) begin
            if ($urandom_range(0, 3) == 0) begin
              pwr_state <= ($urandom_range(0, 2) == 0) ? PSTATE_SELF_REFRESH : PSTATE_POWER_DOWN;
              pwr_entry <= 1'b0;
            end else if (training_seen || train_recfg_active[0]) begin
              pwr_entry <= 1'b0;
            end
          end else if (!training_seen && !train_recfg_active[0] && $urandom_range(0, 99) == 0) begin
            pwr_entry <= 1'b1;
          end
        end
        PSTATE_POWER_DOWN: begin
          if ((train_pwr_pending && $urandom_range(0, 3) == 0) || $urandom_range(0, 299) == 0) begin
            pwr_state <= PSTATE_EXITING;
          end
        end
        PSTATE_SELF_REFRESH: if ($urandom_range(0, 299) == 0) pwr_state <= PSTATE_EXITING;
        default: if ($urandom_range(0, 3) == 0) pwr_state <= PSTATE_ACTIVE;
      endcase
    end
  end

  // Queue stub: busy at random while running, drained within a few cycles
  // once held
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        txq_busy_left[pc] <= 0;
        txq_idle[pc] <= 1'b1;
      end
    end else begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        int left;
        left = txq_busy_left[pc];
        if (left > 0) left--;
        if (!(recfg_txq_quiesce[0] || train_txq_hold[pc]) && txq_traffic && $urandom_range(
                0, 15
            ) == 0) begin
          left = $urandom_range(1, 12);
        end
        txq_busy_left[pc] <= left;
        txq_idle[pc] <= (left == 0);
      end
    end
  end

  // Requests to bank 0 in the queue stub. With bank_requests set, a window
  // leaves such requests queued in three of four holds, and the stub picks
  // them 1 to 300 cycles after the release. No window may start before that.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        bank_pick_left[pc] <= 0;
        bank_wait_before[pc] <= 1'b0;
        txq_train_bank_wait[pc] <= 1'b0;
      end
    end else begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        bank_wait_before[pc] <= txq_train_bank_wait[pc];
        if (train_txq_hold[pc] && hold_count[pc] == 0 && bank_wait_before[pc]) begin
          errors++;
          $error("PC%0d window started with requests to bank 0 left from the last hold", pc);
        end

        if (train_txq_hold[pc]) begin
          if (bank_requests && !txq_train_bank_wait[pc] && $urandom_range(0, 3) != 0) begin
            txq_train_bank_wait[pc] <= 1'b1;
            bank_pick_left[pc] <= $urandom_range(1, 300);
          end
        end else if (txq_train_bank_wait[pc]) begin
          if (bank_pick_left[pc] <= 1) begin
            txq_train_bank_wait[pc] <= 1'b0;
            if (released[pc] && gap_count[pc] > int'(cfg_train.gap)) bank_waits[pc]++;
          end
          bank_pick_left[pc] <= bank_pick_left[pc] - 1;
        end
      end
    end
  end

  // Register block stand-in: loads from training, the last writer wins
  always @(posedge clk) begin
    if (rst_n) begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        train_result_t result;
        result = train_csr_result[pc];
        if (result.load_wdqs) csr_delay[pc].wdqs_code <= result.code.wdqs_code;
        if (result.load_wr) csr_delay[pc].wr_code <= result.code.wr_code;
        if (result.load_rd) csr_delay[pc].rd_code <= result.code.rd_code;
        if (result.load_wdqs || result.load_wr || result.load_rd || result.fail) begin
          reports[pc].push_back('{cycle, result});
        end
      end
    end
  end

  // DERR as the device drives it and as it goes to the error log, RFM
  // grants, and the cycle the ports open
  always @(posedge clk) begin
    if (rst_n) begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        if (pack_pc_grants[pc].row.valid && pack_pc_grants[pc].row.req.cmd == ROW_RFMPB)
          rfm_grants++;
      end
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        derr_raw += $countones(phy_derr[pc]);
        derr_logged += $countones(train_csr_derr[pc]);
      end
      if (recfg_axi_open[0] && open_rise_cycle < 0) open_rise_cycle = cycle;
    end else begin
      open_rise_cycle = -1;
    end
  end

  // Window hold times and gaps as the queues see them
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        hold_count[pc] <= 0;
        gap_count[pc]  <= 0;
        released[pc]   <= 1'b0;
      end
    end else begin
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        if (train_txq_hold[pc]) begin
          hold_count[pc] <= hold_count[pc] + 1;
          if (hold_count[pc] == 0) begin
            windows[pc]++;
            if (released[pc] && gap_count[pc] < gap_min) gap_min = gap_count[pc];
          end
        end else begin
          if (hold_count[pc] != 0) begin
            hold_total += hold_count[pc];
            if (hold_count[pc] > hold_max) hold_max = hold_count[pc];
            released[pc]  <= 1'b1;
            gap_count[pc] <= 1;
          end else begin
            gap_count[pc] <= gap_count[pc] + 1;
          end
          hold_count[pc] <= 0;
        end
      end
    end
  end

  // Windows as the command stream shows them: a window that ends without
  // both reads was aborted, and the fourth in a row abandons the sweep
  always @(posedge clk) begin
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      if (!rst_n) begin
        window_reads[pc] = 0;
        abort_run[pc] = 0;
      end else begin
        for (int j = 0; j < 2; j++) begin
          if (pack_pc_grants[pc].col[j].valid && pack_pc_grants[pc].col[j].req.cmd == COL_RD &&
              pack_pc_grants[pc].col[j].tag.dest == TAG_TRAIN) begin
            window_reads[pc]++;
          end
        end
        if (!train_txq_hold[pc] && hold_count[pc] != 0) begin
          if (window_reads[pc] == 2) begin
            completed[pc]++;
            abort_run[pc] = 0;
          end else begin
            aborted[pc]++;
            abort_run[pc]++;
            if (abort_run[pc] == 4 && abandoned_after[pc] < 0) abandoned_after[pc] = completed[pc];
          end
          window_reads[pc] = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference sweep

  function automatic bit in_eye(eye_t eye, int code);
    return code >= eye.low && code <= eye.high;
  endfunction

  // DBI0 and DBI1 belong to T2, DBI2 and DBI3 to T5
  function automatic int dbi_group(int lane);
    return (lane < 2) ? 2 : 5;
  endfunction

  function automatic bit dbi_read_pass(int pc, int lane, int code);
    return in_eye(read_eye[pc][dbi_group(lane)], code) && in_eye(dbi_read_eye[pc][lane], code);
  endfunction

  // Groups that fail one window at these codes. A group fails off its own
  // eyes, and with DBI on in a direction also when a DBI pin of its bytes
  // is off, since a DBI pin received low leaves its byte uninverted.
  function automatic logic [DESKEW_GROUPS-1:0] observe(int pc, int wr[DESKEW_GROUPS],
                                                      int rd[DESKEW_GROUPS]);
    logic [DESKEW_GROUPS-1:0] fail = '0;
    bit dbi_off[2];
    for (int half = 0; half < 2; half++) begin
      int group = 2 + 3 * half;
      dbi_off[half] = recfg_dp[0].wr_dbi && !in_eye(write_eye[pc][group], wr[group]);
      for (int lane = 2 * half; lane < 2 * half + 2; lane++) begin
        if (recfg_dp[0].wr_dbi && !in_eye(dbi_write_eye[pc][lane], wr[group])) dbi_off[half] = 1'b1;
      end
      if (recfg_dp[0].rd_dbi) begin
        for (int lane = 2 * half; lane < 2 * half + 2; lane++) begin
          if (!dbi_read_pass(pc, lane, rd[group])) dbi_off[half] = 1'b1;
        end
      end
    end
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      fail[group] = !in_eye(write_eye[pc][group], wr[group]) ||
          !in_eye(read_eye[pc][group], rd[group]) || dbi_off[group/3];
    end
    return fail;
  endfunction

  // The deskew rules: current codes, coarse grid, write sweep with the read
  // code at the pair, read sweep with the write code at its centre. With DBI
  // on in a direction, its sweep runs twice, first without T2 and T5, which
  // stay at their pairs, then for T2 and T5 alone.
  function automatic void reference_sweep(input int pc, input phy_delay_t start,
                                          output group_expect_t expect_group[DESKEW_GROUPS],
                                          output int windows_before_read);
    int low = int'(cfg_train.deskew_low);
    int high = int'(cfg_train.deskew_high);
    int step = (cfg_train.deskew_step == 0) ? 1 : int'(cfg_train.deskew_step);
    int coarse = (cfg_train.coarse_step == 0) ? 1 : int'(cfg_train.coarse_step);
    logic [DESKEW_GROUPS-1:0] dbi_groups = 6'b100100;
    logic [DESKEW_GROUPS-1:0] passes[2];
    int pass_count;
    bit have_pair[DESKEW_GROUPS];
    int pair_wr[DESKEW_GROUPS];
    int pair_rd[DESKEW_GROUPS];
    int start_wr[DESKEW_GROUPS];
    int start_rd[DESKEW_GROUPS];
    int wr[DESKEW_GROUPS];
    int rd[DESKEW_GROUPS];
    logic [DESKEW_GROUPS-1:0] fail;
    bit all_paired;
    int first[DESKEW_GROUPS];
    int last[DESKEW_GROUPS];
    bit seen[DESKEW_GROUPS];

    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      have_pair[group] = 1'b0;
      start_wr[group] = int'(start.wr_code[group]);
      start_rd[group] = int'(start.rd_code[group]);
      expect_group[group] = '{0, 0, 0, start_wr[group], start_rd[group]};
    end
    windows_before_read = 1;
    if (low > high) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) expect_group[group].write_fail = 1'b1;
      return;
    end

    if (observe(pc, start_wr, start_rd) == '0) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        have_pair[group] = 1'b1;
        pair_wr[group]   = start_wr[group];
        pair_rd[group]   = start_rd[group];
      end
    end else begin
      all_paired = 1'b0;
      for (int w = low; w <= high && !all_paired; w += coarse) begin
        for (int r = low; r <= high && !all_paired; r += coarse) begin
          windows_before_read++;
          wr = '{default: w};
          rd = '{default: r};
          fail = observe(pc, wr, rd);
          all_paired = 1'b1;
          for (int group = 0; group < DESKEW_GROUPS; group++) begin
            if (!have_pair[group] && !fail[group]) begin
              have_pair[group] = 1'b1;
              pair_wr[group]   = w;
              pair_rd[group]   = r;
            end
            all_paired &= have_pair[group];
          end
        end
      end
    end

    // Write sweep
    pass_count = recfg_dp[0].wr_dbi ? 2 : 1;
    passes = '{recfg_dp[0].wr_dbi ? ~dbi_groups : '1, dbi_groups};
    for (int group = 0; group < DESKEW_GROUPS; group++) seen[group] = 1'b0;
    for (int pass = 0; pass < pass_count; pass++) begin
      for (int code = low; code <= high; code += step) begin
        windows_before_read++;
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          wr[group] = have_pair[group] ? pair_wr[group] : start_wr[group];
          rd[group] = have_pair[group] ? pair_rd[group] : start_rd[group];
          if (passes[pass][group]) wr[group] = code;
        end
        fail = observe(pc, wr, rd);
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          if (passes[pass][group] && have_pair[group] && !fail[group]) begin
            if (!seen[group]) first[group] = code;
            last[group] = code;
            seen[group] = 1'b1;
          end
        end
      end
    end
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      if (have_pair[group] && seen[group])
        expect_group[group].wr = (first[group] + last[group]) / 2;
      else expect_group[group].write_fail = 1'b1;
      seen[group] = 1'b0;
    end

    // Read sweep
    pass_count = recfg_dp[0].rd_dbi ? 2 : 1;
    passes = '{recfg_dp[0].rd_dbi ? ~dbi_groups : '1, dbi_groups};
    for (int pass = 0; pass < pass_count; pass++) begin
      for (int code = low; code <= high; code += step) begin
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          wr[group] = expect_group[group].write_fail ? start_wr[group] : expect_group[group].wr;
          rd[group] = have_pair[group] ? pair_rd[group] : start_rd[group];
          if (passes[pass][group]) rd[group] = code;
        end
        fail = observe(pc, wr, rd);
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          if (passes[pass][group] && !expect_group[group].write_fail && !fail[group]) begin
            if (!seen[group]) first[group] = code;
            last[group] = code;
            seen[group] = 1'b1;
          end
        end
      end
    end
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      if (expect_group[group].write_fail) begin
        expect_group[group].wr = start_wr[group];
      end else if (seen[group]) begin
        expect_group[group].rd = (first[group] + last[group]) / 2;
        expect_group[group].ok = 1'b1;
      end else begin
        expect_group[group].read_fail = 1'b1;
        expect_group[group].wr = start_wr[group];
      end
    end
  endfunction

  // Phase detector: Early below each Early-to-Late edge for half a CK of
  // codes, Late above it for the other half
  function automatic int positive_mod(int value, int modulus);
    int result = value % modulus;
    return (result < 0) ? result + modulus : result;
  endfunction

  function automatic bit detector_early(int pc, int code);
    if (wdqs_period == 0) return code < wdqs_edge[pc];
    return positive_mod(code - wdqs_edge[pc], wdqs_period) >= wdqs_period / 2;
  endfunction

  // Codes to the nearest transition of either kind
  function automatic int edge_distance(int pc, int code);
    int offset;
    if (wdqs_period == 0) return (code > wdqs_edge[pc]) ? code - wdqs_edge[pc] : wdqs_edge[pc] - code;
    offset = positive_mod(code - wdqs_edge[pc], wdqs_period / 2);
    return (offset < wdqs_period / 4) ? offset : wdqs_period / 2 - offset;
  endfunction

  // Codes to the nearest Early-to-Late edge
  function automatic int rising_distance(int pc, int code);
    int offset;
    if (wdqs_period == 0) return (code > wdqs_edge[pc]) ? code - wdqs_edge[pc] : wdqs_edge[pc] - code;
    offset = positive_mod(code - wdqs_edge[pc], wdqs_period);
    return (offset < wdqs_period / 2) ? offset : wdqs_period - offset;
  endfunction

  // The alignment rule over the detector: walk through Late codes until an
  // Early one, stop at the first Late code after it, fail past HIGH
  function automatic int reference_wdqs(input int pc, output bit found);
    int step = (cfg_train.wdqs_step == 0) ? 1 : int'(cfg_train.wdqs_step);
    bit early_seen = 1'b0;
    found = 1'b0;
    for (int code = int'(cfg_train.wdqs_low); code <= int'(cfg_train.wdqs_high); code += step) begin
      if (detector_early(pc, code)) begin
        early_seen = 1'b1;
      end else if (early_seen) begin
        found = 1'b1;
        return code;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic defaults();
    int latency;
    cfg_train = '0;
    cfg_train.wdqs_high = 8'hff;
    cfg_train.wdqs_step = 8'd1;
    cfg_train.settle = 8'd8;
    cfg_train.samples = 8'd4;
    cfg_train.deskew_high = 8'hff;
    cfg_train.deskew_step = 8'd1;
    cfg_train.coarse_step = 8'd16;
    cfg_train.length = 12'h100;
    cfg_train.gap = 16'h400;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      cfg_map[pc] = '0;
      cfg_map[pc].train_row_en = 1'b1;
      cfg_map[pc].train_row = row_t'(16'h7ff0 + pc);
      u_model.set_train_row(pc, 1'b1, int'(cfg_map[pc].train_row));
      csr_delay[pc] = '0;
      wdqs_edge[pc] = 128;
      u_model.set_wdqs_edge(pc, 128);
      for (int group = 0; group < DESKEW_GROUPS; group++) set_eyes(pc, group, 0, 255, 0, 255);
    end
    cfg_refresh = '0;
    cfg_refresh.urgent_level = 4'd4;
    cfg_refresh.level = RAA_RESET;
    cfg_refresh.raasrf = '1;
    mr_shadow[0] = MR_RESET;
    if ($value$plusargs("rl=%d", latency)) mr_shadow[0][2] = 8'(latency);
    if ($value$plusargs("wl=%d", latency)) mr_shadow[0][1] = 8'(latency);
    ecc_enable = 1'b1;
    init_req = 1'b0;
    update_req = '0;
    wdqs_req = 1'b0;
    deskew_req = '0;
    power_states = 1'b0;
    txq_traffic = 1'b1;
    bank_requests = 1'b0;
    bank_waits = '{0, 0};
    derr_noise_percent = 0;
    wdqs_period = 0;
    read_stuck = 1'b0;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int lane = 0; lane < DBI_BITS; lane++) begin
        dbi_read_eye[pc][lane]  = '{0, 255};
        dbi_write_eye[pc][lane] = '{0, 255};
      end
    end
    edge_noise_band = -1;
    edge_noise_percent = 0;
    u_model.set_write_eye_stuck(1'b1);
  endtask

  task automatic set_eyes(int pc, int group, int write_low, int write_high, int read_low,
                          int read_high);
    write_eye[pc][group] = '{write_low, write_high};
    read_eye[pc][group]  = '{read_low, read_high};
    u_model.set_write_eye(pc, group, write_low, write_high);
    if (read_stuck) u_model.set_read_eye(pc, group, 0, 255);
    else u_model.set_read_eye(pc, group, read_low, read_high);
  endtask

  task automatic set_wdqs_edge(int pc, int code);
    wdqs_edge[pc] = code;
    u_model.set_wdqs_edge(pc, code);
  endtask

  task automatic initialize();
    init_req = 1'b1;
    step();
    init_req = 1'b0;
    while (!recfg_init_done && cycle < WATCHDOG_CYCLES) step();
  endtask

  task automatic controller_reset();
    @(negedge clk);
    rst_n = 1'b0;
    csr_delay = '{default: '0};
    for (int pc = 0; pc < NUM_PCS; pc++) reports[pc].delete();
    run(3);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(int limit);
    int start = cycle;
    while ((train_csr_status.wdqs_busy || train_csr_status.deskew_busy != '0)
           && cycle - start < limit) begin
      step();
    end
    check(!train_csr_status.wdqs_busy && train_csr_status.deskew_busy == '0,
          "training still busy at the end of its time");
  endtask

  task automatic request_deskew(bit [1:0] ports);
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      if (ports[pc]) begin
        completed[pc] = 0;
        abort_run[pc] = 0;
        abandoned_after[pc] = -1;
      end
    end
    deskew_req = ports;
    step();
    deskew_req = '0;
  endtask

  task automatic request_wdqs();
    u_model.wdqs_count_clear();
    wdqs_req = 1'b1;
    step();
    wdqs_req = 1'b0;
  endtask

  // Codes and reports of one PC after its sweep against the reference
  task automatic check_deskew(int pc, phy_delay_t start, int first_report);
    group_expect_t expect_group[DESKEW_GROUPS];
    logic [DESKEW_GROUPS-1:0] write_groups;
    logic [DESKEW_GROUPS-1:0] read_groups;
    logic [DESKEW_GROUPS-1:0] seen_write;
    logic [DESKEW_GROUPS-1:0] seen_read;
    int loads;
    int windows_before_read;
    reference_sweep(pc, start, expect_group, windows_before_read);
    if (abandoned_after[pc] >= 0) begin
      check_abandoned(pc, start, first_report, abandoned_after[pc] >= windows_before_read);
      return;
    end
    write_groups = '0;
    read_groups  = '0;
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      write_groups[group] = expect_group[group].write_fail;
      read_groups[group]  = expect_group[group].read_fail;
      check(int'(csr_delay[pc].wr_code[group]) == expect_group[group].wr, $sformatf(
            "PC%0d T%0d write code %0d, expected %0d",
            pc,
            group,
            csr_delay[pc].wr_code[group],
            expect_group[group].wr
            ));
      check(int'(csr_delay[pc].rd_code[group]) == expect_group[group].rd, $sformatf(
            "PC%0d T%0d read code %0d, expected %0d",
            pc,
            group,
            csr_delay[pc].rd_code[group],
            expect_group[group].rd
            ));
    end
    seen_write = '0;
    seen_read = '0;
    loads = 0;
    for (int i = first_report; i < reports[pc].size(); i++) begin
      train_result_t result;
      result = reports[pc][i].result;
      if (result.load_wr || result.load_rd) loads++;
      if (result.fail && result.fail_kind == TRAIN_KIND_WRITE) seen_write |= result.fail_groups;
      if (result.fail && result.fail_kind == TRAIN_KIND_READ) seen_read |= result.fail_groups;
    end
    check(loads == 1, $sformatf("PC%0d: %0d code loads at the end of the sweep", pc, loads));
    check(seen_write == write_groups, $sformatf(
          "PC%0d write failures %b, expected %b", pc, seen_write, write_groups));
    check(seen_read == read_groups, $sformatf(
          "PC%0d read failures %b, expected %b", pc, seen_read, read_groups));
    check(train_csr_status.deskew_fail[pc] == ((write_groups | read_groups) != '0), $sformatf(
          "PC%0d DESKEW_FAIL %b", pc, train_csr_status.deskew_fail[pc]));
  endtask

  // Four aborted windows in a row: every group failed, of the phase the
  // sweep was in, and no code loaded
  task automatic check_abandoned(int pc, phy_delay_t start, int first_report, bit read_phase);
    check(reports[pc].size() == first_report + 1, $sformatf(
          "PC%0d: %0d reports of an abandoned sweep", pc, reports[pc].size() - first_report));
    if (reports[pc].size() == first_report + 1) begin
      train_result_t result;
      result = reports[pc][first_report].result;
      check(
          result.fail && result.fail_groups == '1 && !result.load_wr && !result.load_rd &&
            result.fail_kind == (read_phase ? TRAIN_KIND_READ : TRAIN_KIND_WRITE),
          $sformatf("PC%0d abandoned sweep report %p", pc, result));
    end
    check(csr_delay[pc].wr_code == start.wr_code && csr_delay[pc].rd_code == start.rd_code,
          $sformatf("PC%0d codes changed by an abandoned sweep", pc));
    check(train_csr_status.deskew_fail[pc], $sformatf("PC%0d DESKEW_FAIL", pc));
    $display("PC%0d sweep abandoned after %0d windows (%s phase)", pc, abandoned_after[pc],
             read_phase ? "read" : "write");
  endtask

  task automatic check_wdqs(int pc, int old_code, int first_report);
    bit found;
    int code;
    int seen_loads = 0;
    int seen_fails = 0;
    code = reference_wdqs(pc, found);
    for (int i = first_report; i < reports[pc].size(); i++) begin
      train_result_t result;
      result = reports[pc][i].result;
      if (result.load_wdqs) seen_loads++;
      if (result.fail) begin
        seen_fails++;
        check(result.fail_kind == TRAIN_KIND_WDQS && result.fail_groups == '0, $sformatf(
              "PC%0d alignment failure report kind %0d groups %b",
              pc,
              result.fail_kind,
              result.fail_groups
              ));
      end
    end
    check(seen_loads == int'(found) && seen_fails == int'(!found), $sformatf(
          "PC%0d: %0d loads and %0d failures, expected the edge %sfound",
          pc,
          seen_loads,
          seen_fails,
          found ? "" : "not "
          ));
    check(int'(csr_delay[pc].wdqs_code) == (found ? code : old_code), $sformatf(
          "PC%0d WDQS code %0d, expected %0d", pc, csr_delay[pc].wdqs_code, found ? code : old_code
          ));
    check(train_csr_status.wdqs_fail[pc] == !found, $sformatf("PC%0d WDQS_FAIL", pc));
    check(u_model.wdqs_pulse_count(pc) % 2 == 0, $sformatf(
          "PC%0d: %0d WDQS pulses in the mode", pc, u_model.wdqs_pulse_count(pc)));
    if (found) begin
      int step = (cfg_train.wdqs_step == 0) ? 1 : int'(cfg_train.wdqs_step);
      check(rising_distance(pc, int'(csr_delay[pc].wdqs_code)) < step, $sformatf(
            "PC%0d WDQS code %0d more than a step from an Early-to-Late edge",
            pc,
            csr_delay[pc].wdqs_code
            ));
    end
  endtask

  // With noise near the edge only the distance is checked: the trained code
  // lies within one step of an Early-to-Late edge
  task automatic check_wdqs_near(int pc, int first_report);
    int step = (cfg_train.wdqs_step == 0) ? 1 : int'(cfg_train.wdqs_step);
    int loads = 0;
    for (int i = first_report; i < reports[pc].size(); i++) begin
      if (reports[pc][i].result.load_wdqs) loads++;
    end
    check(loads == 1 && !train_csr_status.wdqs_fail[pc], $sformatf(
          "PC%0d: %0d loads, WDQS_FAIL %b", pc, loads, train_csr_status.wdqs_fail[pc]));
    check(rising_distance(pc, int'(csr_delay[pc].wdqs_code)) <= step, $sformatf(
          "PC%0d WDQS code %0d more than a step from an Early-to-Late edge",
          pc,
          csr_delay[pc].wdqs_code
          ));
    check(u_model.wdqs_pulse_count(pc) % 2 == 0, $sformatf(
          "PC%0d: %0d WDQS pulses in the mode", pc, u_model.wdqs_pulse_count(pc)));
  endtask

  // Random eyes, each group's eye somewhere in the sweep range or missing it
  task automatic random_eyes(int pc, bit dbi_groups_open);
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      int write_low = $urandom_range(0, 200);
      int read_low = $urandom_range(0, 200);
      int write_high = write_low + $urandom_range(6, 50);
      int read_high = read_low + $urandom_range(6, 50);
      if ($urandom_range(0, 9) == 0) write_high = write_low - 1;
      if ($urandom_range(0, 9) == 0) read_high = read_low - 1;
      if (dbi_groups_open && (group == 2 || group == 5)) begin
        write_low  = 0;
        write_high = 255;
        read_low   = 0;
        read_high  = 255;
      end
      set_eyes(pc, group, write_low, write_high, read_low, read_high);
    end
  endtask

  function automatic phy_delay_t random_codes();
    phy_delay_t codes = '0;
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      codes.wr_code[group] = 8'($urandom);
      codes.rd_code[group] = 8'($urandom);
    end
    codes.wdqs_code = 8'($urandom);
    return codes;
  endfunction

  task automatic report_windows();
    int count = windows[0] + windows[1];
    $display("windows: %0d (%0d aborted), hold mean %0d max %0d cycles, shortest gap %0d cycles",
             count, aborted[0] + aborted[1], (count == 0) ? 0 : int'(hold_total / count), hold_max,
             gap_min);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  // The eye example: write eye 10..30, read eye 24..50, codes from 0/0 and a
  // coarse step of 16 give the pair (16, 32) and centres 20 and 37
  task automatic scenario_eye_example();
    phy_delay_t start[NUM_PCS];
    cfg_train.gap = 16'd48;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) set_eyes(pc, group, 10, 30, 24, 50);
      start[pc] = csr_delay[pc];
    end
    initialize();
    request_deskew(2'b11);
    wait_idle(2_000_000);
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check_deskew(pc, start[pc], 0);
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        check(csr_delay[pc].wr_code[group] == 8'd20 && csr_delay[pc].rd_code[group] == 8'd37,
              $sformatf(
              "PC%0d T%0d trained to %0d/%0d, the example gives 20/37",
              pc,
              group,
              csr_delay[pc].wr_code[group],
              csr_delay[pc].rd_code[group]
              ));
      end
    end
  endtask

  // Random eyes and settings on both PCs, some groups without an eye in range
  task automatic scenario_groups(bit with_dbi);
    int rounds = with_dbi ? 2 : 3;
    initialize();
    for (int round = 0; round < rounds; round++) begin
      phy_delay_t start[NUM_PCS];
      cfg_train.deskew_low = 8'($urandom_range(0, 40));
      cfg_train.deskew_high = 8'($urandom_range(200, 255));
      cfg_train.deskew_step = 8'($urandom_range(1, 4));
      cfg_train.coarse_step = 8'($urandom_range(8, 40));
      cfg_train.gap = 16'($urandom_range(0, 80));
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        random_eyes(pc, with_dbi);
        if ($urandom_range(0, 1) == 0) csr_delay[pc] = random_codes();
        start[pc] = csr_delay[pc];
        reports[pc].delete();
      end
      request_deskew(2'b11);
      wait_idle(2_000_000);
      for (int pc = 0; pc < NUM_PCS; pc++) check_deskew(pc, start[pc], 0);
    end
  endtask

  // Write DPAR errors of the sweep reach DERR but never the error log
  task automatic scenario_dpar();
    mr_shadow[0][0] = 8'h30;
    derr_raw = 0;
    derr_logged = 0;
    scenario_groups(1'b0);
    $display("DERR bits: %0d from the device, %0d logged", derr_raw, derr_logged);
    check(derr_raw > 0, "no write DPAR error during the sweep");
    check(derr_logged == 0, "DERR of training writes reached the error log");
  endtask

  // DBI from the run's options: +dbi=1 read, 2 write, 3 both (MR0 OP0 and
  // OP1). Read DBI takes the testbench's read skew.
  task automatic dbi_options();
    int dbi;
    if (!$value$plusargs("dbi=%d", dbi)) dbi = 0;
    mr_shadow[0][0][1:0] = 2'(dbi);
    read_stuck = dbi[0];
  endtask

  // The eye example with single DBI pins slower than their groups. On PC0
  // DBI0 reads only from code 34 and on PC1 DBI1 does, so T2 centres its
  // read code on 34 to 50; on PC1 DBI2 also writes only from code 14, so T5
  // centres its write code on 14 to 30. T0, T1, T3 and T4, whose bits those
  // pins invert, still centre on their own eyes.
  task automatic scenario_dbi_pin();
    phy_delay_t start[NUM_PCS];
    int expect_wr[NUM_PCS][DESKEW_GROUPS];
    int expect_rd[NUM_PCS][DESKEW_GROUPS];
    cfg_train.gap = 16'd48;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        set_eyes(pc, group, 10, 30, 24, 50);
        expect_wr[pc][group] = 20;
        expect_rd[pc][group] = 37;
      end
      start[pc] = csr_delay[pc];
    end
    dbi_read_eye[0][0] = '{34, 50};
    dbi_read_eye[1][1] = '{34, 50};
    dbi_write_eye[1][2] = '{14, 30};
    if (mr_shadow[0][0][0]) begin
      expect_rd[0][2] = 42;
      expect_rd[1][2] = 42;
    end
    if (mr_shadow[0][0][1]) begin
      expect_wr[1][5] = 22;
      u_model.expect_violation(hbm3_model_pkg::V_WR_DBI_RULE);
    end
    initialize();
    request_deskew(2'b11);
    wait_idle(2_000_000);
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check_deskew(pc, start[pc], 0);
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        check(int'(csr_delay[pc].wr_code[group]) == expect_wr[pc][group] &&
                  int'(csr_delay[pc].rd_code[group]) == expect_rd[pc][group], $sformatf(
              "PC%0d T%0d trained to %0d/%0d, expected %0d/%0d",
              pc,
              group,
              csr_delay[pc].wr_code[group],
              csr_delay[pc].rd_code[group],
              expect_wr[pc][group],
              expect_rd[pc][group]
              ));
      end
    end
  endtask

  // Training's own ACTs raise RAA on bank 0: at RAAMMT the window's ACT waits
  // for the RFM, which the device model checks
  task automatic scenario_raa();
    phy_delay_t start[NUM_PCS];
    cfg_refresh.dev_rfm = 1'b1;
    cfg_refresh.raa_enable = 4'b0001;
    cfg_refresh.level[0] = '{imt: 8'd3, mmt: 8'd6, dec: 8'd1};
    u_model.set_refresh_device(cfg_refresh);
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd63;
    cfg_train.gap = 16'd0;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      random_eyes(pc, 1'b0);
      start[pc] = csr_delay[pc];
    end
    initialize();
    request_deskew(2'b11);
    wait_idle(1_000_000);
    for (int pc = 0; pc < NUM_PCS; pc++) check_deskew(pc, start[pc], 0);
    check(rfm_grants > 0, "no RFM during the sweep");
  endtask

  // RAA without RFM: every training ACT brings bank 0 to RAAMMT, so each
  // window follows a REFab and waits out its tRFC, which the window length
  // cannot hold. The windows must start only once their ACT can issue.
  task automatic scenario_refresh_block();
    phy_delay_t start[NUM_PCS];
    int base;
    cfg_refresh.raa_enable = 4'b0001;
    cfg_refresh.level[0]   = '{imt: 8'd2, mmt: 8'd3, dec: 8'd1};
    u_model.set_refresh_device(cfg_refresh);
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd63;
    cfg_train.deskew_step = 8'd8;
    cfg_train.gap = 16'd0;
    base = (int'(mr_shadow[0][2]) + 24) / 3 + (int'(mr_shadow[0][1]) + 12) / 3 +
        (int'(mr_shadow[0][2]) + 84) / 3;
    cfg_train.length = 12'(base + 30);
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) set_eyes(pc, group, 10, 30, 24, 50);
      start[pc] = csr_delay[pc];
    end
    initialize();
    request_deskew(2'b11);
    wait_idle(2_000_000);
    report_windows();
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check(abandoned_after[pc] < 0, $sformatf("PC%0d sweep abandoned behind refresh", pc));
      check_deskew(pc, start[pc], 0);
    end
  endtask

  // Steps of zero count as one, and a range that ends at code 255 ends
  task automatic scenario_steps_zero();
    phy_delay_t start[NUM_PCS];
    initialize();
    cfg_train.deskew_low = 8'd240;
    cfg_train.deskew_high = 8'd255;
    cfg_train.deskew_step = 8'd0;
    cfg_train.coarse_step = 8'd0;
    cfg_train.gap = 16'd4;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        set_eyes(pc, group, 244 + group, 255, 250 - group, 255);
      end
      start[pc] = csr_delay[pc];
    end
    request_deskew(2'b11);
    wait_idle(200_000);
    for (int pc = 0; pc < NUM_PCS; pc++) check_deskew(pc, start[pc], 0);

    // WDQS: one edge never reached before 255, one found at 255
    cfg_train.wdqs_low  = 8'd250;
    cfg_train.wdqs_high = 8'd255;
    cfg_train.wdqs_step = 8'd0;
    set_wdqs_edge(0, 300);
    set_wdqs_edge(1, 255);
    for (int pc = 0; pc < NUM_PCS; pc++) reports[pc].delete();
    request_wdqs();
    wait_idle(20_000);
    for (int pc = 0; pc < NUM_PCS; pc++) check_wdqs(pc, 0, 0);
  endtask

  // Alignment with the edge inside, below and above the range, with and
  // without DERR noise
  task automatic scenario_wdqs(bit noise);
    initialize();
    derr_noise_percent = noise ? 8 : 0;
    cfg_train.samples  = noise ? 8'd16 : 8'd4;
    for (int round = 0; round < 4; round++) begin
      int old_code[NUM_PCS];
      cfg_train.wdqs_low  = 8'($urandom_range(0, 60));
      cfg_train.wdqs_high = 8'($urandom_range(150, 255));
      cfg_train.wdqs_step = 8'($urandom_range(1, 9));
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        int edge_code;
        case ((round + pc) % 4)
          0: edge_code = $urandom_range(int'(cfg_train.wdqs_low) + 1, int'(cfg_train.wdqs_high));
          1: edge_code = $urandom_range(0, int'(cfg_train.wdqs_low));
          2: edge_code = int'(cfg_train.wdqs_high) + 1 + $urandom_range(0, 10);
          default:
          edge_code = $urandom_range(int'(cfg_train.wdqs_low) + 1, int'(cfg_train.wdqs_high));
        endcase
        set_wdqs_edge(pc, edge_code);
        csr_delay[pc].wdqs_code = 8'($urandom);
        old_code[pc] = int'(csr_delay[pc].wdqs_code);
        reports[pc].delete();
      end
      request_wdqs();
      check(train_csr_status.wdqs_busy, "WDQS_BUSY after the request");
      // A second request while the alignment runs is dropped
      run(20);
      request_wdqs();
      wait_idle(400_000);
      for (int pc = 0; pc < NUM_PCS; pc++) check_wdqs(pc, old_code[pc], 0);
      begin
        logic [7:0] mr8;
        mr8 = u_model.mr_value(8);
        check(!mr8[3], "WDQS2CK clear after the alignment");
      end
      check(recfg_mode[0] == MODE_NORMAL, "channel back in the normal mode");
      run(50);
      check(!train_csr_status.wdqs_busy, "the dropped request started no second alignment");
    end
  endtask

  // Short windows: windows abort and repeat and the sweep still trains; a
  // window length that never fits abandons the sweep after four aborts
  task automatic scenario_limits();
    phy_delay_t start[NUM_PCS];
    int base;
    initialize();
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd127;
    cfg_train.deskew_step = 8'd2;
    // Lengths a little above the shortest whole window: the queue's data
    // drains off the pins, the writes turn around into the reads, and the
    // reads return within the close-out reserve
    base = (int'(mr_shadow[0][2]) + 24) / 3 + (int'(mr_shadow[0][1]) + 12) / 3 +
        (int'(mr_shadow[0][2]) + 84) / 3;
    for (int round = 0; round < 3; round++) begin
      // The first gap of a round follows the last window of the round before,
      // so the DESKEW_GAP of that round governs it
      int gap_floor = int'(cfg_train.gap);
      cfg_train.length = 12'($urandom_range(base + 10, base + 40));
      cfg_train.gap = 16'($urandom_range(1, 200));
      if (int'(cfg_train.gap) < gap_floor) gap_floor = int'(cfg_train.gap);
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          int write_low = $urandom_range(0, 80);
          int read_low = $urandom_range(0, 80);
          set_eyes(pc, group, write_low, write_low + 30, read_low, read_low + 30);
        end
        start[pc] = csr_delay[pc];
        reports[pc].delete();
      end
      request_deskew(2'b11);
      wait_idle(2_000_000);
      for (int pc = 0; pc < NUM_PCS; pc++) check_deskew(pc, start[pc], 0);
      report_windows();
      check(gap_min >= gap_floor, "windows closer than the gap");
      gap_min = 1 << 30;
    end

    // Four aborts in a row abandon the sweep with every group failed
    cfg_train.length = 12'd20;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      start[pc] = csr_delay[pc];
      reports[pc].delete();
    end
    request_deskew(2'b11);
    wait_idle(100_000);
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check(abandoned_after[pc] == 0, $sformatf("PC%0d sweep not abandoned at once", pc));
      check_deskew(pc, start[pc], 0);
    end
  endtask

  // Requests: without MAP_TRAIN.EN, while busy, at initialization and
  // periodic
  task automatic scenario_requests();
    phy_delay_t start[NUM_PCS];
    int end_cycle;
    int start_cycle;
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd63;
    cfg_train.gap = 16'd16;
    cfg_train.wdqs_at_init = 1'b1;
    cfg_train.deskew_at_init = 1'b1;
    set_wdqs_edge(0, 40);
    set_wdqs_edge(1, 90);
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) set_eyes(pc, group, 10, 30, 24, 50);
      start[pc] = csr_delay[pc];
    end

    // Alignment first, then both sweeps, all before the ports open
    init_req = 1'b1;
    step();
    init_req = 1'b0;
    while (!train_csr_status.wdqs_busy && cycle < 10_000) step();
    check(train_csr_status.wdqs_busy, "alignment started at initialization");
    while (train_csr_status.wdqs_busy) begin
      check(!train_txq_hold[0] && !train_txq_hold[1], "deskew window during the alignment");
      step();
    end
    wait_idle(1_000_000);
    while (!recfg_init_done && cycle < WATCHDOG_CYCLES) step();
    check(
        open_rise_cycle >= 0 && reports[0].size() >= 2 && reports[1].size() >= 2 &&
              open_rise_cycle > reports[0][$].cycle && open_rise_cycle > reports[1][$].cycle,
        $sformatf(
        "ports opened at cycle %0d, before the training at initialization ended", open_rise_cycle));
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check(reports[pc].size() >= 2 && reports[pc][0].result.load_wdqs, $sformatf(
            "PC%0d: alignment reported before the sweep", pc));
      check_wdqs(pc, 0, 0);
      check_deskew(pc, start[pc], 1);
    end

    // A request without the training row fails with no groups and no window
    cfg_map[1].train_row_en = 1'b0;
    reports[1].delete();
    windows[1] = 0;
    request_deskew(2'b10);
    wait_idle(1000);
    check(
        reports[1].size() == 1 && reports[1][0].result.fail && reports[1][0].result.fail_groups
          == '0 && !reports[1][0].result.load_wr,
        "request without MAP_TRAIN.EN");
    check(windows[1] == 0, "window opened without MAP_TRAIN.EN");
    check(train_csr_status.deskew_fail[1], "DESKEW_FAIL after a request without the row");
    cfg_map[1].train_row_en = 1'b1;

    // A request while the sweep runs is dropped
    reports[0].delete();
    request_deskew(2'b01);
    run(100);
    request_deskew(2'b01);
    wait_idle(1_000_000);
    check(reports[0].size() == 1 && reports[0][0].result.load_wr, "one sweep for two requests");
    run(200);
    check(train_csr_status.deskew_busy == '0, "a dropped request started a sweep");

    // Periodic sweeps every INTERVAL cycles after the previous one ended
    cfg_train.interval = 24'd3000;
    end_cycle = cycle;
    for (int sweep = 0; sweep < 2; sweep++) begin
      while (!train_csr_status.deskew_busy[0] && cycle - end_cycle < 10_000) step();
      start_cycle = cycle;
      $display("periodic sweep: DESKEW_BUSY low for %0d cycles", start_cycle - end_cycle);
      if (sweep > 0) begin
        check(start_cycle - end_cycle == 3001,
              "periodic sweep not INTERVAL + 1 cycles after the last");
      end
      check(start_cycle - end_cycle >= 3000 && start_cycle - end_cycle <= 3005, $sformatf(
            "periodic sweep %0d cycles after the previous one", start_cycle - end_cycle));
      while (train_csr_status.deskew_busy[0]) step();
      end_cycle = cycle;
    end
    cfg_train.interval = '0;
    wait_idle(1_000_000);
  endtask

  // Controller reset in the middle of a sweep and of an alignment, and a
  // request in the first cycle after each reset
  task automatic scenario_reset();
    phy_delay_t start[NUM_PCS];
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd63;
    cfg_train.gap = 16'd8;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        int write_low = $urandom_range(0, 30);
        int read_low = $urandom_range(0, 30);
        set_eyes(pc, group, write_low, write_low + 20, read_low, read_low + 20);
      end
    end
    set_wdqs_edge(0, 70);
    set_wdqs_edge(1, 71);
    for (int round = 0; round < 4; round++) begin
      initialize();
      if (round % 2 == 0) request_deskew(2'b11);
      else request_wdqs();
      run($urandom_range(50, 3000));
      controller_reset();

      // Nothing of the training survives the reset
      check(!train_txq_hold[0] && !train_txq_hold[1], "hold after the reset");
      check(
          !train_pack_row_cand[0].valid && !train_pack_col_cand[0].valid &&
            !train_pack_row_cand[1].valid && !train_pack_col_cand[1].valid,
          "training command after the reset");
      check(train_phy_delay[0] == '0 && train_phy_delay[1] == '0, "PHY codes after the reset");
      check(!train_recfg_mr8_req[0], "MR8 request after the reset");

      // The first cycle after the reset takes a request, which waits for
      // initialization
      for (int pc = 0; pc < NUM_PCS; pc++) start[pc] = csr_delay[pc];
      if (round % 2 == 0) begin
        request_deskew(2'b11);
        check(train_csr_status.deskew_busy == 2'b11, "sweep accepted after the reset");
        initialize();
        wait_idle(1_000_000);
        for (int pc = 0; pc < NUM_PCS; pc++) check_deskew(pc, start[pc], 0);
      end else begin
        request_wdqs();
        check(train_csr_status.wdqs_busy, "alignment accepted after the reset");
        initialize();
        wait_idle(1_000_000);
        for (int pc = 0; pc < NUM_PCS; pc++) check_wdqs(pc, 0, 0);
      end
    end
  endtask

  // Alignment from any start code against a detector that repeats every CK
  // (64 codes): LOW on the Late side of the edge, on the Late side of the
  // Late-to-Early transition below it, exactly at the edge, on the Early side,
  // and ranges without an edge
  task automatic scenario_wdqs_start();
    // Each PC's edge as an offset from LOW, and HIGH - LOW, per round
    int edge_offset[6][NUM_PCS] = '{
        '{-5, 37},  // Late side of the edge, Late side of the transition below it
        '{0, 10},  // exactly at the edge, Early side
        '{-5, 25},  // only Late codes in range, only Early codes in range
        '{33, -31},  // one code below the transition, one code below the Early half
        '{-1, 1},
        '{20, 60}  // found, and an edge beyond HIGH
    };
    int high_span[6] = '{120, 100, 20, 100, 95, 50};
    wdqs_period = 64;
    initialize();
    for (int round = 0; round < 6; round++) begin
      int old_code[NUM_PCS];
      int low = $urandom_range(64, 100);
      cfg_train.wdqs_step = 8'($urandom_range(1, 4));
      cfg_train.wdqs_low  = 8'(low);
      cfg_train.wdqs_high = 8'(low + high_span[round]);
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        set_wdqs_edge(pc, low + edge_offset[round][pc]);
        csr_delay[pc].wdqs_code = 8'($urandom);
        old_code[pc] = int'(csr_delay[pc].wdqs_code);
        reports[pc].delete();
        $display("round %0d PC%0d: LOW %0d HIGH %0d STEP %0d, edge %0d", round, pc, low,
                 cfg_train.wdqs_high, cfg_train.wdqs_step, wdqs_edge[pc]);
      end
      request_wdqs();
      wait_idle(400_000);
      for (int pc = 0; pc < NUM_PCS; pc++) check_wdqs(pc, old_code[pc], 0);
      check(recfg_mode[0] == MODE_NORMAL, "channel back in the normal mode");
    end
  endtask

  // A quarter of the DERR bits flip within four codes of every transition,
  // and the majority filter must still stop each PC within a step of an edge
  task automatic scenario_wdqs_edge_noise();
    wdqs_period = 64;
    edge_noise_band = 4;
    edge_noise_percent = 25;
    cfg_train.samples = 8'd16;
    initialize();
    for (int round = 0; round < 4; round++) begin
      cfg_train.wdqs_low  = 8'($urandom_range(0, 40));
      cfg_train.wdqs_high = 8'hff;
      cfg_train.wdqs_step = 8'($urandom_range(1, 3));
      for (int pc = 0; pc < NUM_PCS; pc++) begin
        set_wdqs_edge(pc, int'(cfg_train.wdqs_low) + $urandom_range(0, 63));
        reports[pc].delete();
      end
      request_wdqs();
      wait_idle(400_000);
      for (int pc = 0; pc < NUM_PCS; pc++) check_wdqs_near(pc, 0);
    end
  endtask

  // Power states and reconfiguration around the windows: windows wait for
  // the active state, and a timing update waits for an open window
  task automatic scenario_interlocks();
    phy_delay_t start[NUM_PCS];
    int updates = 0;
    initialize();
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd95;
    cfg_train.gap = 16'd20;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      random_eyes(pc, 1'b0);
      start[pc] = csr_delay[pc];
    end
    power_states = 1'b1;
    request_deskew(2'b11);
    while (train_csr_status.deskew_busy != '0 && cycle < WATCHDOG_CYCLES) begin
      int pick = $urandom_range(0, 999);
      if (pick < 2 && !recfg_update_busy[0]) begin
        update_req = 1'b1;
        step();
        update_req = '0;
        updates++;
      end else if (pick < 3) begin
        request_wdqs();
      end else begin
        step();
      end
    end
    wait_idle(1_000_000);
    power_states = 1'b0;
    check(updates > 0, "no update during the sweep");
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check_deskew(pc, start[pc], 0);
    end
  endtask

  // Requests to bank 0 left queued by a window hold off the next window
  // until they are picked, at a gap far shorter than their wait
  task automatic scenario_bank_turn();
    phy_delay_t start[NUM_PCS];
    initialize();
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd63;
    cfg_train.gap = 16'd4;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      random_eyes(pc, 1'b0);
      start[pc] = csr_delay[pc];
    end
    bank_requests = 1'b1;
    request_deskew(2'b11);
    wait_idle(1_000_000);
    bank_requests = 1'b0;
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check(bank_waits[pc] > 0, $sformatf("PC%0d no window waited for the queue", pc));
      check_deskew(pc, start[pc], 0);
    end
  endtask

  // DESKEW_LENGTH and DESKEW_GAP written during a sweep: a window keeps the
  // length it started with, and a gap the DESKEW_GAP of the window before it
  task automatic scenario_settings();
    phy_delay_t start;
    int first_window;
    int first_abort;
    initialize();
    cfg_train.deskew_low = 8'd0;
    cfg_train.deskew_high = 8'd16;
    cfg_train.deskew_step = 8'd8;
    cfg_train.gap = 16'd16;

    // Length cut to 10 after the fourth window's second RD, and then at the
    // first cycle of a sweep's first window. Both windows end with their
    // reads, and the next four abort and abandon the sweep.
    for (int round = 0; round < 2; round++) begin
      int cut_window = (round == 0) ? 4 : 1;
      cfg_train.length = 12'h100;
      start = csr_delay[0];
      reports[0].delete();
      first_window = windows[0];
      first_abort = aborted[0];
      request_deskew(2'b01);
      while (windows[0] - first_window < cut_window && cycle < WATCHDOG_CYCLES) step();
      if (round == 0) begin
        while (window_reads[0] < 2 && cycle < WATCHDOG_CYCLES) step();
      end
      check(train_txq_hold[0], "window closed before the length write");
      cfg_train.length = 12'd10;
      while (train_txq_hold[0] && cycle < WATCHDOG_CYCLES) step();
      run(2);
      check(completed[0] == cut_window && aborted[0] == first_abort, $sformatf(
            "window %0d ended without its reads after the length write", cut_window));
      wait_idle(100_000);
      check(abandoned_after[0] == cut_window, $sformatf(
            "sweep abandoned after %0d windows, expected %0d", abandoned_after[0], cut_window));
      check_deskew(0, start, 0);
    end

    // Gap lowered from 300 to 20 during a gap, then raised to 150 during the
    // next window
    cfg_train.length = 12'h100;
    cfg_train.gap = 16'd300;
    start = csr_delay[0];
    reports[0].delete();
    first_window = windows[0];
    request_deskew(2'b01);
    while (windows[0] == first_window && cycle < WATCHDOG_CYCLES) step();
    while (train_txq_hold[0] && cycle < WATCHDOG_CYCLES) step();
    run(5);
    cfg_train.gap = 16'd20;
    while (!train_txq_hold[0] && cycle < WATCHDOG_CYCLES) step();
    check(gap_count[0] >= 300, $sformatf("gap of %0d cycles after DESKEW_GAP 300", gap_count[0]));
    cfg_train.gap = 16'd150;
    while (train_txq_hold[0] && cycle < WATCHDOG_CYCLES) step();
    while (!train_txq_hold[0] && cycle < WATCHDOG_CYCLES) step();
    check(gap_count[0] >= 150 && gap_count[0] < 300, $sformatf(
          "gap of %0d cycles after DESKEW_GAP 150", gap_count[0]));
    wait_idle(100_000);
    check_deskew(0, start, 0);
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    errors = 0;
    cycle = 0;
    toggle_bursts = 0;
    hold_total = 0;
    hold_max = 0;
    gap_min = 1 << 30;
    windows = '{0, 0};
    derr_raw = 0;
    derr_logged = 0;
    rfm_grants = 0;
    open_rise_cycle = -1;
    aborted = '{0, 0};
    completed = '{0, 0};
    abort_run = '{0, 0};
    abandoned_after = '{-1, -1};
    rst_n = 1'b0;
    defaults();
    dbi_options();
    run(4);
    rst_n = 1'b1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "eye_example";
    case (scenario)
      "eye_example": scenario_eye_example();
      "groups": scenario_groups(1'b0);
      "dpar": scenario_dpar();
      "ecc_off": begin
        // ECC pins are not compared without host ECC
        ecc_enable = 1'b0;
        scenario_groups(1'b0);
      end
      "dbi_pin": scenario_dbi_pin();
      "raa": scenario_raa();
      "refresh_block": scenario_refresh_block();
      "steps_zero": scenario_steps_zero();
      "wdqs": scenario_wdqs(1'b0);
      "wdqs_noise": scenario_wdqs(1'b1);
      "wdqs_start": scenario_wdqs_start();
      "wdqs_edge_noise": scenario_wdqs_edge_noise();
      "limits": scenario_limits();
      "requests": scenario_requests();
      "reset": scenario_reset();
      "interlocks": scenario_interlocks();
      "bank_turn": scenario_bank_turn();
      "settings": scenario_settings();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    run(50);
    report_windows();
    $display("training bursts checked for toggles: %0d", toggle_bursts);
    if (u_model.violation_total() != u_model.violation_count(hbm3_model_pkg::V_WR_DBI_RULE) ||
        (scenario != "dbi_pin" && u_model.violation_total() != 0)) begin
      errors++;
      $error("%0d device-model violations", u_model.violation_total());
    end
    if (errors == 0) $display("TEST PASSED: %s in %0d cycles", scenario, cycle);
    else $display("TEST FAILED: %s, %0d errors", scenario, errors);
    $finish;
  end

endmodule
