// Bound checker for chw_train
module chw_train_checker
  import chw_pkg::*;
  import chw_train_pkg::*;
(
    // The checker takes whole structs and looks at a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                clk,
    input logic                rst_n,
    input train_cfg_t          cfg_train,
    input map_cfg_t            cfg_map                [2],
    input chan_mode_e          cfg_mode,
    input pwr_state_e          pwr_train_state,
    input logic                pwr_train_entry,
    input logic                recfg_train_block,
    input logic                refresh_train_urgent   [2],
    input logic                refresh_train_act_block[2],
    input logic                pack_train_rfc_busy    [2],
    input logic                train_recfg_mr8_req,
    input logic                train_recfg_wdqs2ck,
    input logic                train_recfg_active,
    input logic                recfg_train_mr8_ack,
    input logic                train_txq_hold         [2],
    input logic                txq_train_idle         [2],
    input logic                txq_train_bank_wait    [2],
    input row_cand_t           train_pack_row_cand    [2],
    input logic                pack_train_row_grant   [2],
    input col_cand_t           train_pack_col_cand    [2],
    input logic                pack_train_col_grant   [2],
    input phy_delay_t          csr_delay              [2],
    input phy_delay_t          train_phy_delay        [2],
    input train_result_t       train_csr_result       [2],
    input logic                align_busy,
    input logic                align_running,
    input logic                align_apply,
    input logic          [2:0] align_run,
    input train_result_t       align_result           [2],
    input train_result_t       sweep_result           [2],
    input logic          [1:0] window_open,
    input logic          [1:0] window_apply,
    input logic          [1:0] compare_valid,
    input logic          [1:0] compare_pattern_b,
    input logic          [1:0] reads_issued           [2],
    input logic          [1:0] reads_returned         [2]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // MR8 handshake: a request stays up with its value until its acknowledge
  a_mr8_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_recfg_mr8_req && !recfg_train_mr8_ack |=> train_recfg_mr8_req
      && $stable(
      train_recfg_wdqs2ck
  ))
  else $error("MR8 request dropped or changed before its acknowledge");

  a_mr8_ack_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) recfg_train_mr8_ack |-> train_recfg_mr8_req);

  a_mr8_request_in_alignment :
  assert property (@(posedge clk) disable iff (!rst_n) train_recfg_mr8_req |-> align_running);

  // An alignment asks for MR8 only in the active state with no power entry
  // in progress
  a_alignment_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      align_running
  ) |-> $past(
      pwr_train_state == PSTATE_ACTIVE && !pwr_train_entry && window_open == '0
  ))
  else $error("alignment started while not allowed");

  // Alignment and windows exclude each other
  a_alignment_without_window :
  assert property (@(posedge clk) disable iff (!rst_n) align_running |-> window_open == '0)
  else $error("alignment running beside a deskew window");

  // WDQS runs only in WDQS-to-CK mode and in whole cycles
  a_wdqs_run_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_run != '0 |-> cfg_mode == MODE_WDQS_TRAIN)
  else $error("WDQS runs outside WDQS-to-CK mode");

  a_wdqs_run_whole :
  assert property (@(posedge clk) disable iff (!rst_n) align_run inside {3'b000, 3'b111});

  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    // Previous values of this PC's elements, as $past would give them. A
    // $past of an element of an unpacked array stops Verilator, and a $past
    // of a copy local to this block fired falsely there on PC1.
    logic             urgent_previous;
    logic             act_block_previous;
    logic             rfc_busy_previous;
    logic             idle_previous;
    logic             bank_wait_previous;
    logic             hold_previous;
    logic       [1:0] issued_previous;
    logic       [1:0] returned_previous;
    row_req_t         row_request_previous;
    col_cand_t        col_cand_previous;
    phy_delay_t       delay_previous;

    always_ff @(posedge clk) begin
      urgent_previous      <= refresh_train_urgent[pc];
      act_block_previous   <= refresh_train_act_block[pc];
      rfc_busy_previous    <= pack_train_rfc_busy[pc];
      idle_previous        <= txq_train_idle[pc];
      bank_wait_previous   <= txq_train_bank_wait[pc];
      hold_previous        <= train_txq_hold[pc];
      issued_previous      <= reads_issued[pc];
      returned_previous    <= reads_returned[pc];
      row_request_previous <= train_pack_row_cand[pc].req;
      col_cand_previous    <= train_pack_col_cand[pc];
      delay_previous       <= csr_delay[pc];
    end

    // Window start and stay. No window starts while a power entry is in
    // progress, so the entry is cancelled before its grant and the window
    // stays in the active state to its end.
    a_window_start :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        window_open[pc]
    ) |-> $past(
        pwr_train_state == PSTATE_ACTIVE && !pwr_train_entry && cfg_mode == MODE_NORMAL &&
        !recfg_train_block && !align_busy
    ) && !urgent_previous)
    else $error("PC%0d window opened while not allowed", pc);

    // Nor while its ACT is held off by RAAMMT or an all-bank tRFC
    a_window_start_act_ready :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        window_open[pc]
    ) |-> !act_block_previous && !rfc_busy_previous)
    else $error("PC%0d window opened with its ACT blocked by refresh", pc);

    // Nor while a request to bank 0 queued under the last hold is unpicked
    a_window_start_bank_turn :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        window_open[pc]
    ) |-> !bank_wait_previous)
    else $error("PC%0d window opened before the queue's turn at bank 0", pc);

    a_window_power_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_open[pc] |-> pwr_train_state == PSTATE_ACTIVE && cfg_mode == MODE_NORMAL)
    else $error("PC%0d window open outside the active normal mode", pc);

    a_window_holds_recfg :
    assert property (@(posedge clk) disable iff (!rst_n) window_open[pc] |-> train_recfg_active);

    a_hold_is_window :
    assert property (@(posedge clk) disable iff (!rst_n) train_txq_hold[pc] == window_open[pc]);

    // The hold ends only after every read of the window returned
    a_release_after_reads :
    assert property (@(posedge clk) disable iff (!rst_n) hold_previous && !train_txq_hold[pc] |->
        returned_previous == issued_previous)
    else $error("PC%0d hold released with a training read outstanding", pc);

    a_reads_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        reads_returned[pc] <= reads_issued[pc] && reads_issued[pc] <= 2'd2);

    // Results come in burst order, pattern A first
    a_result_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        compare_valid[pc] |-> compare_pattern_b[pc] == (reads_returned[pc] == 2'd1));

    // Candidates: bank 0 only, inside the window, withdrawn after the grant
    a_row_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
        train_pack_row_cand[pc].valid |-> train_txq_hold[pc]
        && train_pack_row_cand[pc].req.bank == '0
        && (train_pack_row_cand[pc].req.cmd == ROW_PREPB
        || (train_pack_row_cand[pc].req.cmd == ROW_ACT
        && train_pack_row_cand[pc].req.row == cfg_map[pc].train_row)));

    a_col_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
        train_pack_col_cand[pc].valid |-> train_txq_hold[pc]
        && window_apply[pc] && train_pack_col_cand[pc].req.bank == '0
        && train_pack_col_cand[pc].req.col < col_t'(2)
        && train_pack_col_cand[pc].req.cmd inside {COL_WR, COL_RD}
        && !train_pack_col_cand[pc].req.auto_pre
        && train_pack_col_cand[pc].tag.dest == TAG_TRAIN
        && train_pack_col_cand[pc].tag.half == train_pack_col_cand[pc].req.col[0]);

    // Sweep codes only with the queue and the data paths idle
    a_codes_after_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        window_apply[pc]
    ) |-> idle_previous && train_txq_hold[pc])
    else $error("PC%0d sweep codes applied with host bursts in flight", pc);

    a_row_grant_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_row_grant[pc] |-> train_pack_row_cand[pc].valid);

    a_col_grant_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_col_grant[pc] |-> train_pack_col_cand[pc].valid);

    a_row_withdrawn :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_row_grant[pc] |=> !train_pack_row_cand[pc].valid
        || train_pack_row_cand[pc].req != row_request_previous);

    a_col_withdrawn :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_col_grant[pc] |=> !train_pack_col_cand[pc].valid
        || train_pack_col_cand[pc].req != col_cand_previous.req);

    // A candidate left without a grant is offered again unchanged or
    // withdrawn, never swapped for another command
    a_row_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        train_pack_row_cand[pc].valid && !pack_train_row_grant[pc] |=> !train_pack_row_cand[pc].valid
        || train_pack_row_cand[pc].req == row_request_previous);

    a_col_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        train_pack_col_cand[pc].valid && !pack_train_col_grant[pc] |=> !train_pack_col_cand[pc].valid
        || train_pack_col_cand[pc] == col_cand_previous);

    // Window length and gap. A window is held to the DESKEW_LENGTH of two
    // cycles before its hold rises, and the gap after it to the DESKEW_GAP of
    // its last hold cycle.
    int hold_cycles;
    int gap_cycles;
    bit released;
    logic [$bits(cfg_train.length)-1:0] length_previous;
    logic [$bits(cfg_train.length)-1:0] window_length;
    logic [$bits(cfg_train.gap)-1:0] window_gap;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_cycles <= 0;
        gap_cycles <= 0;
        released <= 1'b0;
        length_previous <= '0;
        window_length <= '0;
        window_gap <= '0;
      end else begin
        hold_cycles <= train_txq_hold[pc] ? hold_cycles + 1 : 0;
        gap_cycles  <= train_txq_hold[pc] ? 0 : gap_cycles + 1;
        if (hold_previous && !train_txq_hold[pc]) released <= 1'b1;
        length_previous <= cfg_train.length;
        if (!train_txq_hold[pc]) window_length <= length_previous;
        if (train_txq_hold[pc]) window_gap <= cfg_train.gap;
      end
    end

    a_window_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        train_txq_hold[pc] |-> hold_cycles < int'(window_length))
    else $error("PC%0d window longer than %0d cycles", pc, window_length);

    a_window_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        !hold_previous && train_txq_hold[pc] && released |-> gap_cycles >= int'(window_gap))
    else $error("PC%0d window opened within the gap after the one before", pc);

    // PHY codes: the registers outside alignment and windows
    a_phy_codes_registers :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        align_apply
    ) && !$past(
        window_apply[pc]
    ) |-> train_phy_delay[pc] == delay_previous);

    a_phy_run_whole :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        align_apply
    ) |-> train_phy_delay[pc].wdqs_run inside {3'b000, 3'b111});

    // One report per cycle and PC
    a_one_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        !((align_result[pc].load_wdqs || align_result[pc].fail)
        && (sweep_result[pc].load_rd || sweep_result[pc].load_wr || sweep_result[pc].fail)))
    else $error("PC%0d alignment and deskew reported in one cycle", pc);

    a_report_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        train_csr_result[pc].fail |-> train_csr_result[pc].fail_kind != train_kind_e'(0)
        && (train_csr_result[pc].fail_kind != TRAIN_KIND_WDQS
        || train_csr_result[pc].fail_groups == '0));
  end

endmodule

bind chw_train chw_train_checker u_chw_train_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_train              (cfg_train),
    .cfg_map                (cfg_map),
    .cfg_mode               (cfg_mode),
    .pwr_train_state        (pwr_train_state),
    .pwr_train_entry        (pwr_train_entry),
    .recfg_train_block      (recfg_train_block),
    .refresh_train_urgent   (refresh_train_urgent),
    .refresh_train_act_block(refresh_train_act_block),
    .pack_train_rfc_busy    (pack_train_rfc_busy),
    .train_recfg_mr8_req    (train_recfg_mr8_req),
    .train_recfg_wdqs2ck    (train_recfg_wdqs2ck),
    .train_recfg_active     (train_recfg_active),
    .recfg_train_mr8_ack    (recfg_train_mr8_ack),
    .train_txq_hold         (train_txq_hold),
    .txq_train_idle         (txq_train_idle),
    .txq_train_bank_wait    (txq_train_bank_wait),
    .train_pack_row_cand    (train_pack_row_cand),
    .pack_train_row_grant   (pack_train_row_grant),
    .train_pack_col_cand    (train_pack_col_cand),
    .pack_train_col_grant   (pack_train_col_grant),
    .csr_delay              (csr_delay),
    .train_phy_delay        (train_phy_delay),
    .train_csr_result       (train_csr_result),
    .align_busy             (align_busy),
    .align_running          (align_running),
    .align_apply            (align_apply),
    .align_run              (align_run),
    .align_result           (align_result),
    .sweep_result           (sweep_result),
    .window_open            (window_open),
    .window_apply           (window_apply),
    .compare_valid          (compare_valid),
    .compare_pattern_b      (compare_pattern_b),
    .reads_issued           (reads_issued),
    .reads_returned         (reads_returned)
);
