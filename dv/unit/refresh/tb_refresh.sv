// Unit testbench for chw_refresh. A behavioral grant model stands in for the
// command path (bank states, tRP, tRFC, random ACT traffic and the precharge
// of held banks), and a reference ledger written from the specification
// checks the debt, the REFpb rounds, the rolling tREFI window and the RAA
// counters of every bank against the design on every cycle. Self-refresh
// stays and power-down are driven as the power unit and the slot packer
// drive them, and the reference counts tREFI in the CK that the device
// spends outside self-refresh.
module tb_refresh
  import chw_pkg::*;
#(
    parameter int SID_BITS = 2
);

  localparam int NUM_SIDS = 1 << SID_BITS;
  localparam int NUM_BANKS = 16 << SID_BITS;
  localparam int WATCHDOG_CYCLES = 400000;

  // Timing of the stand-in, in cycles, and the DUT timing set in CK
  localparam int REFI_CK = 1200;
  localparam int RFCAB_CK = 90;
  localparam int RFCPB_CK = 45;
  localparam int RP_CYCLES = 8;
  localparam int RC_CYCLES = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  refresh_cfg_t cfg_refresh;
  timing_t cfg_timing;
  logic [1:0] cfg_arfm_level;
  pc_grants_t pack_pc_grants[2];
  logic [MAX_BANKS-1:0] txq_refresh_bank_demand[2];
  logic [MAX_BANKS-1:0] pack_bank_open[2];
  logic [MAX_BANKS-1:0] refresh_txq_bank_hold[2];
  logic [MAX_BANKS-1:0] refresh_txq_act_block[2];
  row_cand_t refresh_pack_cand[2];
  logic refresh_pack_urgent[2];
  logic pack_refresh_grant[2];
  logic recfg_refresh_enable;
  logic recfg_refresh_hold;
  logic refresh_recfg_idle;
  logic recfg_refresh_drain;
  logic refresh_recfg_raa_zero;
  logic pwr_refresh_self_refresh;
  logic pwr_refresh_power_down;
  logic pwr_refresh_raa_clear;
  logic [1:0] refresh_csr_debt_alarm;

  chw_refresh #(
      .SID_BITS(SID_BITS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_refresh             (cfg_refresh),
      .cfg_timing              (cfg_timing),
      .cfg_arfm_level          (cfg_arfm_level),
      .pack_pc_grants          (pack_pc_grants),
      .txq_refresh_bank_demand (txq_refresh_bank_demand),
      .pack_bank_open          (pack_bank_open),
      .refresh_txq_bank_hold   (refresh_txq_bank_hold),
      .refresh_txq_act_block   (refresh_txq_act_block),
      .refresh_pack_cand       (refresh_pack_cand),
      .refresh_pack_urgent     (refresh_pack_urgent),
      .pack_refresh_grant      (pack_refresh_grant),
      .recfg_refresh_enable    (recfg_refresh_enable),
      .recfg_refresh_hold      (recfg_refresh_hold),
      .refresh_recfg_idle      (refresh_recfg_idle),
      .recfg_refresh_drain     (recfg_refresh_drain),
      .refresh_recfg_raa_zero  (refresh_recfg_raa_zero),
      .pwr_refresh_self_refresh(pwr_refresh_self_refresh),
      .pwr_refresh_power_down  (pwr_refresh_power_down),
      .pwr_refresh_raa_clear   (pwr_refresh_raa_clear),
      .refresh_csr_debt_alarm  (refresh_csr_debt_alarm)
  );

  // ---------------------------------------------------------------------------
  // Stimulus knobs

  string scenario;
  int errors = 0;
  longint cycle = 0;
  int act_percent = 30;
  int close_percent = 5;
  int demand_percent = 20;
  bit busy_sid0 = 0;
  bit saturate = 0;
  int hot_banks = 0;  // 0 = ACTs to any bank, else to the first hot_banks banks
  int refpb_gap = 0;  // cycles from one REFpb to the next on a PC, as tRREFD spaces them
  bit serve_rows = 0;  // a RD follows each ACT, and only used rows close at random

  // ---------------------------------------------------------------------------
  // Command-path stand-in state

  bit bank_open_state[2][NUM_BANKS];
  longint bank_ready[2][NUM_BANKS];  // tRP and tRFCpb
  longint bank_act_ready[2][NUM_BANKS];  // tRC
  longint pc_ready[2];  // tRFCab
  longint refpb_ready[2];  // REFpb spacing
  row_grant_t row_grant_next[2];
  bit bank_served[2][NUM_BANKS];  // a RD since the ACT
  longint column_due[2][NUM_BANKS];  // cycle of the RD after an ACT

  // ---------------------------------------------------------------------------
  // Reference model

  int ref_debt[2][NUM_SIDS];
  bit [15:0] ref_mask[2][NUM_SIDS];
  longint ref_window[2][NUM_SIDS][$];  // CK of each REFab equivalent
  int ref_raa[2][NUM_BANKS];
  longint ref_round_done_ck[2];
  int ref_acc;
  int ref_refi = REFI_CK;
  longint now_ck;

  // Reconfiguration stand-in: after the idle report under a hold, refresh
  // must offer nothing until the commit
  bit hold_taken = 0;
  int commit_charges = 0;
  int hold_waits = 0;
  int hold_wait_max = 0;

  // Power-state stand-in
  // A power command queued here is granted in the next step on both PCs,
  // with its half, and the self-refresh level follows it one cycle later.
  // Within a stay the design may count the CK of the SRE cycle before it
  // knows the SRE half, so its debt is compared again from the second
  // cycle after the SRX grant.
  row_cmd_e power_cmd = ROW_NOP;
  int power_half = 0;
  bit device_in_sr = 0;
  bit sr_level_next = 0;
  longint debt_check_from = 0;
  int stays = 0;
  int wakes = 0;
  longint power_down_cycles = 0;

  // Coverage
  int max_debt = 0;
  int max_window = 0;
  int interrupts = 0;
  int rounds_sid0 = 0;
  int ticks = 0;
  int refab_count = 0;
  int refpb_count = 0;
  int rfmpb_count = 0;
  int rfmab_count = 0;
  int act_block_seen = 0;
  bit check_rfm_priority = 0;
  bit check_barred_holds = 0;
  int barred_run[2] = '{0, 0};
  int barred_blocked = 0;
  int barred_held = 0;
  int rfm_passed_over[2] = '{0, 0};
  int rfm_passed_over_max = 0;
  int urgent_seen = 0;
  int useful_acts = 0;
  int unused_closes = 0;
  int held_unused_closes = 0;

  function automatic raa_thresholds_t level_thresholds();
    return cfg_refresh.level[cfg_arfm_level];
  endfunction

  function automatic bit rfm_recognized();
    // Table 37 of the HBM3 operations chapter, written out row by row
    bit rfm = cfg_refresh.dev_rfm;
    bit arfm = cfg_refresh.dev_arfm;
    if (!rfm && !arfm) return 0;  // RNOP at 00, illegal otherwise
    if (!rfm && arfm) return (cfg_arfm_level != 2'b00);  // RNOP at 00, RFM at A-C
    if (rfm && !arfm) return (cfg_arfm_level == 2'b00);  // RFM at 00, illegal otherwise
    return 1;
  endfunction

  function automatic bit raa_counting();
    return recfg_refresh_enable && cfg_refresh.raa_enable[cfg_arfm_level];
  endfunction

  // A payment leaves the window once it is one tREFI old, with the tREFI in
  // force at each moment, and does not return after a rise
  task automatic prune_windows();
    for (int pc = 0; pc < 2; pc++) begin
      for (int sid = 0; sid < NUM_SIDS; sid++) begin
        while (ref_window[pc][sid].size() > 0 && now_ck - ref_window[pc][sid][0] >= ref_refi) begin
          void'(ref_window[pc][sid].pop_front());
        end
      end
    end
  endtask

  function automatic int window_count(int pc, int sid);
    int count = 0;
    for (int i = 0; i < ref_window[pc][sid].size(); i++) begin
      if (now_ck - ref_window[pc][sid][i] < ref_refi) count++;
    end
    return count;
  endfunction

  task automatic pay(int pc, int sid);
    int count;
    ref_debt[pc][sid] -= 16;
    ref_window[pc][sid].push_back(now_ck);
    while (ref_window[pc][sid].size() > 0 && now_ck - ref_window[pc][sid][0] >= ref_refi) begin
      void'(ref_window[pc][sid].pop_front());
    end
    count = window_count(pc, sid);
    if (count > max_window) max_window = count;
    if (count > 9) begin
      $error("pc %0d sid %0d: %0d refreshes inside one tREFI", pc, sid, count);
      errors++;
    end
    if (ref_debt[pc][sid] < -128) begin
      $error("pc %0d sid %0d: more than 8 refreshes pulled in", pc, sid);
      errors++;
    end
  endtask

  // One registered grant of the broadcast, as the DUT sees it this cycle
  task automatic model_grant(int pc, row_grant_t grant);
    int bank;
    int sid;
    int ba;
    raa_thresholds_t thr;
    thr = level_thresholds();
    if (!grant.valid) return;
    bank = int'(grant.req.bank);
    sid  = bank / 16;
    ba   = bank % 16;
    unique case (grant.req.cmd)
      ROW_ACT: begin
        if (raa_counting()) begin
          if (ref_raa[pc][bank] >= int'(thr.mmt) && thr.mmt != 0) begin
            $error("pc %0d: ACT to bank %0d at RAAMMT (RAA %0d)", pc, bank, ref_raa[pc][bank]);
            errors++;
          end
          if (ref_raa[pc][bank] < 255) ref_raa[pc][bank]++;
        end
      end
      ROW_REFAB: begin
        refab_count++;
        for (int s = 0; s < NUM_SIDS; s++) begin
          if (ref_mask[pc][s] != 0) interrupts++;
          ref_mask[pc][s] = 0;
          pay(pc, s);
        end
        if (raa_counting()) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            ref_raa[pc][b] = (ref_raa[pc][b] > int'(thr.dec)) ? ref_raa[pc][b] - int'(thr.dec) : 0;
          end
        end
      end
      ROW_REFPB: begin
        refpb_count++;
        if (now_ck - ref_round_done_ck[pc] < RFCPB_CK) begin
          $error("pc %0d: REFpb within tRFCpb of a completed round", pc);
          errors++;
        end
        if (ref_mask[pc][sid][ba]) begin
          $error("pc %0d: REFpb to bank %0d twice in one round", pc, bank);
          errors++;
        end
        ref_mask[pc][sid][ba] = 1'b1;
        if (ref_mask[pc][sid] == 16'hffff) begin
          ref_mask[pc][sid] = 0;
          ref_round_done_ck[pc] = now_ck;
          if (sid == 0) rounds_sid0++;
          pay(pc, sid);
        end
        if (raa_counting()) begin
          ref_raa[pc][bank] = (ref_raa[pc][bank] > int'(thr.dec)) ? ref_raa[pc][bank] - int'(thr.dec) : 0;
        end
      end
      ROW_RFMPB, ROW_RFMAB: begin
        if (grant.req.cmd == ROW_RFMPB) rfmpb_count++;
        else rfmab_count++;
        if (!rfm_recognized()) begin
          $error("pc %0d: RFM sent where Table 37 says the device ignores it", pc);
          errors++;
        end
        if (now_ck - ref_round_done_ck[pc] < RFCPB_CK) begin
          $error("pc %0d: RFM within tRFCpb of a completed round", pc);
          errors++;
        end
        if (raa_counting() && rfm_recognized()) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (grant.req.cmd == ROW_RFMAB || b == bank) begin
              ref_raa[pc][b] = (ref_raa[pc][b] > int'(thr.imt)) ? ref_raa[pc][b] - int'(thr.imt) : 0;
            end
          end
        end
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Grant decision of the stand-in for one PC in this cycle

  function automatic bit all_closed_ready(int pc);
    if (pc_ready[pc] > cycle) return 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_open_state[pc][b] || bank_ready[pc][b] > cycle) return 0;
    end
    return 1;
  endfunction

  function automatic bit refresh_legal(int pc, row_req_t req);
    int bank = int'(req.bank);
    if (req.cmd == ROW_REFAB || req.cmd == ROW_RFMAB) return all_closed_ready(pc);
    if (req.cmd == ROW_REFPB && refpb_ready[pc] > cycle) return 0;
    return pc_ready[pc] <= cycle && !bank_open_state[pc][bank] && bank_ready[pc][bank] <= cycle;
  endfunction

  task automatic decide(int pc);
    row_grant_t grant;
    int bank;
    int tries;
    grant = '0;
    pack_refresh_grant[pc] = 1'b0;

    if (refresh_pack_cand[pc].valid && refresh_legal(pc, refresh_pack_cand[pc].req)) begin
      pack_refresh_grant[pc] = 1'b1;
      grant.valid = 1'b1;
      grant.req = refresh_pack_cand[pc].req;
      bank = int'(grant.req.bank);
      unique case (grant.req.cmd)
        ROW_REFAB, ROW_RFMAB: pc_ready[pc] = cycle + RFCAB_CK / 3 + 1;
        default: bank_ready[pc][bank] = cycle + RFCPB_CK / 3 + 1;
      endcase
      if (grant.req.cmd == ROW_REFPB) refpb_ready[pc] = cycle + refpb_gap;
    end else begin
      // Precharge a held bank, or close a bank now and then
      for (int b = 0; b < NUM_BANKS && !grant.valid; b++) begin
        if (bank_open_state[pc][b] && bank_ready[pc][b] <= cycle &&
            (refresh_txq_bank_hold[pc][b] || ($urandom_range(
                99
            ) < close_percent && (!serve_rows || bank_served[pc][b])))) begin
          grant.valid = 1'b1;
          grant.req.cmd = ROW_PREPB;
          grant.req.bank = bank_t'(b);
          if (bank_served[pc][b]) useful_acts++;
          else unused_closes++;
          if (!bank_served[pc][b] && refresh_txq_bank_hold[pc][b] &&
              largest_ref_debt() < 16 * int'(cfg_refresh.urgent_level))
            held_unused_closes++;
          bank_open_state[pc][b] = 0;
          bank_ready[pc][b] = cycle + RP_CYCLES;
        end
      end
      // Random ACT
      if (!grant.valid && $urandom_range(99) < act_percent && pc_ready[pc] <= cycle) begin
        for (tries = 0; tries < 4 && !grant.valid; tries++) begin
          if (hot_banks != 0) bank = $urandom_range(hot_banks - 1);
          else if (busy_sid0) bank = $urandom_range(15);
          else bank = $urandom_range(NUM_BANKS - 1);
          if (!bank_open_state[pc][bank] && bank_ready[pc][bank] <= cycle &&
              bank_act_ready[pc][bank] <= cycle && !refresh_txq_bank_hold[pc][bank] &&
              !refresh_txq_act_block[pc][bank]) begin
            grant.valid = 1'b1;
            grant.req.cmd = ROW_ACT;
            grant.req.bank = bank_t'(bank);
            bank_served[pc][bank] = 0;
            column_due[pc][bank] = serve_rows ? cycle + $urandom_range(3, 12) : WATCHDOG_CYCLES;
            bank_open_state[pc][bank] = 1;
            bank_ready[pc][bank] = cycle + 4;
            bank_act_ready[pc][bank] = cycle + RC_CYCLES;
          end
        end
      end
    end
    row_grant_next[pc] = grant;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop: everything is driven at the falling edge, where the DUT's
  // registered outputs for this cycle are stable. A step handles the cycle it
  // starts in and returns at the next falling edge.

  // Design state seen by the comparison
  logic signed [9:0] dut_debt[2][NUM_SIDS];
  logic [15:0] dut_mask[2][NUM_SIDS];
  logic [7:0] dut_raa[2][NUM_BANKS];

  for (genvar s = 0; s < NUM_SIDS; s++) begin : g_probe_sid
    assign dut_debt[0][s] = u_dut.g_pc[0].u_pc.sid_debt[s];
    assign dut_debt[1][s] = u_dut.g_pc[1].u_pc.sid_debt[s];
    assign dut_mask[0][s] = u_dut.g_pc[0].u_pc.sid_round_mask[s];
    assign dut_mask[1][s] = u_dut.g_pc[1].u_pc.sid_round_mask[s];
  end
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_probe_bank
    assign dut_raa[0][b] = u_dut.g_pc[0].u_pc.u_raa.raa_q[b];
    assign dut_raa[1][b] = u_dut.g_pc[1].u_pc.u_raa.raa_q[b];
  end

  task automatic compare_with_dut();
    for (int pc = 0; pc < 2; pc++) begin
      for (int s = 0; s < NUM_SIDS; s++) begin
        if (cycle >= debt_check_from && int'(dut_debt[pc][s]) != ref_debt[pc][s]) begin
          $error("pc %0d sid %0d: debt %0d, reference %0d", pc, s, int'(dut_debt[pc][s]),
                 ref_debt[pc][s]);
          errors++;
        end
        if (dut_mask[pc][s] != ref_mask[pc][s]) begin
          $error("pc %0d sid %0d: round mask %h, reference %h", pc, s, dut_mask[pc][s],
                 ref_mask[pc][s]);
          errors++;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (int'(dut_raa[pc][b]) != ref_raa[pc][b]) begin
          $error("pc %0d bank %0d: RAA %0d, reference %0d", pc, b, int'(dut_raa[pc][b]),
                 ref_raa[pc][b]);
          errors++;
        end
      end
    end
    if (refresh_csr_debt_alarm != 2'b00) begin
      $error("debt alarm raised");
      errors++;
    end
    if (hold_taken && any_candidate()) begin
      $error("refresh candidate after the idle report under a hold");
      errors++;
    end
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic step();
    bit tick;
    int device_ck;
    cycle++;
    compare_with_dut();

    // Registered broadcast and bank state of the previous decisions
    for (int pc = 0; pc < 2; pc++) begin
      int column = 0;
      pack_pc_grants[pc] = '0;
      pack_pc_grants[pc].row = row_grant_next[pc];
      for (int b = 0; b < NUM_BANKS; b++) pack_bank_open[pc][b] = bank_open_state[pc][b];
      // At most two RD per PC and cycle, as the column slots allow
      for (int b = 0; b < NUM_BANKS && column < 2; b++) begin
        if (bank_open_state[pc][b] && !bank_served[pc][b] && column_due[pc][b] <= cycle) begin
          pack_pc_grants[pc].col[column].valid = 1'b1;
          pack_pc_grants[pc].col[column].req.cmd = COL_RD;
          pack_pc_grants[pc].col[column].req.bank = bank_t'(b);
          bank_served[pc][b] = 1;
          column++;
        end
      end
    end

    // Reference ledger for this cycle, with the device's CK outside
    // self-refresh: SRE stops the count at its CK and SRX restarts it there.
    // A committed tREFI at or below the count charges once and restarts it.
    now_ck   = cycle * 3;
    ref_refi = int'(cfg_timing.refi);
    prune_windows();
    pwr_refresh_self_refresh = sr_level_next;
    if (power_cmd == ROW_SRE) device_ck = power_half / 2;
    else if (power_cmd == ROW_SRX) device_ck = 3 - power_half / 2;
    else device_ck = device_in_sr ? 0 : 3;
    tick = 0;
    if (recfg_refresh_enable) begin
      if (device_ck > 0 && ref_acc >= ref_refi) begin
        tick = 1;
        ref_acc = 0;
        commit_charges++;
      end else if (ref_acc + device_ck >= ref_refi) begin
        tick = 1;
        ref_acc = ref_acc + device_ck - ref_refi;
      end else begin
        ref_acc += device_ck;
      end
    end
    if (tick) ticks++;
    for (int pc = 0; pc < 2; pc++) begin
      if (tick) begin
        for (int s = 0; s < NUM_SIDS; s++) begin
          ref_debt[pc][s] += 16;
          if (ref_debt[pc][s] > max_debt) max_debt = ref_debt[pc][s];
          if (ref_debt[pc][s] > 128) begin
            $error("pc %0d sid %0d: more than 8 tREFI postponed", pc, s);
            errors++;
          end
        end
      end
      model_grant(pc, pack_pc_grants[pc].row);
      if (!raa_counting() || pwr_refresh_raa_clear) begin
        for (int b = 0; b < NUM_BANKS; b++) ref_raa[pc][b] = 0;
      end
    end

    // Demand from the queues
    for (int pc = 0; pc < 2; pc++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (saturate || (busy_sid0 && b < 16)) txq_refresh_bank_demand[pc][b] = 1'b1;
        else if ($urandom_range(99) < 10)
          txq_refresh_bank_demand[pc][b] = ($urandom_range(99) < demand_percent);
      end
    end

    // Coverage of the DUT outputs
    for (int pc = 0; pc < 2; pc++) begin
      if (refresh_txq_act_block[pc] != '0) act_block_seen++;
      if (refresh_pack_urgent[pc]) urgent_seen++;
    end

    // A closed bank at RAAMMT whose RFMpb the device would take must not be
    // passed over for a REFpb round that is not urgent. Our RAA copy and the
    // bank state run a few cycles apart from the DUT's, so a short run of
    // such cycles is allowed.
    if (check_rfm_priority) begin
      int mmt;
      bit rfm_goes;
      mmt = int'(level_thresholds().mmt);
      rfm_goes = raa_counting() && rfm_recognized() && mmt != 0;
      for (int pc = 0; pc < 2; pc++) begin
        bit waiting;
        bit passed_over;
        waiting = 0;
        if (rfm_goes && pc_ready[pc] <= cycle &&
            now_ck - ref_round_done_ck[pc] >= RFCPB_CK + 3 * CK_PER_CYCLE) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (ref_raa[pc][b] >= mmt && !bank_open_state[pc][b] && bank_ready[pc][b] <= cycle)
              waiting = 1;
          end
        end
        passed_over = waiting && (!refresh_pack_cand[pc].valid ||
            (refresh_pack_cand[pc].req.cmd == ROW_REFPB && !refresh_pack_urgent[pc]));
        rfm_passed_over[pc] = passed_over ? rfm_passed_over[pc] + 1 : 0;
        if (rfm_passed_over[pc] > rfm_passed_over_max) rfm_passed_over_max = rfm_passed_over[pc];
      end
    end

    // In REFab mode without RFM a PC whose REFab no SID may pay for holds no
    // bank, so a relief waiting for a charge blocks only the bank at
    // RAAMMT. Our ledger runs a cycle apart from the DUT's, so only the
    // third cycle of such a run onwards is checked.
    if (check_barred_holds) begin
      for (int pc = 0; pc < 2; pc++) begin
        bit payable;
        payable = 1;
        for (int s = 0; s < NUM_SIDS; s++) begin
          if (ref_debt[pc][s] < -112 || window_count(pc, s) >= 9) payable = 0;
        end
        barred_run[pc] = payable ? 0 : barred_run[pc] + 1;
        if (barred_run[pc] >= 3 && refresh_txq_act_block[pc][NUM_BANKS-1:0] != '0) begin
          barred_blocked++;
          if (refresh_txq_bank_hold[pc][NUM_BANKS-1:0] != '0) barred_held++;
        end
      end
    end

    // Grants for this cycle. Only a power command goes out while the
    // device sleeps.
    if (pwr_refresh_power_down) power_down_cycles++;
    for (int pc = 0; pc < 2; pc++) begin
      if (power_cmd != ROW_NOP) begin
        pack_refresh_grant[pc] = 1'b0;
        row_grant_next[pc] = '0;
        row_grant_next[pc].valid = 1'b1;
        row_grant_next[pc].req.cmd = power_cmd;
        row_grant_next[pc].half = half_t'(power_half);
      end else if (device_in_sr || pwr_refresh_power_down) begin
        pack_refresh_grant[pc] = 1'b0;
        row_grant_next[pc] = '0;
      end else begin
        decide(pc);
      end
    end
    if (power_cmd == ROW_SRE) begin
      device_in_sr = 1;
      sr_level_next = 1;
      debt_check_from = WATCHDOG_CYCLES;
    end else if (power_cmd == ROW_SRX) begin
      device_in_sr = 0;
      sr_level_next = 0;
      debt_check_from = cycle + 2;
      stays++;
    end
    power_cmd = ROW_NOP;
    @(negedge clk);
  endtask

  // One self-refresh stay, SRE in the next cycle and SRX after the stay.
  // Halves are even, as for every row command but PRE.
  task automatic self_refresh_stay(int stay_cycles, int entry_half, int exit_half);
    power_cmd  = ROW_SRE;
    power_half = entry_half;
    step();
    run(stay_cycles - 1);
    power_cmd  = ROW_SRX;
    power_half = exit_half;
    step();
  endtask

  function automatic int largest_ref_debt();
    int largest = -1000;
    for (int pc = 0; pc < 2; pc++)
    for (int s = 0; s < NUM_SIDS; s++) if (ref_debt[pc][s] > largest) largest = ref_debt[pc][s];
    return largest;
  endfunction

  function automatic bit any_candidate();
    return refresh_pack_cand[0].valid || refresh_pack_cand[1].valid;
  endfunction

  // A granted candidate leaves for two cycles, so quiet means eight cycles
  // without one
  task automatic wait_refresh_quiet(int limit);
    int quiet = 0;
    for (int n = 0; n < limit && quiet < 8; n++) begin
      step();
      quiet = any_candidate() ? 0 : quiet + 1;
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Enters power-down once refresh is quiet and waits for the refresh wake,
  // which must come at the urgency level
  task automatic power_down_until_wake(int urgent_debt, string what);
    int waited = 0;
    wait_refresh_quiet(5000);
    pwr_refresh_power_down = 1'b1;
    while (!any_candidate() && waited++ < 20 * REFI_CK) step();
    check(largest_ref_debt() >= urgent_debt, $sformatf("%s at a debt of %0d, urgency %0d", what,
                                                       largest_ref_debt(), urgent_debt));
  endtask

  // Round limit F in CK from the specification's formula, for the timing set
  // in force but the given tRREFD
  function automatic int spec_round_limit_ck(int rrefd_ck);
    int gap_ck;
    int close_h;
    gap_ck = RFCPB_CK - 2 * rrefd_ck;
    if (gap_ck < 0) gap_ck = 0;
    close_h = 2 * (int'(cfg_timing.wl) + 2) + int'(cfg_timing.wr_h);
    if (int'(cfg_timing.ras_h) > close_h) close_h = int'(cfg_timing.ras_h);
    return (2 * (32 * NUM_SIDS * rrefd_ck + (NUM_SIDS - 1) * gap_ck + RFCPB_CK + RFCAB_CK +
                 64 * NUM_SIDS + 31) + close_h + int'(cfg_timing.rp_h)) / 2;
  endfunction

  function automatic bit any_refpb_offer();
    for (int pc = 0; pc < 2; pc++) begin
      if (refresh_pack_cand[pc].valid && refresh_pack_cand[pc].req.cmd == ROW_REFPB) return 1;
    end
    return 0;
  endfunction

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("check failed: %s", what);
      errors++;
    end
  endtask

  // An update as the sequencer runs it: hold, wait for the idle report
  // with traffic going on, then no ACT and every bank closed for the rest of
  // the sequence, and the commit of the new tREFI as the hold drops
  task automatic update_refi(int refi, int quiet_cycles);
    int saved_act = act_percent;
    int saved_close = close_percent;
    int waited = 0;
    recfg_refresh_hold = 1'b1;
    do begin
      step();
      waited++;
    end while (!refresh_recfg_idle && waited < 5000);
    check(refresh_recfg_idle, "refresh idle under the update's hold");
    hold_waits++;
    if (waited > hold_wait_max) hold_wait_max = waited;
    step();
    hold_taken = 1'b1;
    act_percent = 0;
    close_percent = 100;
    run(quiet_cycles);
    cfg_timing.refi = REFI_BITS'(refi);
    recfg_refresh_hold = 1'b0;
    hold_taken = 1'b0;
    act_percent = saved_act;
    close_percent = saved_close;
  endtask

  // Drain RAA through the DUT the way reconfiguration does: traffic off,
  // banks closed, drain asserted until every counter reads zero
  task automatic drain_raa(int limit);
    int saved_act = act_percent;
    int saved_close = close_percent;
    act_percent   = 0;
    close_percent = 100;
    run(20);
    recfg_refresh_drain = 1'b1;
    for (int i = 0; i < limit && !refresh_recfg_raa_zero; i++) step();
    run(4);
    check(refresh_recfg_raa_zero, "RAA drained to zero");
    recfg_refresh_drain = 1'b0;
    act_percent = saved_act;
    close_percent = saved_close;
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "mode_switch";

    cfg_refresh = '0;
    cfg_refresh.urgent_level = 4;
    cfg_refresh.level[0] = '{imt: 8'd16, mmt: 8'd32, dec: 8'd8};
    cfg_refresh.level[1] = '{imt: 8'd12, mmt: 8'd24, dec: 8'd6};
    cfg_refresh.level[2] = '{imt: 8'd8, mmt: 8'd16, dec: 8'd4};
    cfg_refresh.level[3] = '{imt: 8'd6, mmt: 8'd12, dec: 8'd3};
    cfg_timing = '0;
    cfg_timing.refi = REFI_BITS'(REFI_CK);
    cfg_timing.rfcab = LONG_TIMER_BITS'(RFCAB_CK);
    cfg_timing.rfcpb = LONG_TIMER_BITS'(RFCPB_CK);
    cfg_arfm_level = 2'b00;
    recfg_refresh_enable = 1'b0;
    recfg_refresh_hold = 1'b0;
    recfg_refresh_drain = 1'b0;
    pwr_refresh_self_refresh = 1'b0;
    pwr_refresh_power_down = 1'b0;
    pwr_refresh_raa_clear = 1'b0;
    for (int pc = 0; pc < 2; pc++) begin
      pack_pc_grants[pc] = '0;
      pack_bank_open[pc] = '0;
      txq_refresh_bank_demand[pc] = '0;
      pack_refresh_grant[pc] = 1'b0;
      row_grant_next[pc] = '0;
      pc_ready[pc] = 0;
      refpb_ready[pc] = 0;
      ref_round_done_ck[pc] = -1000000;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_open_state[pc][b] = 0;
        bank_ready[pc][b] = 0;
        bank_act_ready[pc][b] = 0;
        bank_served[pc][b] = 0;
        column_due[pc][b] = WATCHDOG_CYCLES;
        ref_raa[pc][b] = 0;
      end
      for (int s = 0; s < NUM_SIDS; s++) begin
        ref_debt[pc][s] = 0;
        ref_mask[pc][s] = 0;
      end
    end
    ref_acc = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    recfg_refresh_enable = 1'b1;

    unique case (scenario)
      // A REFab arrives while a REFpb round is partly done
      "refab_interrupt": begin
        cfg_refresh.per_bank = 1'b1;
        for (int n = 0; n < 6; n++) begin
          cfg_refresh.per_bank = 1'b1;
          for (
              int i = 0;
              i < 20000 && !(ref_mask[0][0] != 0 && ref_mask[0][0] != 16'hffff && $countones(
                  ref_mask[0][0]
              ) >= 6);
              i++
          )
          step();
          cfg_refresh.per_bank = 1'b0;
          for (int i = 0; i < 20000 && ref_mask[0][0] != 0; i++) step();
        end
        run(3000);
        check(interrupts >= 6, $sformatf("REFab interrupted a round (%0d times)", interrupts));
      end

      // Mode switched at random points, under postponement
      "mode_switch": begin
        act_percent = 60;
        demand_percent = 60;
        cfg_refresh.urgent_level = 6;
        for (int n = 0; n < 40; n++) begin
          cfg_refresh.per_bank = $urandom_range(1);
          run($urandom_range(200, 1200));
        end
        check(interrupts > 0, "REFab interrupted a round");
        check(max_debt > 64, $sformatf("refresh postponed past 4 tREFI (max %0d)", max_debt));
      end

      // Debt driven to 8 postponed, then pull-ins driven to 9 in one tREFI
      "debt_limits": begin
        saturate = 1;
        act_percent = 90;
        close_percent = 1;
        cfg_refresh.urgent_level = 8;
        cfg_refresh.per_bank = 1'b0;
        run(12 * REFI_CK / 3);
        check(max_debt == 128, $sformatf("debt reached 8 postponed (max %0d)", max_debt));
        // RAA above zero with RFM unknown to the device: the drain pulls REFab in
        cfg_refresh.raa_enable = 4'b0001;
        cfg_refresh.level[0] = '{imt: 8'd250, mmt: 8'd255, dec: 8'd1};
        saturate = 0;
        run(200);
        act_percent = 0;
        run(40);
        // Load every counter with 12 by backdoor, as if 12 ACTs had gone to each
        // bank. The counter checkers are off for that edge, because the load is
        // no command.
        $assertoff(0, u_dut.g_pc[0].u_pc.u_raa.u_chw_refresh_raa_checker);
        $assertoff(0, u_dut.g_pc[1].u_pc.u_raa.u_chw_refresh_raa_checker);
        force u_dut.g_pc[0].u_pc.u_raa.raa_q = {NUM_BANKS{8'd12}};
        force u_dut.g_pc[1].u_pc.u_raa.raa_q = {NUM_BANKS{8'd12}};
        @(posedge clk);
        release u_dut.g_pc[0].u_pc.u_raa.raa_q;
        release u_dut.g_pc[1].u_pc.u_raa.raa_q;
        fork
          begin
            @(negedge clk);
            $asserton(0, u_dut.g_pc[0].u_pc.u_raa.u_chw_refresh_raa_checker);
            $asserton(0, u_dut.g_pc[1].u_pc.u_raa.u_chw_refresh_raa_checker);
          end
        join_none
        for (int pc = 0; pc < 2; pc++) begin
          for (int b = 0; b < NUM_BANKS; b++) ref_raa[pc][b] = 12;
        end
        drain_raa(6 * REFI_CK / 3);
        check(max_window == 9, $sformatf("9 refreshes in one tREFI reached (max %0d)", max_window));
      end

      // URGENT above 8 acts as 8, so saturating traffic still stops the debt
      // at 8 postponed
      "urgent_cap": begin
        saturate = 1;
        act_percent = 90;
        close_percent = 1;
        cfg_refresh.urgent_level = 15;
        cfg_refresh.per_bank = 1'b0;
        run(12 * REFI_CK / 3);
        check(max_debt == 128, $sformatf("debt stopped at 8 postponed (max %0d)", max_debt));
      end

      // One SID kept busy, the others idle
      "busy_sid": begin
        busy_sid0 = 1;
        act_percent = 80;
        close_percent = 2;
        cfg_refresh.per_bank = 1'b1;
        run(14 * REFI_CK / 3);
        check(rounds_sid0 >= ticks - 8, $sformatf(
              "busy SID refreshed (%0d rounds, %0d tREFI)", rounds_sid0, ticks));
      end

      // REFpb that cannot keep up: the rounds of every SID take more than a
      // tREFI, and hot banks under steady traffic at URGENT 1, as at a short
      // tREFI at the top level. The fallback REFab keeps the debt at 7.
      "refpb_fallback": begin
        automatic int refab_before;
        cfg_refresh.per_bank = 1'b1;
        cfg_refresh.urgent_level = 1;
        refpb_gap = 2 * REFI_CK / 3 / (16 * NUM_SIDS);
        hot_banks = 4;
        act_percent = 90;
        close_percent = 1;
        demand_percent = 80;
        run(20 * REFI_CK / 3);
        check(refab_count > 0, $sformatf("REFab in REFpb mode (%0d)", refab_count));
        check(max_debt == 112, $sformatf("debt held at the fallback level (max %0d)", max_debt));
        refab_before = refab_count;
        refpb_gap = 0;
        hot_banks = 0;
        act_percent = 30;
        close_percent = 5;
        run(4 * REFI_CK / 3);
        wait_refresh_quiet(4 * REFI_CK);
        check(largest_ref_debt() < 112, $sformatf("REFpb caught up (debt %0d)", largest_ref_debt()
              ));
        $display("fallback REFab %0d, after the spacing was lifted %0d", refab_before,
                 refab_count - refab_before);
      end

      // RAA reaching RAAIMT and RAAMMT, RFMpb in traffic and RFMab in the drain
      "raa": begin
        cfg_refresh.dev_rfm = 1'b1;
        cfg_refresh.raa_enable = 4'b1111;
        cfg_refresh.per_bank = 1'b1;
        cfg_refresh.level[0] = '{imt: 8'd6, mmt: 8'd12, dec: 8'd2};
        hot_banks = 4;
        act_percent = 80;
        demand_percent = 90;
        check_rfm_priority = 1;
        run(6000);
        check_rfm_priority = 0;
        check(rfmpb_count > 0, "RFMpb sent");
        check(act_block_seen > 0, "ACT blocked at RAAMMT");
        $display("longest wait of a closed bank at RAAMMT behind a plain REFpb: %0d cycles",
                 rfm_passed_over_max);
        check(rfm_passed_over_max <= 12,
              "a closed bank at RAAMMT gets its RFMpb ahead of a REFpb round that is not urgent");
        hot_banks   = 0;
        act_percent = 60;
        run(500);
        drain_raa(5000);
        check(rfmab_count > 0, "RFMab sent in the drain");
      end

      // Every row of Table 37
      "table37": begin
        cfg_refresh.raa_enable = 4'b1111;
        cfg_refresh.per_bank = 1'b1;
        hot_banks = 8;
        act_percent = 70;
        for (int row = 0; row < 16; row++) begin
          automatic int rfm_before = rfmpb_count + rfmab_count;
          cfg_refresh.dev_rfm = row[3];
          cfg_refresh.dev_arfm = row[2];
          cfg_arfm_level = row[1:0];
          run(2500);
          drain_raa(6000);
          check((rfmpb_count + rfmab_count > rfm_before) == rfm_recognized(), $sformatf(
                "Table 37 row RFM=%0d ARFM=%0d level=%0d: RFM sent %0d",
                row[3],
                row[2],
                row[1:0],
                rfmpb_count + rfmab_count - rfm_before
                ));
        end
      end

      // Reconfiguration hold, self-refresh freeze and the RAA clear
      "hold_self_refresh": begin
        automatic int debt_before;
        automatic int idle_wait = 0;
        cfg_refresh.dev_rfm = 1'b1;
        cfg_refresh.raa_enable = 4'b0001;
        cfg_refresh.per_bank = 1'b1;
        act_percent = 50;
        run(3 * REFI_CK / 3);
        recfg_refresh_hold = 1'b1;
        while (!refresh_recfg_idle && idle_wait < 2000) begin
          step();
          idle_wait++;
        end
        check(refresh_recfg_idle, "refresh idle under hold");
        run(REFI_CK / 3);
        check(refresh_recfg_idle, "refresh stays idle under hold");
        recfg_refresh_hold = 1'b0;
        run(REFI_CK / 3);
        act_percent   = 0;
        close_percent = 100;
        run(30);
        power_cmd  = ROW_SRE;
        power_half = 0;
        step();
        debt_before = ref_debt[0][0];
        run(4 * REFI_CK / 3);
        check(ref_debt[0][0] == debt_before, "debt frozen in self-refresh");
        power_cmd  = ROW_SRX;
        power_half = 0;
        step();
        pwr_refresh_raa_clear = 1'b1;
        step();
        pwr_refresh_raa_clear = 1'b0;
        step();
        check(refresh_recfg_raa_zero, "RAA cleared after self-refresh");
        act_percent   = 50;
        close_percent = 5;
        run(4 * REFI_CK / 3);
      end

      // Short self-refresh stays of random length back to back, SRE and SRX
      // on random halves, with refresh catching up in the gaps
      "self_refresh_stays": begin
        act_percent = 0;
        close_percent = 100;
        demand_percent = 0;
        cfg_refresh.per_bank = $urandom_range(1);
        run(30);
        for (int n = 0; n < 1500; n++) begin
          self_refresh_stay($urandom_range(2, 40), 2 * $urandom_range(2), 2 * $urandom_range(2));
          run($urandom_range(1, 60));
          if (n % 100 == 99) cfg_refresh.per_bank = !cfg_refresh.per_bank;
        end
        run(3 * REFI_CK / 3);
        check(stays == 1500, $sformatf("1500 stays (%0d)", stays));
        check(ticks > 20, $sformatf("tREFI passed in the gaps (%0d)", ticks));
      end

      // Power-down with the debt left to grow to the urgency level, then paid
      // with REFab in one wake, in REFpb and REFab mode
      "power_down_catch_up": begin
        automatic int urgent_debt = 16 * int'(cfg_refresh.urgent_level);
        automatic int refpb_before;
        act_percent = 0;
        close_percent = 100;
        demand_percent = 0;
        for (int n = 0; n < 12; n++) begin
          cfg_refresh.per_bank = (n < 8);
          refpb_before = refpb_count;
          power_down_until_wake(urgent_debt, $sformatf("wake %0d", n));
          wakes++;
          run(4);
          pwr_refresh_power_down = 1'b0;
          wait_refresh_quiet(20 * REFI_CK);
          check(largest_ref_debt() < 16, $sformatf(
                "debt paid in one wake (%0d left)", largest_ref_debt()));
          check(refpb_count == refpb_before, "debt paid with REFab only");
        end
        check(max_debt <= urgent_debt + 16, $sformatf(
              "debt held near the urgency level (%0d)", max_debt));
        $display("power-down for %0d of %0d cycles, %0d wakes", power_down_cycles, cycle, wakes);
      end

      // tREFI cut from the longest value to a short one by updates under
      // traffic, with the count of the long tREFI anywhere and the debt at
      // its highest when the update starts. REFab mode runs at URGENT 8,
      // REFpb mode with rounds that cannot keep up, so that it falls back.
      // REFpb mode at the round limit F and one CK above it. F comes from
      // the specification's formula over the DUT's timing set.
      "round_limit": begin
        automatic int limit_ck;
        automatic int gap_ck;
        automatic int refpb_before;
        automatic int refab_before;
        cfg_refresh.per_bank = 1'b1;
        cfg_refresh.urgent_level = 2;
        cfg_timing.rrefd = CK_TIMER_BITS'(6);
        cfg_timing.wl = CK_TIMER_BITS'(8);
        cfg_timing.wr_h = HALF_TIMER_BITS'(46);
        cfg_timing.ras_h = HALF_TIMER_BITS'(95);
        cfg_timing.rp_h = HALF_TIMER_BITS'(43);
        gap_ck = RFCPB_CK - 2 * 6;
        if (gap_ck < 0) gap_ck = 0;
        limit_ck = (2 * (32 * NUM_SIDS * 6 + (NUM_SIDS - 1) * gap_ck + RFCPB_CK + RFCAB_CK +
                         64 * NUM_SIDS + 31) + 95 + 43) / 2;
        act_percent = 60;
        demand_percent = 60;
        update_refi(limit_ck, 20);
        run(4);
        refpb_before = refpb_count;
        refab_before = refab_count;
        run(10 * limit_ck / 3);
        check(refpb_count == refpb_before,
              $sformatf("no REFpb at tREFI %0d CK, the round limit (%0d)",
                        limit_ck, refpb_count - refpb_before));
        check(refab_count - refab_before >= 8,
              $sformatf("REFab pays at the round limit (%0d)", refab_count - refab_before));
        update_refi(limit_ck + 1, 20);
        refpb_before = refpb_count;
        run(10 * limit_ck / 3);
        check(refpb_count - refpb_before >= 16 * NUM_SIDS,
              $sformatf("REFpb rounds at tREFI %0d CK (%0d REFpb)", limit_ck + 1,
                        refpb_count - refpb_before));
        $display("round limit %0d CK: %0d REFab at it, %0d REFpb one CK above", limit_ck,
                 refab_count - refab_before, refpb_count - refpb_before);
      end

      // Commits from set A at its round limit to set B with a longer tREFI
      // and a longer tRREFD. The new tREFI is above A's limit but not above
      // B's, so neither set allows a REFpb round, in any cycle around the
      // commit. A SID owes one round and some banks are idle at each commit.
      "round_limit_commit": begin
        automatic int limit_a_ck;
        automatic int limit_b_ck;
        automatic int refi_b_ck;
        automatic int commits = 0;
        automatic int bad_offers = 0;
        automatic int latest_offer = -1;
        automatic int commit_offers = 0;
        cfg_refresh.per_bank = 1'b1;
        cfg_refresh.urgent_level = 2;
        cfg_timing.wl = CK_TIMER_BITS'(8);
        cfg_timing.wr_h = HALF_TIMER_BITS'(46);
        cfg_timing.ras_h = HALF_TIMER_BITS'(95);
        cfg_timing.rp_h = HALF_TIMER_BITS'(43);
        limit_a_ck = spec_round_limit_ck(6);
        limit_b_ck = spec_round_limit_ck(12);
        refi_b_ck = limit_a_ck + 100;
        check(refi_b_ck <= limit_b_ck, "tREFI of set B at or below its round limit");
        act_percent = 60;
        demand_percent = 60;
        cfg_timing.rrefd = CK_TIMER_BITS'(6);
        update_refi(limit_a_ck, 20);
        run(8);
        for (int n = 0; n < 12; n++) begin
          // Set A, then an update to set B once SID 0 of PC 0 owes a round
          for (int i = 0; i < 20 * limit_b_ck && ref_debt[0][0] != 16; i++) begin
            step();
            if (any_refpb_offer()) bad_offers++;
          end
          recfg_refresh_hold = 1'b1;
          for (int i = 0; i < 5000 && !refresh_recfg_idle; i++) step();
          step();
          hold_taken = 1'b1;
          run(3);
          hold_taken = 1'b0;
          recfg_refresh_hold = 1'b0;
          cfg_timing.rrefd = CK_TIMER_BITS'(12);
          cfg_timing.refi = REFI_BITS'(refi_b_ck);
          commits++;
          for (int i = 0; i < 40; i++) begin
            step();
            if (any_refpb_offer()) begin
              bad_offers++;
              commit_offers++;
              if (i > latest_offer) latest_offer = i;
            end
          end
          // Back to set A, which also forbids rounds at every step
          recfg_refresh_hold = 1'b1;
          for (int i = 0; i < 5000 && !refresh_recfg_idle; i++) step();
          step();
          recfg_refresh_hold = 1'b0;
          cfg_timing.rrefd = CK_TIMER_BITS'(6);
          cfg_timing.refi = REFI_BITS'(limit_a_ck);
          for (int i = 0; i < 40; i++) begin
            step();
            if (any_refpb_offer()) bad_offers++;
          end
        end
        check(bad_offers == 0, $sformatf(
              "no REFpb offered where neither set is above its round limit (%0d offers, %0d REFpb granted, %0d commits)",
              bad_offers, refpb_count, commits));
        $display(
            "round limits %0d and %0d CK, tREFI %0d CK: %0d REFpb offers in %0d commits, %0d of them within 40 cycles of a commit to B, the latest %0d cycles after it",
            limit_a_ck, limit_b_ck, refi_b_ck, bad_offers, commits, commit_offers, latest_offer + 1);
      end

      "refi_cut": begin
        automatic string mode;
        automatic int short_refi = 600;
        automatic int long_refi = (1 << REFI_BITS) - 1;
        automatic int top_debt;
        if (!$value$plusargs("mode=%s", mode)) mode = "refab";
        cfg_refresh.per_bank = (mode == "refpb");
        cfg_refresh.urgent_level = cfg_refresh.per_bank ? 4 : 8;
        top_debt = cfg_refresh.per_bank ? 112 : 128;
        act_percent = 60;
        demand_percent = 60;
        close_percent = 3;
        if (cfg_refresh.per_bank) begin
          refpb_gap = 2 * short_refi / 3 / (16 * NUM_SIDS);
          hot_banks = 4;
          act_percent = 90;
          close_percent = 1;
        end
        update_refi(short_refi, 20);
        for (int n = 0; n < 8; n++) begin
          // An update that starts at the highest debt and lasts nearly a
          // tREFI after the idle report
          for (int i = 0; i < 20 * short_refi && largest_ref_debt() < top_debt; i++) step();
          update_refi(short_refi, $urandom_range(short_refi * 17 / 60, short_refi * 37 / 120));
          for (int i = 0; i < 20 * short_refi && largest_ref_debt() < 112; i++) step();
          run($urandom_range(0, short_refi / 3));
          update_refi(long_refi, $urandom_range(5, 60));
          run($urandom_range(200, long_refi / 3));
          update_refi(short_refi, $urandom_range(5, 60));
          run($urandom_range(0, 4 * short_refi / 3));
        end
        run(10 * short_refi / 3);
        check(commit_charges >= 4, $sformatf("cuts charged at the commit (%0d)", commit_charges));
        check(max_debt >= 112, $sformatf("debt reached the fallback level (max %0d)", max_debt));
        $display(
            "%0d updates, longest wait for the idle report %0d cycles, %0d charges at a commit",
            hold_waits, hold_wait_max, commit_charges);
      end

      // Two hammered banks reach RAAMMT 4 at RAADEC 1, every ACT followed by
      // its RD a few cycles later. A relief must never close a row before
      // that RD, on a device that ignores RFM (REFab relief) and with +rfm=1
      // on one that takes it (RFMpb relief). REFab mode at URGENT 8 leaves
      // the holds to the reliefs until the debt reaches 8, and a close under
      // that urgency is not counted.
      "raa_relief": begin
        automatic int rfm = 0;
        void'($value$plusargs("rfm=%d", rfm));
        cfg_refresh.dev_rfm = rfm[0];
        cfg_refresh.raa_enable = 4'b0001;
        cfg_refresh.per_bank = 1'b0;
        cfg_refresh.urgent_level = 8;
        cfg_refresh.level[0] = '{imt: 8'd3, mmt: 8'd4, dec: 8'd1};
        serve_rows = 1;
        hot_banks = 2;
        act_percent = 80;
        close_percent = 20;
        demand_percent = 90;
        check_barred_holds = !rfm;
        run(12 * REFI_CK / 3);
        check_barred_holds = 0;
        check(act_block_seen > 0, "ACT blocked at RAAMMT");
        check(rfm ? rfmpb_count > 0 : refab_count > 0, "relief sent");
        if (!rfm) begin
          $display("%0d cycles with a bank at RAAMMT and no REFab payable, %0d of them with banks held",
                   barred_blocked, barred_held);
          check(barred_blocked > 0, "a relief waited for a REFab that no SID could pay");
          check(barred_held == 0, $sformatf(
                "%0d cycles with banks held while no REFab could be paid", barred_held));
        end
        check(held_unused_closes == 0, $sformatf(
              "%0d rows closed by a relief before their RD", held_unused_closes));
        $display("%0d useful ACT, %0d rows closed unused, %0d REFab, %0d RFMpb", useful_acts,
                 unused_closes, refab_count, rfmpb_count);
      end

      // Refresh wakes from power-down in REFpb mode with traffic that
      // arrives with the wake or a few cycles after it. The urgent debt is
      // paid with one REFab, every bank held, before any REFpb or ACT.
      "power_down_wake": begin
        automatic int urgent_debt = 16 * int'(cfg_refresh.urgent_level);
        automatic int longest = 0;
        cfg_refresh.per_bank = 1'b1;
        act_percent = 0;
        close_percent = 100;
        demand_percent = 0;
        for (int n = 0; n < 8; n++) begin
          automatic int refab_before;
          automatic int refpb_before;
          automatic int delay = n % 4;
          automatic int took = 0;
          automatic int closing = 0;
          // Power-down is entered with every bank closed
          while (pack_bank_open[0][NUM_BANKS-1:0] != '0 || pack_bank_open[1][NUM_BANKS-1:0] != '0)
          begin
            step();
            check(closing++ < 1000, "banks closed before power-down");
          end
          power_down_until_wake(urgent_debt, $sformatf("wake %0d", n));
          wakes++;
          refab_before = refab_count;
          refpb_before = refpb_count;
          run(delay);
          saturate = 1;
          act_percent = 90;
          close_percent = 2;
          run(4 - delay);
          pwr_refresh_power_down = 1'b0;
          while (refab_count == refab_before && took < 2000) begin
            check(
                refresh_txq_bank_hold[0][NUM_BANKS-1:0] == '1 &&
                  refresh_txq_bank_hold[1][NUM_BANKS-1:0] == '1,
                "every bank held until the REFab");
            step();
            took++;
          end
          check(refab_count > refab_before, "REFab after the wake");
          check(refpb_count == refpb_before, "no REFpb ahead of the wake's REFab");
          if (took > longest) longest = took;
          run(200);
          saturate = 0;
          act_percent = 0;
          close_percent = 100;
        end
        $display("longest wait from the end of power-down to the REFab: %0d cycles", longest);
      end

      // A refresh wake in REFpb mode followed by traffic that never leaves
      // the PC idle for ten tREFI. The wake payment is one REFab, and the
      // catch-up must end with it, so that the later tREFI are paid by
      // REFpb rounds rather than by a REFab each.
      "wake_traffic": begin
        automatic int urgent_debt = 16 * int'(cfg_refresh.urgent_level);
        automatic int took = 0;
        automatic int refab_before;
        automatic int refpb_before;
        automatic int ticks_before;
        automatic int rounds_before;
        automatic int catch_up_cycles = 0;
        automatic int wake_refab;
        automatic int later_refab;
        cfg_refresh.per_bank = 1'b1;
        act_percent = 0;
        close_percent = 100;
        demand_percent = 0;
        while (pack_bank_open[0][NUM_BANKS-1:0] != '0 || pack_bank_open[1][NUM_BANKS-1:0] != '0)
          step();
        power_down_until_wake(urgent_debt, "wake");
        refab_before = refab_count;
        saturate = 1;
        act_percent = 60;
        close_percent = 5;
        run(4);
        pwr_refresh_power_down = 1'b0;
        while (refab_count == refab_before && took++ < 2000) step();
        check(refab_count > refab_before, "wake payment after the wake");
        wake_refab = refab_count - refab_before;
        refab_before = refab_count;
        refpb_before = refpb_count;
        ticks_before = ticks;
        rounds_before = rounds_sid0;
        for (int n = 0; n < 10 * REFI_CK / 3; n++) begin
          step();
          if (u_dut.g_pc[0].u_pc.catch_up_q || u_dut.g_pc[1].u_pc.catch_up_q) catch_up_cycles++;
        end
        later_refab = refab_count - refab_before;
        $display(
            "after the wake payment (%0d REFab): %0d tREFI, %0d REFab, %0d REFpb, %0d rounds of SID 0 on the two PCs, catch-up on for %0d cycles",
            wake_refab, ticks - ticks_before, later_refab, refpb_count - refpb_before,
            rounds_sid0 - rounds_before, catch_up_cycles);
        check(later_refab == 0, $sformatf(
              "tREFI after the wake paid by REFpb rounds (%0d REFab)", later_refab));
        check(rounds_sid0 - rounds_before >= 2 * (ticks - ticks_before - 1), $sformatf(
              "REFpb rounds kept up (%0d rounds on the two PCs, %0d tREFI)",
              rounds_sid0 - rounds_before, ticks - ticks_before));
        check(catch_up_cycles < 200, $sformatf(
              "catch-up ended after the wake payment (%0d cycles)", catch_up_cycles));
      end

      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    $display(
        "scenario %s: %0d tREFI, REFab %0d, REFpb %0d, RFMpb %0d, RFMab %0d, max debt %0d, max window %0d, interrupts %0d, urgent %0d",
        scenario, ticks, refab_count, refpb_count, rfmpb_count, rfmab_count, max_debt, max_window,
        interrupts, urgent_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
