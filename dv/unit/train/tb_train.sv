// Training engine in a channel of its own: chw_train with the slot packer,
// refresh, the reconfiguration lane and both data paths, against the HBM3
// channel model with an eye per deskew group and a WDQS edge per PC. The
// queues are a stub that is busy at random and drains under a hold. Expected
// codes come from a reference sweep over the eyes written here.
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
  phy_wr_t phy_wr[NUM_PCS];
  logic [UI_PER_CYCLE-1:0] phy_rd_en[NUM_PCS];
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
  int wdqs_edge[NUM_PCS];
  report_t reports[NUM_PCS][$];
  int txq_busy_left[NUM_PCS];
  bit txq_traffic;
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
    logic rob_poison;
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
        .phy_wr              (phy_wr[pc]),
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
      .refresh_train_urgent   (refresh_train_urgent),
      .refresh_train_act_block(refresh_train_act_block),
      .pwr_train_state        (pwr_state),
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
      .phy_rd     (phy_rd),
      .phy_aerr   (phy_aerr),
      .phy_derr   (model_derr),
      .phy_delay  (train_phy_delay),
      .phy_reset_n(dram_reset_n[0])
  );

  // ---------------------------------------------------------------------------
  // Surroundings

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  // DERR with optional noise between the device and the training engine
  always_comb begin
    for (int pc = 0; pc < NUM_PCS; pc++) phy_derr[pc] = model_derr[pc] ^ derr_noise[pc];
  end

  always @(posedge clk) begin
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      for (int ck = 0; ck < CK_PER_CYCLE; ck++) begin
        derr_noise[pc][ck] <= ($urandom_range(0, 99) < derr_noise_percent);
      end
    end
  end

  // Power unit stand-in: leaves the active state only with no training work
  // pending, and power-down ends when training work comes
  bit power_states;

  always @(posedge clk) begin
    if (!rst_n || !power_states) begin
      pwr_state <= PSTATE_ACTIVE;
    end else begin
      unique case (pwr_state)
        PSTATE_ACTIVE: begin
          if (!train_pwr_pending && !train_recfg_active[0] && $urandom_range(0, 99) == 0) begin
            pwr_state <= ($urandom_range(0, 2) == 0) ? PSTATE_SELF_REFRESH : PSTATE_POWER_DOWN;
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

  function automatic bit group_pass(int pc, int group, int wr, int rd);
    return in_eye(write_eye[pc][group], wr) && in_eye(read_eye[pc][group], rd);
  endfunction

  // The deskew rules over the eyes: current codes, coarse grid, write sweep
  // with the read code at the pair, read sweep with the write code at its centre
  function automatic void reference_sweep(input int pc, input phy_delay_t start,
                                          output group_expect_t expect_group[DESKEW_GROUPS],
                                          output int windows_before_read);
    int low = int'(cfg_train.deskew_low);
    int high = int'(cfg_train.deskew_high);
    int step = (cfg_train.deskew_step == 0) ? 1 : int'(cfg_train.deskew_step);
    int coarse = (cfg_train.coarse_step == 0) ? 1 : int'(cfg_train.coarse_step);
    bit have_pair[DESKEW_GROUPS];
    int pair_rd[DESKEW_GROUPS];
    bit all_pass = 1'b1;
    bit all_paired;
    int first[DESKEW_GROUPS];
    int last[DESKEW_GROUPS];
    bit seen[DESKEW_GROUPS];

    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      have_pair[group] = 1'b0;
      all_pass &= group_pass(pc, group, start.wr_code[group], start.rd_code[group]);
      expect_group[group] = '{0, 0, 0, int'(start.wr_code[group]), int'(start.rd_code[group])};
    end
    windows_before_read = 1;
    if (low > high) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) expect_group[group].write_fail = 1'b1;
      return;
    end

    if (all_pass) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        have_pair[group] = 1'b1;
        pair_rd[group]   = start.rd_code[group];
      end
    end else begin
      all_paired = 1'b0;
      for (int wr = low; wr <= high && !all_paired; wr += coarse) begin
        for (int rd = low; rd <= high && !all_paired; rd += coarse) begin
          all_paired = 1'b1;
          windows_before_read++;
          for (int group = 0; group < DESKEW_GROUPS; group++) begin
            if (!have_pair[group] && group_pass(pc, group, wr, rd)) begin
              have_pair[group] = 1'b1;
              pair_rd[group]   = rd;
            end
            all_paired &= have_pair[group];
          end
        end
      end
    end

    for (int group = 0; group < DESKEW_GROUPS; group++) seen[group] = 1'b0;
    for (int code = low; code <= high; code += step) begin
      windows_before_read++;
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        if (have_pair[group] && group_pass(pc, group, code, pair_rd[group])) begin
          if (!seen[group]) first[group] = code;
          last[group] = code;
          seen[group] = 1'b1;
        end
      end
    end
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      if (have_pair[group] && seen[group])
        expect_group[group].wr = (first[group] + last[group]) / 2;
      else expect_group[group].write_fail = 1'b1;
      seen[group] = 1'b0;
    end

    for (int code = low; code <= high; code += step) begin
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        if (!expect_group[group].write_fail && group_pass(
                pc, group, expect_group[group].wr, code
            )) begin
          if (!seen[group]) first[group] = code;
          last[group] = code;
          seen[group] = 1'b1;
        end
      end
    end
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      if (expect_group[group].write_fail) begin
        expect_group[group].wr = int'(start.wr_code[group]);
      end else if (seen[group]) begin
        expect_group[group].rd = (first[group] + last[group]) / 2;
        expect_group[group].ok = 1'b1;
      end else begin
        expect_group[group].read_fail = 1'b1;
        expect_group[group].wr = int'(start.wr_code[group]);
      end
    end
  endfunction

  // First code of the grid that reads Late after an Early one
  function automatic int reference_wdqs(input int pc, output bit found);
    int step = (cfg_train.wdqs_step == 0) ? 1 : int'(cfg_train.wdqs_step);
    bit early_seen = 1'b0;
    found = 1'b0;
    for (int code = int'(cfg_train.wdqs_low); code <= int'(cfg_train.wdqs_high); code += step) begin
      if (code < wdqs_edge[pc]) begin
        early_seen = 1'b1;
      end else begin
        found = early_seen;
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
    derr_noise_percent = 0;
    u_model.set_write_eye_stuck(1'b1);
  endtask

  task automatic set_eyes(int pc, int group, int write_low, int write_high, int read_low,
                          int read_high);
    write_eye[pc][group] = '{write_low, write_high};
    read_eye[pc][group]  = '{read_low, read_high};
    u_model.set_write_eye(pc, group, write_low, write_high);
    u_model.set_read_eye(pc, group, read_low, read_high);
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

  // With DBI on either direction a request fails at once and opens no window
  task automatic scenario_dbi_refused();
    mr_shadow[0][0] = $urandom_range(0, 1) ? 8'h01 : 8'h02;
    initialize();
    request_deskew(2'b11);
    wait_idle(1000);
    for (int pc = 0; pc < NUM_PCS; pc++) begin
      check(
          reports[pc].size() == 1 && reports[pc][0].result.fail &&
                reports[pc][0].result.fail_kind == TRAIN_KIND_WRITE &&
                reports[pc][0].result.fail_groups == '0 && !reports[pc][0].result.load_wr,
          $sformatf("PC%0d request with DBI on", pc));
      check(windows[pc] == 0, $sformatf("PC%0d window with DBI on", pc));
      check(train_csr_status.deskew_fail[pc], $sformatf("PC%0d DESKEW_FAIL with DBI on", pc));
    end
    // No periodic sweep either
    cfg_train.interval = 24'd100;
    run(1000);
    check(windows[0] + windows[1] == 0 && train_csr_status.deskew_busy == '0,
          "periodic sweep with DBI on");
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
      cfg_train.length = 12'($urandom_range(base + 10, base + 40));
      cfg_train.gap = 16'($urandom_range(1, 200));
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
      check(gap_min >= int'(cfg_train.gap) || cfg_train.gap == 0, "windows closer than the gap");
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

  // ---------------------------------------------------------------------------

  initial begin
    errors = 0;
    cycle = 0;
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
      "dbi_refused": scenario_dbi_refused();
      "raa": scenario_raa();
      "refresh_block": scenario_refresh_block();
      "steps_zero": scenario_steps_zero();
      "wdqs": scenario_wdqs(1'b0);
      "wdqs_noise": scenario_wdqs(1'b1);
      "limits": scenario_limits();
      "requests": scenario_requests();
      "reset": scenario_reset();
      "interlocks": scenario_interlocks();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    run(50);
    report_windows();
    if (u_model.violation_total() != 0) begin
      errors++;
      $error("%0d device-model violations", u_model.violation_total());
    end
    if (errors == 0) $display("TEST PASSED: %s in %0d cycles", scenario, cycle);
    else $display("TEST FAILED: %s, %0d errors", scenario, errors);
    $finish;
  end

endmodule
