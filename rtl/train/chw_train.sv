// Training engine of one channel: WDQS-to-CK alignment of both PCs and the
// deskew sweep of each PC. Alignment and deskew windows exclude each other;
// an alignment waits for open windows to close and holds new ones off. While
// a window or the alignment runs, its codes replace the register codes on the
// PHY; at all other times the registers drive the PHY. Training at
// initialization holds the ports closed until it has finished.
module chw_train
  import chw_pkg::*;
  import chw_train_pkg::*;
#(
    // Training uses bank 0 of SID 0, which every build has
    /* verilator lint_off UNUSEDPARAM */
    parameter int SID_BITS = 2
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // Settings and requests
    input train_cfg_t       cfg_train,
    // Only the training row fields of the address map and the DBI and ECC
    // options are used
    /* verilator lint_off UNUSEDSIGNAL */
    input map_cfg_t         cfg_map              [2],
    input dp_cfg_t          cfg_dp,
    /* verilator lint_on UNUSEDSIGNAL */
    input timing_t          cfg_timing,
    input chan_mode_e       cfg_mode,
    input logic             csr_train_wdqs_req,
    input logic       [1:0] csr_train_deskew_req,
    input logic             recfg_train_init_done,

    // Reconfiguration
    output logic train_recfg_mr8_req,
    output logic train_recfg_wdqs2ck,
    output logic train_recfg_active,
    input  logic recfg_train_mr8_ack,
    input  logic recfg_train_block,
    output logic train_recfg_init_hold,

    // Queue hold per PC
    output logic train_txq_hold         [2],
    input  logic txq_train_idle         [2],
    input  logic txq_train_bank_wait    [2],
    input  logic refresh_train_urgent   [2],
    input  logic refresh_train_act_block[2],

    // Power
    input  pwr_state_e pwr_train_state,
    input  logic       pwr_train_entry,
    output logic       train_pwr_pending,

    // Command path
    output row_cand_t                 train_pack_row_cand [2],
    input  logic                      pack_train_row_grant[2],
    output col_cand_t                 train_pack_col_cand [2],
    input  logic                      pack_train_col_grant[2],
    input  logic                      pack_train_rfc_busy [2],
    input  logic      [MAX_BANKS-1:0] pack_bank_open      [2],

    // Training reads, uncorrected and DBI decoded
    input logic                          rdp_train_valid[2],
    input qidx_t                         rdp_train_index[2],
    input logic  [    BURST_BYTES*8-1:0] rdp_train_data [2],
    input logic  [BURST_UI*ECC_BITS-1:0] rdp_train_ecc  [2],

    // PHY
    input  logic       [CK_PER_CYCLE-1:0] phy_derr       [2],
    input  phy_delay_t                    csr_delay      [2],
    output phy_delay_t                    train_phy_delay[2],
    output logic       [CK_PER_CYCLE-1:0] train_csr_derr [2],

    // Registers
    output train_status_t train_csr_status,
    output train_result_t train_csr_result[2]
);

  // Initialization requests
  logic init_seen_q;
  logic init_pulse;
  logic [1:0] deskew_init_q;
  logic align_init_q;
  logic [1:0] sweep_init_q;
  logic [1:0] sweep_busy_q;

  assign init_pulse = recfg_train_init_done && !init_seen_q;

  // Alignment
  logic align_busy;
  logic align_running;
  logic align_reporting;
  logic align_apply;
  logic [CK_PER_CYCLE-1:0] align_run;
  logic [DELAY_CODE_BITS-1:0] align_code[2];
  logic [1:0] align_fail;
  train_result_t align_result[2];
  logic align_allowed;
  logic pwr_active;
  logic pwr_ready;

  // Per-PC deskew
  logic [1:0] window_open;
  logic [1:0] window_wanted;
  logic [1:0] window_apply;
  logic [1:0] sweep_busy;
  logic [1:0] sweep_fail;
  logic [1:0] deskew_start;
  group_codes_t sweep_wr_code[2];
  group_codes_t sweep_rd_code[2];
  train_result_t sweep_result[2];
  logic [1:0] compare_valid;
  group_mask_t compare_fail[2];
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] compare_pattern_b;
  logic [1:0] reads_issued[2];
  logic [1:0] reads_returned[2];
  /* verilator lint_on UNUSEDSIGNAL */

  assign pwr_active = (pwr_train_state == PSTATE_ACTIVE);
  // An entry in progress still reads ACTIVE, but may be granted before our
  // pending work stops it
  assign pwr_ready = pwr_active && !pwr_train_entry;
  assign align_allowed = init_seen_q && pwr_ready && (window_open == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q   <= 1'b0;
      deskew_init_q <= '0;
      align_init_q  <= 1'b0;
      sweep_init_q  <= '0;
      sweep_busy_q  <= '0;
    end else begin
      if (recfg_train_init_done) init_seen_q <= 1'b1;
      sweep_busy_q <= sweep_busy;
      if (init_pulse && cfg_train.wdqs_at_init) align_init_q <= 1'b1;
      else if (align_reporting) align_init_q <= 1'b0;
      for (int pc = 0; pc < 2; pc++) begin
        if (init_pulse && cfg_train.deskew_at_init) deskew_init_q[pc] <= 1'b1;
        else if (deskew_start[pc]) deskew_init_q[pc] <= 1'b0;
        if (init_pulse && cfg_train.deskew_at_init) sweep_init_q[pc] <= 1'b1;
        else if (!deskew_init_q[pc] && sweep_busy_q[pc] && !sweep_busy[pc])
          sweep_init_q[pc] <= 1'b0;
      end
    end
  end

  // The ports open once the training at initialization is over
  assign train_recfg_init_hold = (!init_seen_q && (cfg_train.wdqs_at_init || cfg_train.deskew_at_init))
      || align_init_q || (sweep_init_q != '0);

  chw_train_wdqs u_wdqs (
      .clk          (clk),
      .rst_n        (rst_n),
      .low          (cfg_train.wdqs_low),
      .high         (cfg_train.wdqs_high),
      .step         (cfg_train.wdqs_step),
      .settle       (cfg_train.settle),
      .samples      (cfg_train.samples),
      .start_request(csr_train_wdqs_req || (init_pulse && cfg_train.wdqs_at_init)),
      .start_allowed(align_allowed),
      .mr8_req      (train_recfg_mr8_req),
      .mr8_wdqs2ck  (train_recfg_wdqs2ck),
      .mr8_ack      (recfg_train_mr8_ack),
      .phy_derr     (phy_derr),
      .csr_delay    (csr_delay),
      .wdqs_run     (align_run),
      .wdqs_code    (align_code),
      .codes_apply  (align_apply),
      .busy         (align_busy),
      .running      (align_running),
      .reporting    (align_reporting),
      .fail_status  (align_fail),
      .result       (align_result)
  );

  // Deskew of each PC. A sweep at initialization follows the alignment when
  // both are enabled, because deskew before alignment would be redone.
  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    logic start_allowed;
    logic step_req;
    logic step_done;
    logic step_aborted;
    group_mask_t step_pass;

    assign deskew_start[pc] = csr_train_deskew_req[pc] || (deskew_init_q[pc] && !align_busy);
    // A window waits while its ACT could not issue (bank 0 at RAAMMT or the
    // tRFC of an all-bank refresh). Either can outlast DESKEW_LENGTH, and an
    // owed refresh comes back between windows, so the step would abort again
    // and again until the sweep is abandoned.
    assign start_allowed = pwr_ready && (cfg_mode == MODE_NORMAL) && !recfg_train_block &&
        !refresh_train_urgent[pc] && !refresh_train_act_block[pc] && !pack_train_rfc_busy[pc] &&
        !align_busy;

    chw_train_sweep u_sweep (
        .clk          (clk),
        .rst_n        (rst_n),
        .low          (cfg_train.deskew_low),
        .high         (cfg_train.deskew_high),
        .step         (cfg_train.deskew_step),
        .coarse       (cfg_train.coarse_step),
        .interval     (cfg_train.interval),
        .row_enable   (cfg_map[pc].train_row_en),
        .wr_dbi       (cfg_dp.wr_dbi),
        .rd_dbi       (cfg_dp.rd_dbi),
        .start_request(deskew_start[pc]),
        .report_block (align_reporting),
        .csr_delay    (csr_delay[pc]),
        .step_req     (step_req),
        .step_wr_code (sweep_wr_code[pc]),
        .step_rd_code (sweep_rd_code[pc]),
        .step_done    (step_done),
        .step_aborted (step_aborted),
        .step_pass    (step_pass),
        .busy         (sweep_busy[pc]),
        .fail_status  (sweep_fail[pc]),
        .result       (sweep_result[pc])
    );

    chw_train_window u_window (
        .clk           (clk),
        .rst_n         (rst_n),
        .length        (cfg_train.length),
        .gap           (cfg_train.gap),
        .train_row     (cfg_map[pc].train_row),
        .cfg_timing    (cfg_timing),
        .start_allowed (start_allowed),
        .step_req      (step_req),
        .step_done     (step_done),
        .step_aborted  (step_aborted),
        .step_pass     (step_pass),
        .txq_hold      (train_txq_hold[pc]),
        .txq_idle      (txq_train_idle[pc]),
        .txq_bank_wait (txq_train_bank_wait[pc]),
        .row_cand      (train_pack_row_cand[pc]),
        .row_grant     (pack_train_row_grant[pc]),
        .col_cand      (train_pack_col_cand[pc]),
        .col_grant     (pack_train_col_grant[pc]),
        .bank_open     (pack_bank_open[pc][0]),
        .act_block     (refresh_train_act_block[pc]),
        .result_valid  (compare_valid[pc]),
        .result_fail   (compare_fail[pc]),
        .codes_apply   (window_apply[pc]),
        .window_open   (window_open[pc]),
        .window_wanted (window_wanted[pc]),
        .reads_issued  (reads_issued[pc]),
        .reads_returned(reads_returned[pc])
    );

    chw_train_compare u_compare (
        .clk          (clk),
        .rst_n        (rst_n),
        .ecc_check    (cfg_dp.ecc),
        .in_valid     (rdp_train_valid[pc]),
        .in_pattern_b (rdp_train_index[pc][0]),
        .in_data      (rdp_train_data[pc]),
        .in_ecc       (rdp_train_ecc[pc]),
        .out_valid    (compare_valid[pc]),
        .out_pattern_b(compare_pattern_b[pc]),
        .out_fail     (compare_fail[pc])
    );
  end

  // PHY codes
  phy_delay_t delay_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '{default: '0};
    end else begin
      for (int pc = 0; pc < 2; pc++) begin
        delay_q[pc] <= csr_delay[pc];
        if (align_apply) begin
          delay_q[pc].wdqs_run  <= align_run;
          delay_q[pc].wdqs_code <= align_code[pc];
        end
        if (window_apply[pc]) begin
          delay_q[pc].wr_code <= sweep_wr_code[pc];
          delay_q[pc].rd_code <= sweep_rd_code[pc];
        end
      end
    end
  end

  assign train_phy_delay[0] = delay_q[0];
  assign train_phy_delay[1] = delay_q[1];

  // DERR of frames sent on sweep codes is not an error to log. A frame on
  // the PHY in cycle c carries the codes applied in c - 1 and returns its
  // DERR in c + DERR_LATENCY.
  localparam int MASK_DELAY = DERR_LATENCY + 1;

  logic [MASK_DELAY-1:0] derr_mask_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_mask_q <= '{default: '0};
    end else begin
      for (int pc = 0; pc < 2; pc++) begin
        derr_mask_q[pc] <= {derr_mask_q[pc][MASK_DELAY-2:0], window_apply[pc]};
      end
    end
  end

  for (genvar pc = 0; pc < 2; pc++) begin : g_derr
    assign train_csr_derr[pc] = (derr_mask_q[pc][MASK_DELAY-1] || align_busy) ? '0 : phy_derr[pc];
  end

  // Reconfiguration, power and registers
  assign train_recfg_active = align_running || (window_open != '0);
  assign train_pwr_pending = align_busy || (window_open != '0) || (window_wanted != '0);

  assign train_csr_status.wdqs_busy = align_busy;
  // A sweep waiting for the alignment at initialization counts as busy
  assign train_csr_status.deskew_busy = sweep_busy | deskew_init_q;
  assign train_csr_status.wdqs_fail = align_fail;
  assign train_csr_status.deskew_fail = sweep_fail;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      train_csr_result[pc] = sweep_result[pc];
      if (align_result[pc].load_wdqs || align_result[pc].fail)
        train_csr_result[pc] = align_result[pc];
    end
  end

endmodule
