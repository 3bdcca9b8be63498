// Reconfiguration sequencer of one channel and its only MRS source. It runs
// initialization, timing and MRS updates, its share of an ARFM level change
// and the MR8 writes of WDQS-to-CK training. Each MRS sequence holds refresh,
// quiesces the queues, precharges both PCs, writes the MRs back to back and
// commits the timing set in one cycle once tMOD has passed. MR8 requests of a
// running training go ahead of a waiting update, because that update in turn
// waits for the training to end. Training at initialization runs between the
// first commit and the opening of the ports, so no host burst goes out on
// untrained codes.
module chw_recfg_lane
  import chw_pkg::*;
  import chw_recfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shadows and requests
    input timing_t                    shadow_timing,
    input logic    [NUM_MRS-1:0][7:0] mr_shadow,
    input logic                       ecc_enable,
    input logic                       fill_enable,
    input logic                       init_req,
    input logic                       update_req,

    // ARFM coordination
    input  logic       arfm_start,
    input  logic       arfm_write,
    input  logic       arfm_commit,
    input  logic [1:0] arfm_level_active,
    input  logic [1:0] arfm_level_target,
    output logic       arfm_drained,
    output logic       arfm_written,

    // Status
    output logic lane_open,
    output logic update_busy,

    // Channel configuration
    output timing_t    timing,
    output dp_cfg_t    dp,
    output chan_mode_e mode,

    // Queues, refresh and data path
    output logic txq_quiesce,
    input  logic txq_idle,
    output logic refresh_enable,
    output logic refresh_hold,
    input  logic refresh_idle,
    output logic refresh_drain,
    input  logic refresh_raa_zero,
    input  logic chan_busy,
    input  logic dp_idle,

    // Command path
    output row_cand_t row_cand [2],
    input  logic      row_grant[2],
    output col_cand_t mrs_cand,
    input  logic      mrs_grant,
    output logic      dbi_reset,

    // Training
    input  logic train_mr8_req,
    input  logic train_wdqs2ck,
    output logic train_mr8_ack,
    output logic train_block,
    input  logic train_active,
    input  logic train_init_hold,
    output logic train_init_done,

    // Ports and device
    output logic fill_req[2],
    input logic fill_done[2],
    output logic axi_open[2],
    output logic dram_reset_n
);

  localparam int MOD_BITS = CK_TIMER_BITS + 1;
  localparam int SETTLE_BITS = $clog2(QUIESCE_SETTLE_CYCLES + 1);

  typedef logic [NUM_MRS-1:0][7:0] mr_file_t;

  // State
  lane_state_e state_q;
  lane_state_e state_next;
  lane_op_e op_q;
  lane_op_e op_next;
  mr_file_t active_mr_q;
  request_set_t pending_set_q;
  request_set_t current_set_q;
  logic [NUM_MRS-1:0] mrs_mask_q;
  logic [NUM_MRS-1:0] mrs_mask_next;
  logic [POWER_UP_BITS-1:0] power_up_q;
  logic [MOD_BITS-1:0] mod_wait_q;
  logic [SETTLE_BITS-1:0] settle_q;
  logic [CK_TIMER_BITS-1:0] reopen_wait_q;
  logic [1:0] preab_done_q;
  logic train_value_q;
  logic train_value_next;
  logic update_pending_q;
  logic initialized_q;
  logic open_q;
  logic ports_open_q;
  logic quiesce_q;
  logic quiesced_q;
  logic block_settled_q;
  logic reset_released_q;
  logic ack_q;
  logic dbi_reset_q;
  timing_t timing_q;
  dp_cfg_t dp_q;
  row_cand_t [1:0] row_cand_q;
  col_cand_t mrs_cand_q;

  // Request copies
  // An update request copies the shadows into the pending set, and the update
  // works from the current set, which takes the pending set when the update
  // starts to quiesce the channel. A request that arrives while the update
  // still waits in LANE_BLOCK or LANE_HOLD replaces the pending set and is
  // merged into it. Shadow writes after a request therefore wait for the next
  // one, also while an update runs. Initialization loads the current set
  // itself.
  // RL, WL and the auto-precharge values come from the MR file and T_POWER_UP
  // only from INIT_REQ, so the copies hold zero there and synthesis drops
  // those flops.
  request_set_t shadow_set;
  logic update_start;

  always_comb begin
    shadow_set.timing = shadow_timing;
    shadow_set.timing.rl = '0;
    shadow_set.timing.wl = '0;
    shadow_set.timing.ap_rtp = '0;
    shadow_set.timing.ap_wr = '0;
    shadow_set.timing.ap_ras = '0;
    shadow_set.timing.power_up = '0;
    shadow_set.mrs = mr_shadow;
    shadow_set.mrs[MR8][MR8_ARFM_LOW+:2] = '0;
    shadow_set.mrs[MR8][MR8_WDQS2CK] = 1'b0;
    shadow_set.ecc = ecc_enable;
  end

  // MR values to write
  logic [1:0] level_for_op;
  logic wdqs2ck_for_op;
  mr_file_t mr_target;
  logic [NUM_MRS-1:0] mr_changed;

  assign level_for_op = (op_q == OP_ARFM) ? arfm_level_target : arfm_level_active;
  assign wdqs2ck_for_op = ((op_q == OP_TRAIN_SET) || (op_q == OP_TRAIN_CLEAR)) ?
      train_value_q : active_mr_q[MR8][MR8_WDQS2CK];

  // MR8 carries the ARFM level and WDQS2CK, which only this unit changes, so
  // the shadow's copy of those bits is ignored.
  always_comb begin
    mr_target = current_set_q.mrs;
    mr_target[MR8][MR8_ARFM_LOW+:2] = level_for_op;
    mr_target[MR8][MR8_WDQS2CK] = wdqs2ck_for_op;
  end

  for (genvar mr = 0; mr < NUM_MRS; mr++) begin : g_changed
    assign mr_changed[mr] = (mr_target[mr] != active_mr_q[mr]);
  end

  function automatic logic [MR_INDEX_BITS-1:0] first_mr(input logic [NUM_MRS-1:0] mask);
    logic [MR_INDEX_BITS-1:0] index = '0;
    for (int mr = NUM_MRS - 1; mr >= 0; mr--) begin
      if (mask[mr]) index = MR_INDEX_BITS'(mr);
    end
    return index;
  endfunction

  // Commit values
  // The MR-held latencies come from the MR file, so the controller always
  // matches what the device was told. Power-up takes the shadows, which the
  // init sequence is about to write.
  // verilator lint_off UNUSEDSIGNAL
  // Only the latency and data-path fields of the MR file are committed
  mr_file_t commit_mrs;
  // verilator lint_on UNUSEDSIGNAL
  timing_t  commit_timing;
  dp_cfg_t  commit_dp;

  assign commit_mrs = (state_q == LANE_RESET) ? mr_shadow : active_mr_q;

  always_comb begin
    commit_timing = (state_q == LANE_RESET) ? shadow_set.timing : current_set_q.timing;
    commit_timing.power_up = (state_q == LANE_RESET) ? shadow_timing.power_up : timing_q.power_up;
    commit_timing.wl = CK_TIMER_BITS'(commit_mrs[1][4:0]);
    commit_timing.rl = commit_mrs[2];
    commit_timing.ap_wr = commit_mrs[3];
    commit_timing.ap_ras = commit_mrs[4];
    commit_timing.ap_rtp = CK_TIMER_BITS'(commit_mrs[6][3:0]);

    commit_dp.rd_dbi = commit_mrs[0][0];
    commit_dp.wr_dbi = commit_mrs[0][1];
    commit_dp.rd_dpar = commit_mrs[0][4];
    commit_dp.wr_dpar = commit_mrs[0][5];
    commit_dp.ca_parity = commit_mrs[0][6];
    commit_dp.ecc = (state_q == LANE_RESET) ? ecc_enable : current_set_q.ecc;
  end

  // Step conditions
  logic mod_done;
  logic reopen_done;
  logic train_request;
  logic preab_all_done;
  logic [NUM_MRS-1:0] mrs_mask_granted;
  logic last_mrs_granted;
  logic start_commit;
  logic mrs_enter;
  logic preab_enter;
  logic [NUM_MRS-1:0] mrs_mask_enter;

  assign mod_done = (mod_wait_q == '0) && !mrs_grant;
  assign reopen_done = (reopen_wait_q == '0);
  assign train_request = train_mr8_req && !ack_q;
  assign preab_all_done = (preab_done_q | {row_grant[1], row_grant[0]}) == 2'b11;
  assign mrs_mask_granted = mrs_mask_q & ~(NUM_MRS'(1) << mrs_cand_q.req.mr_addr);
  assign last_mrs_granted = mrs_grant && (mrs_mask_granted == '0);

  // MRs that a sequence starting from this state writes: all at power-up,
  // MR8 for ARFM and training, the changed ones for an update
  always_comb begin
    unique case (state_q)
      LANE_POWER_UP: mrs_mask_enter = '1;
      LANE_HOLD: mrs_mask_enter = mr_changed & (NUM_MRS'(1) << MR8);
      LANE_PREAB: mrs_mask_enter = (op_q == OP_UPDATE) ? mr_changed : (NUM_MRS'(1) << MR8);
      default: mrs_mask_enter = NUM_MRS'(1) << MR8;
    endcase
  end

  // Next state
  always_comb begin
    state_next = state_q;
    op_next = op_q;
    mrs_mask_next = mrs_mask_q;
    mrs_enter = 1'b0;
    preab_enter = 1'b0;
    train_value_next = train_value_q;
    start_commit = 1'b0;

    if (mrs_grant) mrs_mask_next = mrs_mask_granted;

    unique case (state_q)
      LANE_RESET: begin
        if (init_req) begin
          state_next = LANE_POWER_UP;
          op_next = OP_INIT;
        end
      end

      LANE_POWER_UP: begin
        if (power_up_q == '0) begin
          state_next = LANE_MRS;
          mrs_mask_next = mrs_mask_enter;
          mrs_enter = 1'b1;
        end
      end

      LANE_MRS: begin
        if (mrs_mask_q == '0 || last_mrs_granted) state_next = LANE_MOD;
      end

      LANE_MOD: begin
        if (mod_done && dp_idle && (reopen_done || op_q != OP_UPDATE)) begin
          unique case (op_q)
            OP_INIT: begin
              state_next   = LANE_NORMAL;
              start_commit = 1'b1;
            end
            OP_UPDATE: begin
              state_next   = LANE_NORMAL;
              start_commit = 1'b1;
            end
            OP_ARFM: state_next = LANE_ARFM_WAIT;
            OP_TRAIN_SET: state_next = LANE_WDQS;
            default: state_next = LANE_NORMAL;
          endcase
        end
      end

      LANE_FILL: begin
        if (!fill_enable || (fill_done[0] && fill_done[1])) state_next = LANE_NORMAL;
      end

      LANE_NORMAL, LANE_WDQS: begin
        if (train_request) begin
          state_next = LANE_HOLD;
          op_next = train_wdqs2ck ? OP_TRAIN_SET : OP_TRAIN_CLEAR;
          train_value_next = train_wdqs2ck;
        end else if (state_q == LANE_NORMAL && !ports_open_q) begin
          if (!train_init_hold) state_next = LANE_FILL;
        end else if (state_q == LANE_NORMAL && arfm_start) begin
          state_next = LANE_BLOCK;
          op_next = OP_ARFM;
        end else if (state_q == LANE_NORMAL && update_pending_q) begin
          state_next = LANE_BLOCK;
          op_next = OP_UPDATE;
        end
      end

      LANE_BLOCK: begin
        if (train_request) begin
          state_next = LANE_HOLD;
          op_next = train_wdqs2ck ? OP_TRAIN_SET : OP_TRAIN_CLEAR;
          train_value_next = train_wdqs2ck;
        end else if (block_settled_q && !train_active && !active_mr_q[MR8][MR8_WDQS2CK] && mod_done)
        begin
          state_next = (op_q == OP_ARFM) ? LANE_QUIESCE : LANE_HOLD;
        end
      end

      LANE_HOLD: begin
        if (refresh_idle) begin
          if (op_q == OP_ARFM) begin
            state_next = LANE_MRS;
            mrs_mask_next = mrs_mask_enter;
            mrs_enter = 1'b1;
          end else begin
            state_next = LANE_QUIESCE;
          end
        end
      end

      // Leaving WDQS-to-CK mode needs no PREab: every bank is closed since
      // the set, and the device would not take a PREab in that mode
      LANE_QUIESCE: begin
        if (settle_q == '0 && txq_idle && !chan_busy) begin
          if (op_q == OP_TRAIN_CLEAR) begin
            state_next = LANE_MRS;
            mrs_mask_next = mrs_mask_enter;
            mrs_enter = 1'b1;
          end else begin
            state_next  = LANE_PREAB;
            preab_enter = 1'b1;
          end
        end
      end

      LANE_PREAB: begin
        if (preab_all_done) begin
          if (op_q == OP_ARFM) begin
            state_next = LANE_DRAIN;
          end else begin
            state_next = LANE_MRS;
            mrs_mask_next = mrs_mask_enter;
            mrs_enter = 1'b1;
          end
        end
      end

      LANE_DRAIN: begin
        if (arfm_write && refresh_raa_zero) state_next = LANE_HOLD;
      end

      LANE_ARFM_WAIT: begin
        if (arfm_commit) state_next = LANE_NORMAL;
      end

      default: state_next = LANE_RESET;
    endcase
  end

  // Candidates for the next cycle
  // A grant only selects between candidates formed from flops: the MRS after
  // the granted one, the same MRS again, or the first MRS of a sequence that
  // starts, and a PREab candidate drops at its grant.
  function automatic col_cand_t mrs_from_mask(input logic [NUM_MRS-1:0] mask,
                                              input mr_file_t target);
    col_cand_t cand;
    logic [MR_INDEX_BITS-1:0] mr;
    mr = first_mr(mask);
    cand = '0;
    cand.valid = (mask != '0);
    cand.req.cmd = COL_MRS;
    cand.req.mr_addr = 5'(mr);
    cand.req.mr_op = target[mr];
    return cand;
  endfunction

  col_cand_t mrs_cand_granted;
  col_cand_t mrs_cand_kept;
  col_cand_t mrs_cand_enter;
  col_cand_t mrs_cand_next;
  row_cand_t [1:0] row_cand_next;

  assign mrs_cand_granted = mrs_from_mask(mrs_mask_granted, mr_target);
  assign mrs_cand_kept = mrs_from_mask(mrs_mask_q, mr_target);
  assign mrs_cand_enter = mrs_from_mask(mrs_mask_enter, mr_target);

  always_comb begin
    if (state_q == LANE_MRS) mrs_cand_next = mrs_grant ? mrs_cand_granted : mrs_cand_kept;
    else if (mrs_enter) mrs_cand_next = mrs_cand_enter;
    else mrs_cand_next = '0;
  end

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      row_cand_next[pc] = '0;
      row_cand_next[pc].req.cmd = ROW_PREAB;
      if (state_q == LANE_PREAB) row_cand_next[pc].valid = !preab_done_q[pc] && !row_grant[pc];
      else row_cand_next[pc].valid = preab_enter;
    end
  end

  // tMOD timer in CK. An MRS granted in cycle g is on the pins by CK 3g+8;
  // a command granted in cycle k+1 lands no earlier than CK 3k+9. Loading
  // tMOD-4 and counting down by three ends the wait in the first cycle k whose
  // successors are clear of tMOD.
  logic [MOD_BITS-1:0] mod_load;

  assign mod_load = (MOD_BITS'(timing_q.mod) > MOD_BITS'(4)) ? MOD_BITS'(timing_q.mod) - MOD_BITS'(4) : '0;

  // Reopen wait of an update that raises tRC or tFAW
  // The bank timers keep the old tRC and tFAW for ACTs granted before the
  // update. An update that raises either therefore commits no earlier than
  // the larger new value after the last PREab, which follows every earlier
  // ACT, so the first ACT after the commit meets the new value.
  logic [CK_TIMER_BITS-1:0] reopen_load;
  logic act_spacing_raised;

  assign act_spacing_raised = (current_set_q.timing.rc > timing_q.rc) ||
      (current_set_q.timing.faw > timing_q.faw);
  assign reopen_load = (current_set_q.timing.rc > current_set_q.timing.faw) ?
      current_set_q.timing.rc : current_set_q.timing.faw;

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LANE_RESET;
      op_q <= OP_INIT;
      active_mr_q <= '0;
      mrs_mask_q <= '0;
      power_up_q <= '0;
      mod_wait_q <= '0;
      settle_q <= '0;
      reopen_wait_q <= '0;
      preab_done_q <= '0;
      train_value_q <= 1'b0;
      update_pending_q <= 1'b0;
      initialized_q <= 1'b0;
      open_q <= 1'b0;
      ports_open_q <= 1'b0;
      quiesce_q <= 1'b0;
      quiesced_q <= 1'b0;
      block_settled_q <= 1'b0;
      reset_released_q <= 1'b0;
      ack_q <= 1'b0;
      dbi_reset_q <= 1'b0;
      timing_q <= '0;
      dp_q <= '0;
      row_cand_q <= '0;
      mrs_cand_q <= '0;
    end else begin
      state_q <= state_next;
      op_q <= op_next;
      mrs_mask_q <= mrs_mask_next;
      train_value_q <= train_value_next;
      row_cand_q <= row_cand_next;
      mrs_cand_q <= mrs_cand_next;
      dbi_reset_q <= mrs_grant;
      block_settled_q <= (state_q == LANE_BLOCK) && (state_next == LANE_BLOCK);
      ack_q <= (state_q == LANE_MOD) && (state_next != LANE_MOD) &&
          ((op_q == OP_TRAIN_SET) || (op_q == OP_TRAIN_CLEAR));

      // Power-up
      if (state_q == LANE_RESET && init_req) begin
        reset_released_q <= 1'b1;
        power_up_q <= shadow_timing.power_up;
        timing_q <= commit_timing;
        dp_q <= commit_dp;
      end else if (power_up_q != '0) begin
        power_up_q <= power_up_q - 1'b1;
      end

      // MR file and tMOD
      if (mrs_grant) begin
        active_mr_q[mrs_cand_q.req.mr_addr[MR_INDEX_BITS-1:0]] <= mrs_cand_q.req.mr_op;
        mod_wait_q <= mod_load;
      end else if (mod_wait_q > MOD_BITS'(CK_PER_CYCLE)) begin
        mod_wait_q <= mod_wait_q - MOD_BITS'(CK_PER_CYCLE);
      end else begin
        mod_wait_q <= '0;
      end

      // Commit
      if (start_commit) begin
        timing_q <= commit_timing;
        dp_q <= commit_dp;
        initialized_q <= 1'b1;
      end

      // Quiesce and precharge
      // The queues stop picking first and the mode stays normal until their
      // window is empty, because the slot packer grants queue commands only
      // in the normal mode and the window could not drain otherwise.
      if (state_next == LANE_QUIESCE && state_q != LANE_QUIESCE) begin
        quiesce_q <= 1'b1;
        settle_q  <= SETTLE_BITS'(QUIESCE_SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (state_next == LANE_PREAB && state_q != LANE_PREAB) quiesced_q <= 1'b1;
      if (state_next == LANE_NORMAL || state_next == LANE_FILL) begin
        quiesce_q  <= 1'b0;
        quiesced_q <= 1'b0;
      end

      if (state_q == LANE_PREAB && state_next != LANE_PREAB && op_q == OP_UPDATE &&
          act_spacing_raised) begin
        reopen_wait_q <= reopen_load;
      end else if (reopen_wait_q > CK_TIMER_BITS'(CK_PER_CYCLE)) begin
        reopen_wait_q <= reopen_wait_q - CK_TIMER_BITS'(CK_PER_CYCLE);
      end else begin
        reopen_wait_q <= '0;
      end

      if (state_q != LANE_PREAB) preab_done_q <= '0;
      else preab_done_q <= preab_done_q | {row_grant[1], row_grant[0]};

      // Requests and opening
      if (update_req) update_pending_q <= 1'b1;
      else if (update_start) update_pending_q <= 1'b0;
      // The ports open with the fill request, because each port takes its
      // fill decision in its first open cycle
      if (state_q != LANE_FILL && state_next == LANE_FILL) ports_open_q <= 1'b1;
      if (state_q == LANE_FILL && state_next == LANE_NORMAL) open_q <= 1'b1;
    end
  end

  // Request copies
  assign update_start = (state_q == LANE_HOLD) && (state_next == LANE_QUIESCE) &&
      (op_q == OP_UPDATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_set_q <= '0;
    end else if (update_req) begin
      pending_set_q <= shadow_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_set_q <= '0;
    end else if (state_q == LANE_RESET && init_req) begin
      current_set_q <= shadow_set;
    end else if (update_start) begin
      current_set_q <= pending_set_q;
    end
  end

  // Outputs
  logic run_ops_block;
  logic hold_state;

  assign run_ops_block = (op_q == OP_UPDATE) || (op_q == OP_ARFM);
  assign hold_state = (state_q == LANE_HOLD) || (state_q == LANE_MRS) || (state_q == LANE_MOD) ||
      (((state_q == LANE_QUIESCE) || (state_q == LANE_PREAB)) && (op_q != OP_ARFM));

  assign arfm_drained = (state_q == LANE_DRAIN) && refresh_raa_zero;
  assign arfm_written = (state_q == LANE_ARFM_WAIT);
  assign lane_open = open_q;
  assign update_busy = update_pending_q || ((op_q == OP_UPDATE) && (state_q != LANE_NORMAL));
  assign timing = timing_q;
  assign dp = dp_q;
  // The initial MRS sequence runs quiesced: the DRAM is out of reset, but the
  // queues may not issue until the first commit. WDQS-to-CK mode follows the
  // MR file, from the grant of the MRS that sets WDQS2CK to the grant of the
  // one that clears it.
  always_comb begin
    if (state_q inside {LANE_RESET, LANE_POWER_UP}) mode = MODE_RESET;
    else if (active_mr_q[MR8][MR8_WDQS2CK]) mode = MODE_WDQS_TRAIN;
    else if (!initialized_q || quiesced_q) mode = MODE_QUIESCED;
    else mode = MODE_NORMAL;
  end
  assign txq_quiesce = !initialized_q || quiesce_q;
  assign refresh_enable = initialized_q;
  assign refresh_hold = hold_state;
  assign refresh_drain = (state_q == LANE_DRAIN);
  assign row_cand[0] = row_cand_q[0];
  assign row_cand[1] = row_cand_q[1];
  assign mrs_cand = mrs_cand_q;
  assign dbi_reset = dbi_reset_q;
  assign train_mr8_ack = ack_q;
  assign train_block = !initialized_q || (run_ops_block && (state_q != LANE_NORMAL));
  assign train_init_done = initialized_q;
  assign fill_req[0] = (state_q == LANE_FILL) && fill_enable;
  assign fill_req[1] = (state_q == LANE_FILL) && fill_enable;
  assign axi_open[0] = ports_open_q;
  assign axi_open[1] = ports_open_q;
  assign dram_reset_n = reset_released_q;

endmodule
