// Unit testbench for chw_recfg. Behavioral stand-ins play the queues, refresh,
// data path, training and the command path (PREab and MRS grants at their
// earliest legal cycle under tRP and tMRD). Expected MR writes and committed
// settings are computed here from the shadows, independently of the design.
module tb_recfg
  import chw_pkg::*;
#(
    parameter int NUM_CHANNELS = 4
);

  localparam int NUM_PORTS = 2 * NUM_CHANNELS;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MRD_CYCLES = 3;  // tMRD 8 CK
  localparam int RP_CYCLES = 8;  // tRP 43 halves
  localparam int MOD_BUSY_CYCLES = 6;  // tMOD 16 CK
  localparam int POWER_UP_SLACK = 16;
  localparam int REFI_CYCLES = 5571 / 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  timing_t csr_shadow_timing;
  logic [15:0][7:0] csr_mr_shadow[NUM_CHANNELS];
  logic csr_ecc_enable;
  logic csr_fill_enable;
  logic csr_init_req;
  logic [NUM_CHANNELS-1:0] csr_update_req;
  logic csr_arfm_req;
  logic [1:0] csr_arfm_level;
  logic recfg_csr_init_done;
  logic [NUM_CHANNELS-1:0] recfg_csr_update_busy;
  logic recfg_csr_arfm_busy;
  timing_t recfg_timing[NUM_CHANNELS];
  dp_cfg_t recfg_dp[NUM_CHANNELS];
  logic [1:0] recfg_arfm_level;
  chan_mode_e recfg_mode[NUM_CHANNELS];
  logic recfg_txq_quiesce[NUM_CHANNELS];
  logic txq_recfg_idle[NUM_CHANNELS];
  logic recfg_refresh_enable[NUM_CHANNELS];
  logic recfg_refresh_hold[NUM_CHANNELS];
  logic refresh_recfg_idle[NUM_CHANNELS];
  logic recfg_refresh_drain[NUM_CHANNELS];
  logic refresh_recfg_raa_zero[NUM_CHANNELS];
  logic pack_chan_busy[NUM_CHANNELS];
  logic dp_recfg_idle[NUM_CHANNELS];
  row_cand_t recfg_pack_row_cand[NUM_CHANNELS][2];
  logic pack_recfg_row_grant[NUM_CHANNELS][2];
  col_cand_t recfg_pack_mrs_cand[NUM_CHANNELS];
  logic pack_recfg_mrs_grant[NUM_CHANNELS];
  logic recfg_dbi_reset[NUM_CHANNELS];
  logic train_recfg_mr8_req[NUM_CHANNELS];
  logic train_recfg_wdqs2ck[NUM_CHANNELS];
  logic recfg_train_mr8_ack[NUM_CHANNELS];
  logic recfg_train_block[NUM_CHANNELS];
  logic train_recfg_active[NUM_CHANNELS];
  logic train_recfg_init_hold[NUM_CHANNELS];
  logic recfg_train_init_done[NUM_CHANNELS];
  logic recfg_axi_fill_req[NUM_PORTS];
  logic axi_recfg_fill_done[NUM_PORTS];
  logic recfg_axi_open[NUM_PORTS];
  logic dram_reset_n[NUM_CHANNELS];

  chw_recfg #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .recfg_refresh_enable  (recfg_refresh_enable),
      .recfg_refresh_hold    (recfg_refresh_hold),
      .refresh_recfg_idle    (refresh_recfg_idle),
      .recfg_refresh_drain   (recfg_refresh_drain),
      .refresh_recfg_raa_zero(refresh_recfg_raa_zero),
      .pack_chan_busy        (pack_chan_busy),
      .dp_recfg_idle         (dp_recfg_idle),
      .recfg_pack_row_cand   (recfg_pack_row_cand),
      .pack_recfg_row_grant  (pack_recfg_row_grant),
      .recfg_pack_mrs_cand   (recfg_pack_mrs_cand),
      .pack_recfg_mrs_grant  (pack_recfg_mrs_grant),
      .recfg_dbi_reset       (recfg_dbi_reset),
      .train_recfg_mr8_req   (train_recfg_mr8_req),
      .train_recfg_wdqs2ck   (train_recfg_wdqs2ck),
      .recfg_train_mr8_ack   (recfg_train_mr8_ack),
      .recfg_train_block     (recfg_train_block),
      .train_recfg_active    (train_recfg_active),
      .train_recfg_init_hold (train_recfg_init_hold),
      .recfg_train_init_done (recfg_train_init_done),
      .recfg_axi_fill_req    (recfg_axi_fill_req),
      .axi_recfg_fill_done   (axi_recfg_fill_done),
      .recfg_axi_open        (recfg_axi_open),
      .dram_reset_n          (dram_reset_n)
  );

  // ---------------------------------------------------------------------------
  // Stand-in state

  typedef struct {
    longint cycle;
    int addr;
    int op;
  } mrs_record_t;

  string scenario;
  int errors = 0;
  longint cycle = 0;

  bit traffic[NUM_CHANNELS];  // queues busy while not quiesced
  int quiesce_age[NUM_CHANNELS];
  int window_age[NUM_CHANNELS];
  int hold_age[NUM_CHANNELS];
  int drain_age[NUM_CHANNELS];
  int txq_drain_cycles[NUM_CHANNELS];
  int rfc_cycles[NUM_CHANNELS];
  int data_cycles[NUM_CHANNELS];
  int twr_cycles[NUM_CHANNELS];
  int raa_left[NUM_CHANNELS];
  longint preab_cycle[NUM_CHANNELS][2];
  longint last_mrs_cycle[NUM_CHANNELS];
  longint idle_since[NUM_CHANNELS];
  mrs_record_t mrs_log[NUM_CHANNELS][$];
  longint timing_change[NUM_CHANNELS][$];
  longint dp_change[NUM_CHANNELS][$];
  longint quiesce_rise[NUM_CHANNELS];
  longint quiesce_fall[NUM_CHANNELS];
  timing_t timing_seen[NUM_CHANNELS];
  dp_cfg_t dp_seen[NUM_CHANNELS];
  bit quiesce_seen[NUM_CHANNELS];
  int ack_count[NUM_CHANNELS];
  longint first_reset_release[NUM_CHANNELS];
  longint init_req_cycle;
  longint level_switch_cycle;
  logic [1:0] level_seen;
  bit fill_seen[NUM_PORTS];
  bit port_open_seen[NUM_PORTS];
  int fill_left[NUM_PORTS];

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("check failed: %s", what);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected settings, written from the register and MR definitions

  function automatic timing_t expected_timing(timing_t shadow, logic [15:0][7:0] mrs);
    timing_t t = shadow;
    t.wl = {3'b000, mrs[1][4:0]};
    t.rl = mrs[2];
    t.ap_wr = mrs[3];
    t.ap_ras = mrs[4];
    t.ap_rtp = {4'b0000, mrs[6][3:0]};
    return t;
  endfunction

  // MR8 with the ARFM level in OP[5:4] and WDQS2CK in OP3 (HBM3 operations
  // chapter, WDQS-to-CK alignment training)
  function automatic int mr8_value(logic [7:0] shadow, logic [1:0] level, logic wdqs2ck);
    return int'({shadow[7:6], level, wdqs2ck, shadow[2:0]});
  endfunction

  function automatic dp_cfg_t expected_dp(logic [7:0] mr0, logic ecc);
    dp_cfg_t d;
    d.rd_dbi = mr0[0];
    d.wr_dbi = mr0[1];
    d.rd_dpar = mr0[4];
    d.wr_dpar = mr0[5];
    d.ca_parity = mr0[6];
    d.ecc = ecc;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop, driven at the falling edge

  task automatic step();
    cycle++;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      // The issue window drains a few column commands after quiesce, and the
      // slot packer grants them only in the normal mode
      quiesce_age[ch] = recfg_txq_quiesce[ch] ? quiesce_age[ch] + 1 : 0;
      if (!recfg_txq_quiesce[ch]) window_age[ch] = 0;
      else if (recfg_mode[ch] == MODE_NORMAL) window_age[ch]++;
      txq_recfg_idle[ch] = recfg_txq_quiesce[ch] ?
          (!traffic[ch] || window_age[ch] > txq_drain_cycles[ch]) : !traffic[ch];
      dp_recfg_idle[ch] = recfg_txq_quiesce[ch] ? (quiesce_age[ch] > data_cycles[ch]) : !traffic[ch];
      if (txq_recfg_idle[ch] && idle_since[ch] < 0) idle_since[ch] = cycle;
      if (!txq_recfg_idle[ch]) idle_since[ch] = -1;

      // Refresh finishes its tRFC under hold, and drains RAA slowly
      hold_age[ch] = recfg_refresh_hold[ch] ? hold_age[ch] + 1 : 0;
      if (hold_age[ch] == REFI_CYCLES)
        check(0, $sformatf("channel %0d refresh held for a tREFI", ch));
      if (recfg_refresh_drain[ch])
        check(!recfg_refresh_hold[ch], "refresh held during the RAA drain");
      if (!recfg_refresh_enable[ch]) refresh_recfg_idle[ch] = 1'b1;
      else if (recfg_refresh_hold[ch]) refresh_recfg_idle[ch] = (hold_age[ch] > rfc_cycles[ch]);
      else refresh_recfg_idle[ch] = ($urandom_range(3) != 0);
      drain_age[ch] = recfg_refresh_drain[ch] ? drain_age[ch] + 1 : 0;
      if (recfg_refresh_drain[ch] && raa_left[ch] > 0 && drain_age[ch] % 40 == 0) raa_left[ch]--;
      refresh_recfg_raa_zero[ch] = (raa_left[ch] == 0);
      pack_chan_busy[ch] = (cycle - last_mrs_cycle[ch] <= MOD_BUSY_CYCLES);

      // PREab when tWR and tRTP allow, counted from the queues going idle
      for (int pc = 0; pc < 2; pc++) begin
        pack_recfg_row_grant[ch][pc] = recfg_pack_row_cand[ch][pc].valid &&
            (recfg_mode[ch] inside {MODE_NORMAL, MODE_QUIESCED}) &&
            (idle_since[ch] >= 0) && (cycle - idle_since[ch] >= twr_cycles[ch] + pc);
        if (pack_recfg_row_grant[ch][pc]) preab_cycle[ch][pc] = cycle;
      end

      // MRS at its earliest legal cycle
      pack_recfg_mrs_grant[ch] = recfg_pack_mrs_cand[ch].valid &&
          (cycle - last_mrs_cycle[ch] >= MRD_CYCLES) &&
          (cycle - preab_cycle[ch][0] >= RP_CYCLES) && (cycle - preab_cycle[ch][1] >= RP_CYCLES);
      for (int pc = 0; pc < 2; pc++) begin
        if (recfg_pack_row_cand[ch][pc].valid) begin
          check(recfg_mode[ch] == MODE_QUIESCED, "PREab offered outside the quiesced mode");
        end
      end
      if (recfg_pack_mrs_cand[ch].valid) begin
        check(dram_reset_n[ch], "MRS with RESET_n low");
        // Only the MR8 write that ends WDQS-to-CK mode is offered inside it
        check(
            recfg_mode[ch] == MODE_QUIESCED || (recfg_mode[ch] == MODE_WDQS_TRAIN &&
              recfg_pack_mrs_cand[ch].req.mr_addr == 5'd8 && !recfg_pack_mrs_cand[ch].req.mr_op[3]),
            "MRS offered outside the quiesced mode");
        check(!recfg_pack_row_cand[ch][0].valid && !recfg_pack_row_cand[ch][1].valid,
              "MRS presented beside a PREab");
      end
      if (pack_recfg_mrs_grant[ch]) begin
        mrs_log[ch].push_back('{cycle, int'(recfg_pack_mrs_cand[ch].req.mr_addr),
                              int'(recfg_pack_mrs_cand[ch].req.mr_op)});
        last_mrs_cycle[ch] = cycle;
      end

      // Observed commits and quiesce windows
      if (recfg_timing[ch] != timing_seen[ch]) timing_change[ch].push_back(cycle);
      if (recfg_dp[ch] != dp_seen[ch]) dp_change[ch].push_back(cycle);
      timing_seen[ch] = recfg_timing[ch];
      dp_seen[ch] = recfg_dp[ch];
      if (recfg_txq_quiesce[ch] && !quiesce_seen[ch]) quiesce_rise[ch] = cycle;
      if (!recfg_txq_quiesce[ch] && quiesce_seen[ch]) quiesce_fall[ch] = cycle;
      quiesce_seen[ch] = recfg_txq_quiesce[ch];
      if (recfg_train_mr8_ack[ch]) ack_count[ch]++;
      if (dram_reset_n[ch] && first_reset_release[ch] < 0) first_reset_release[ch] = cycle;
      if (recfg_mode[ch] != MODE_NORMAL)
        check(recfg_txq_quiesce[ch], "queues pick outside the normal mode");
    end

    // Ports decide on the fill in their first open cycle and ignore the
    // request after that
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (recfg_axi_fill_req[p]) fill_seen[p] = 1;
      if (recfg_axi_open[p] && !port_open_seen[p]) begin
        port_open_seen[p] = 1;
        if (recfg_axi_fill_req[p]) fill_left[p] = $urandom_range(5, 60);
        else axi_recfg_fill_done[p] = 1'b1;
      end else if (fill_left[p] > 0) begin
        fill_left[p]--;
        if (fill_left[p] == 0) axi_recfg_fill_done[p] = 1'b1;
      end
    end
    if (recfg_arfm_level != level_seen) level_switch_cycle = cycle;
    level_seen = recfg_arfm_level;
    if (errors > 20) $fatal(1, "too many errors");
    @(negedge clk);
  endtask

  // One-cycle request pulses, as the register block gives them
  task automatic request_update(int channel);
    csr_update_req[channel] = 1'b1;
    step();
    csr_update_req[channel] = 1'b0;
  endtask

  task automatic request_arfm(logic [1:0] level);
    csr_arfm_level = level;
    csr_arfm_req   = 1'b1;
    step();
    csr_arfm_req = 1'b0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_for(ref bit flag, input int limit, input string what);
    int n = 0;
    while (!flag && n < limit) begin
      step();
      n++;
    end
    check(flag, what);
  endtask

  // ---------------------------------------------------------------------------
  // Sequences

  // Training at initialization may hold channel 0 between its first commit
  // and the opening of its ports
  task automatic init_channels(bit hold_for_training = 1'b0);
    int n = 0;
    if (hold_for_training) train_recfg_init_hold[0] = 1'b1;
    csr_init_req   = 1'b1;
    init_req_cycle = cycle;
    step();
    csr_init_req = 1'b0;
    if (hold_for_training) begin
      while (!recfg_train_init_done[0] && n < 5000) begin
        step();
        n++;
      end
      repeat (50) begin
        check(
            recfg_train_init_done[0] && !recfg_axi_open[0] && !recfg_axi_open[1] &&
                  !recfg_csr_init_done && recfg_mode[0] == MODE_NORMAL && !recfg_train_block[0],
            "channel initialized, trainable and closed while training holds it");
        step();
      end
      train_recfg_init_hold[0] = 1'b0;
    end
    while (!recfg_csr_init_done && n < 5000) begin
      step();
      n++;
    end
    check(recfg_csr_init_done, "initialization done");
    run(5);
  endtask

  // The n MRs written last on a channel, checked against the expected list
  task automatic check_mrs(int ch, int first, int addrs[$], int ops[$], string what);
    check(mrs_log[ch].size() - first == addrs.size(), $sformatf(
          "%s: channel %0d wrote %0d MRs, expected %0d",
          what,
          ch,
          mrs_log[ch].size() - first,
          addrs.size()
          ));
    for (int i = 0; i < addrs.size() && first + i < mrs_log[ch].size(); i++) begin
      check(mrs_log[ch][first+i].addr == addrs[i] && mrs_log[ch][first+i].op == ops[i], $sformatf(
            "%s: channel %0d MRS %0d is MR%0d=%02h, expected MR%0d=%02h",
            what,
            ch,
            i,
            mrs_log[ch][first+i].addr,
            mrs_log[ch][first+i].op,
            addrs[i],
            ops[i]
            ));
      if (i > 0) begin
        check(mrs_log[ch][first+i].cycle - mrs_log[ch][first+i-1].cycle == MRD_CYCLES, $sformatf(
              "%s: channel %0d MRS %0d not at its earliest cycle", what, ch, i));
      end
    end
  endtask

  task automatic scenario_init();
    int addrs[$];
    int ops  [$];
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check(!dram_reset_n[ch], "RESET_n held low before initialization");
      check(recfg_mode[ch] == MODE_RESET, "mode RESET before initialization");
      check(!recfg_axi_open[2*ch] && !recfg_axi_open[2*ch+1], "ports closed before initialization");
    end
    run(50);
    init_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      addrs = {};
      ops   = {};
      for (int mr = 0; mr < 16; mr++) begin
        addrs.push_back(mr);
        ops.push_back((mr == 8) ? mr8_value(csr_mr_shadow[ch][8], csr_arfm_level, 1'b0
                      ) : int'(csr_mr_shadow[ch][mr]));
      end
      check_mrs(ch, 0, addrs, ops, "init");
      check(mrs_log[ch].size() > 0 &&
                mrs_log[ch][0].cycle - first_reset_release[ch] >= csr_shadow_timing.power_up &&
                mrs_log[ch][0].cycle - first_reset_release[ch] <=
                csr_shadow_timing.power_up + POWER_UP_SLACK,
            "power-up wait before the first MRS");
      check(recfg_timing[ch] == expected_timing(csr_shadow_timing, csr_mr_shadow[ch]),
            "timing set after initialization");
      check(recfg_dp[ch] == expected_dp(csr_mr_shadow[ch][0], csr_ecc_enable),
            "data-path options after initialization");
      check(recfg_mode[ch] == MODE_NORMAL, "mode NORMAL after initialization");
      check(recfg_refresh_enable[ch], "refresh enabled after initialization");
      check(recfg_axi_open[2*ch] && recfg_axi_open[2*ch+1], "ports open after initialization");
      if (csr_fill_enable) begin
        check(fill_seen[2*ch] && fill_seen[2*ch+1], "init fill requested");
        check(axi_recfg_fill_done[2*ch] && axi_recfg_fill_done[2*ch+1],
              "init fill done before initialization done");
      end
    end
    check(recfg_arfm_level == csr_arfm_level, "ARFM level set by initialization");
  endtask

  task automatic scenario_update();
    int ch = NUM_CHANNELS > 1 ? 1 : 0;
    int first;
    int commits;
    int addrs[$];
    int ops[$];
    longint stall;
    timing_t old_timing;
    init_channels();
    for (int c = 0; c < NUM_CHANNELS; c++) traffic[c] = 1;
    run(100);
    first = mrs_log[ch].size();
    commits = timing_change[ch].size();
    old_timing = recfg_timing[ch];

    // Stage DBI and CA parity, RL 18 and a new tRRD, then request
    csr_mr_shadow[ch][0] = 8'h43;
    csr_mr_shadow[ch][2] = 8'd18;
    csr_shadow_timing.rrd = 8'd4;
    request_update(ch);
    check(recfg_csr_update_busy[ch], "update busy");
    while (recfg_csr_update_busy[ch] && cycle < 100000) step();
    run(5);

    addrs = '{0, 2};
    ops   = '{8'h43, 8'd18};
    check_mrs(ch, first, addrs, ops, "update");
    check(timing_change[ch].size() == commits + 1, "timing set committed exactly once");
    check(dp_change[ch].size() > 0 && dp_change[ch][$] == timing_change[ch][$],
          "timing and data-path options committed in one cycle");
    check(timing_change[ch][$] - mrs_log[ch][$].cycle >= (16 - 1 + 2) / 3, "commit after tMOD");
    check(recfg_timing[ch] == expected_timing(csr_shadow_timing, csr_mr_shadow[ch]),
          "committed timing set");
    check(recfg_timing[ch] != old_timing, "timing set changed");
    check(recfg_dp[ch] == expected_dp(8'h43, csr_ecc_enable), "committed data-path options");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c != ch) check(mrs_log[c].size() == 16, "other channels untouched");
    end
    stall = quiesce_fall[ch] - quiesce_rise[ch];
    $display("update: quiesce window %0d cycles", stall);
    check(stall <= 60, $sformatf("command bus stall %0d cycles within 60", stall));
    check(recfg_mode[ch] == MODE_NORMAL && !recfg_txq_quiesce[ch], "traffic resumed");
  endtask

  task automatic scenario_arfm();
    int first[NUM_CHANNELS];
    int other = NUM_CHANNELS - 1;
    longint last_drain_done;
    bit all_zero;
    init_channels();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      traffic[c] = 1;
      first[c]   = mrs_log[c].size();
    end
    // One bank on one channel still has RAA above zero
    raa_left[other] = 4;
    run(50);
    request_arfm(2'd2);
    last_drain_done = -1;
    while (recfg_csr_arfm_busy && cycle < 100000) begin
      all_zero = 1;
      for (int c = 0; c < NUM_CHANNELS; c++) all_zero &= refresh_recfg_raa_zero[c];
      if (all_zero && last_drain_done < 0) last_drain_done = cycle;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (recfg_pack_mrs_cand[c].valid) check(all_zero, "MR8 written before every RAA is zero");
        if (recfg_txq_quiesce[c] || recfg_refresh_drain[c]) begin
          check(recfg_train_block[c], "training blocked during the ARFM change");
        end
      end
      step();
    end
    run(5);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int addrs[$];
      int ops  [$];
      addrs = '{8};
      ops   = '{mr8_value(csr_mr_shadow[c][8], 2'd2, 1'b0)};
      check_mrs(c, first[c], addrs, ops, "ARFM");
      if (mrs_log[c].size() > first[c]) begin
        check(mrs_log[c][first[c]].cycle > last_drain_done, "MR8 after the drain of every channel");
        check(level_switch_cycle > mrs_log[c][first[c]].cycle, "level switched after every MR8");
      end
      check(!recfg_txq_quiesce[c], "channel resumed");
    end
    check(recfg_arfm_level == 2'd2, "ARFM level switched");
  endtask

  // A request for level 3 at the first MR8 grant of a change to level 2 waits
  // for that change, and each change writes its own level on every channel
  task automatic scenario_arfm_busy();
    int first[NUM_CHANNELS];
    init_channels();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      traffic[c] = 1;
      first[c]   = mrs_log[c].size();
    end
    raa_left[NUM_CHANNELS-1] = 4;
    run(50);
    request_arfm(2'd2);
    while (mrs_log[0].size() == first[0] && cycle < 100000) step();
    request_arfm(2'd3);
    while (recfg_csr_arfm_busy && cycle < 100000) step();
    run(5);
    // Two changes, each with one MR8, so the second MRS is not at tMRD
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int want[2];
      want[0] = mr8_value(csr_mr_shadow[c][8], 2'd2, 1'b0);
      want[1] = mr8_value(csr_mr_shadow[c][8], 2'd3, 1'b0);
      check(mrs_log[c].size() - first[c] == 2, $sformatf(
            "ARFM request while busy: channel %0d wrote %0d MRs, expected 2", c,
            mrs_log[c].size() - first[c]));
      for (int i = 0; i < 2 && first[c] + i < mrs_log[c].size(); i++) begin
        check(mrs_log[c][first[c]+i].addr == 8 && mrs_log[c][first[c]+i].op == want[i], $sformatf(
              "ARFM request while busy: channel %0d MRS %0d is MR%0d=%02h, expected MR8=%02h", c, i,
              mrs_log[c][first[c]+i].addr, mrs_log[c][first[c]+i].op, want[i]));
      end
      check(!recfg_txq_quiesce[c], "channel resumed");
    end
    check(recfg_arfm_level == 2'd3, "ARFM level switched to the later request");
  endtask

  // An update waits for training while training waits for its MR8 clear
  task automatic scenario_train_race();
    int ch = 0;
    int first;
    int addrs[$];
    int ops[$];
    longint clear_cycle;
    init_channels(1'b1);
    traffic[ch] = 1;
    run(20);
    first = mrs_log[ch].size();
    train_recfg_active[ch] = 1'b1;
    run(5);
    csr_mr_shadow[ch][2] = 8'd17;
    request_update(ch);
    run(30);
    check(recfg_train_block[ch], "update waits for training with training blocked");
    check(!recfg_txq_quiesce[ch], "no quiesce while training is active");

    // WDQS2CK set
    train_recfg_wdqs2ck[ch] = 1'b1;
    train_recfg_mr8_req[ch] = 1'b1;
    while (ack_count[ch] == 0 && cycle < 100000) step();
    train_recfg_mr8_req[ch] = 1'b0;
    run(200);
    check(recfg_mode[ch] == MODE_WDQS_TRAIN, "WDQS-to-CK mode after the WDQS2CK set");

    // WDQS2CK clear, then training ends
    train_recfg_wdqs2ck[ch] = 1'b0;
    train_recfg_mr8_req[ch] = 1'b1;
    while (ack_count[ch] == 1 && cycle < 100000) step();
    train_recfg_mr8_req[ch] = 1'b0;
    clear_cycle = mrs_log[ch][$].cycle;
    run(10);
    train_recfg_active[ch] = 1'b0;
    while (recfg_csr_update_busy[ch] && cycle < 100000) step();
    run(5);

    addrs = '{8, 8, 2};
    ops = '{
        mr8_value(csr_mr_shadow[ch][8], csr_arfm_level, 1'b1),
        mr8_value(csr_mr_shadow[ch][8], csr_arfm_level, 1'b0),
        8'd17
    };
    check(mrs_log[ch].size() - first == 3, "set, clear and update MRS written");
    for (int i = 0; i < 3 && first + i < mrs_log[ch].size(); i++) begin
      check(mrs_log[ch][first+i].addr == addrs[i] && mrs_log[ch][first+i].op == ops[i], $sformatf(
            "MRS %0d is MR%0d=%02h", i, mrs_log[ch][first+i].addr, mrs_log[ch][first+i].op));
    end
    check(quiesce_rise[ch] > clear_cycle, "update quiesced after the WDQS2CK clear");
    check(ack_count[ch] == 2, "both MR8 requests acknowledged");
    check(recfg_timing[ch].rl == 8'd17, "update committed");
  endtask

  // Each update request takes the shadows of its own cycle. A request made
  // while the channel's update runs is kept for a second update, and one made
  // while the update still waits replaces the waiting copy.
  task automatic scenario_update_copy();
    int ch = NUM_CHANNELS > 1 ? 1 : 0;
    int first;
    int addrs[$];
    int ops[$];
    timing_t shadow_first;
    timing_t shadow_second;
    logic [15:0][7:0] mrs_first;
    logic [15:0][7:0] mrs_second;
    timing_t commits[$];
    dp_cfg_t dps[$];
    timing_t last_timing;
    init_channels();
    traffic[ch] = 1;
    run(50);

    // Running update: the second request comes after the first MRS
    first = mrs_log[ch].size();
    last_timing = recfg_timing[ch];
    csr_mr_shadow[ch][2] = 8'd18;
    csr_shadow_timing.rrd = 8'd4;
    csr_ecc_enable = 1'b1;
    shadow_first = csr_shadow_timing;
    mrs_first = csr_mr_shadow[ch];
    request_update(ch);

    // Written after the request, so left to the next one
    csr_mr_shadow[ch][2] = 8'd17;
    csr_shadow_timing.rrd = 8'd5;
    csr_ecc_enable = 1'b0;
    shadow_second = csr_shadow_timing;
    mrs_second = csr_mr_shadow[ch];
    while (mrs_log[ch].size() == first && cycle < 100000) begin
      if (recfg_timing[ch] != last_timing) begin
        commits.push_back(recfg_timing[ch]);
        dps.push_back(recfg_dp[ch]);
        last_timing = recfg_timing[ch];
      end
      step();
    end
    request_update(ch);
    csr_mr_shadow[ch][2] = 8'd20;
    csr_shadow_timing.rrd = 8'd6;
    csr_ecc_enable = 1'b1;
    while (recfg_csr_update_busy[ch] && cycle < 100000) begin
      if (recfg_timing[ch] != last_timing) begin
        commits.push_back(recfg_timing[ch]);
        dps.push_back(recfg_dp[ch]);
        last_timing = recfg_timing[ch];
      end
      step();
    end
    // UPDATE_BUSY falls in the cycle the commit shows
    if (recfg_timing[ch] != last_timing) begin
      commits.push_back(recfg_timing[ch]);
      dps.push_back(recfg_dp[ch]);
    end
    run(5);
    check(mrs_log[ch].size() - first == 2, "one MRS for each request");
    for (int i = 0; i < 2 && first + i < mrs_log[ch].size(); i++) begin
      check(mrs_log[ch][first+i].addr == 2 && mrs_log[ch][first+i].op == (i == 0 ? 18 : 17),
            $sformatf("MRS %0d is MR%0d=%0d", i, mrs_log[ch][first+i].addr,
                      mrs_log[ch][first+i].op));
    end
    check(commits.size() == 2, $sformatf("two commits, saw %0d", commits.size()));
    if (commits.size() == 2) begin
      check(commits[0] == expected_timing(shadow_first, mrs_first), "first commit from its request");
      check(dps[0].ecc == 1'b1, "first commit keeps ECC_EN of its request");
      check(commits[1] == expected_timing(shadow_second, mrs_second),
            "second commit from its request");
      check(dps[1].ecc == 1'b0, "second commit takes ECC_EN of its request");
    end

    // Waiting update: training holds it, and a second request replaces it
    csr_mr_shadow[ch][2] = 8'd16;
    csr_shadow_timing.rrd = 8'd3;
    first = mrs_log[ch].size();
    train_recfg_active[ch] = 1'b1;
    run(5);
    request_update(ch);
    run(20);
    csr_mr_shadow[ch][2] = 8'd19;
    csr_shadow_timing.rrd = 8'd7;
    shadow_second = csr_shadow_timing;
    mrs_second = csr_mr_shadow[ch];
    request_update(ch);
    run(20);
    check(mrs_log[ch].size() == first, "no MRS while training holds the update");
    train_recfg_active[ch] = 1'b0;
    while (recfg_csr_update_busy[ch] && cycle < 100000) step();
    run(5);
    addrs = '{2};
    ops   = '{8'd19};
    check_mrs(ch, first, addrs, ops, "request while an update waits");
    check(recfg_timing[ch] == expected_timing(shadow_second, mrs_second),
          "waiting update takes the later request");
  endtask

  task automatic scenario_reset_mid_mrs();
    int ch = 0;
    int first;
    init_channels();
    first = mrs_log[ch].size();
    for (int mr = 0; mr < 8; mr++) csr_mr_shadow[ch][mr] = csr_mr_shadow[ch][mr] ^ 8'h01;
    request_update(ch);
    while (mrs_log[ch].size() < first + 3 && cycle < 100000) step();

    // Reset in the middle of the MRS sequence
    #0.5 rst_n = 1'b0;
    @(posedge clk);
    #0.1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(!dram_reset_n[c], "RESET_n low in reset");
      check(
          !recfg_pack_mrs_cand[c].valid && !recfg_pack_row_cand[c][0].valid &&
            !recfg_pack_row_cand[c][1].valid,
          "no candidate in reset");
      check(recfg_mode[c] == MODE_RESET && recfg_txq_quiesce[c], "channel quiesced in reset");
      check(!recfg_axi_open[2*c] && !recfg_axi_open[2*c+1], "ports closed in reset");
      check(!recfg_csr_update_busy[c] && !recfg_refresh_enable[c],
            "no update and no refresh in reset");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      axi_recfg_fill_done[p] = 1'b0;
      port_open_seen[p] = 0;
      fill_left[p] = 0;
      fill_seen[p] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mrs_log[c] = {};
      first_reset_release[c] = -1;
      last_mrs_cycle[c] = -1000;
      preab_cycle[c][0] = -1000;
      preab_cycle[c][1] = -1000;
    end
    // First cycle after reset
    step();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(!dram_reset_n[c] && !recfg_pack_mrs_cand[c].valid,
            "idle in the first cycle after reset");
    end
    run(20);
    scenario_init();
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "init";

    // Standard timing set at tCK 0.7 ns and its MR values
    csr_shadow_timing = '0;
    csr_shadow_timing.rl = 8'd16;
    csr_shadow_timing.wl = 8'd8;
    csr_shadow_timing.ras_h = 9'd95;
    csr_shadow_timing.rp_h = 9'd43;
    csr_shadow_timing.rtp_h = 9'd15;
    csr_shadow_timing.wr_h = 9'd46;
    csr_shadow_timing.rc = 8'd69;
    csr_shadow_timing.rrd = 8'd3;
    csr_shadow_timing.faw = 8'd25;
    csr_shadow_timing.mrd = 8'd8;
    csr_shadow_timing.mod = 8'd16;
    csr_shadow_timing.rdmrs = 8'd12;
    csr_shadow_timing.refi = 14'd5571;
    csr_shadow_timing.rfcab = 12'd372;
    csr_shadow_timing.rfcpb = 12'd172;
    if (!$value$plusargs("power_up=%d", csr_shadow_timing.power_up))
      csr_shadow_timing.power_up = 20'd200;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      csr_mr_shadow[ch] = '0;
      csr_mr_shadow[ch][1] = 8'd8;
      csr_mr_shadow[ch][2] = 8'd16;
      csr_mr_shadow[ch][3] = 8'd23;
      csr_mr_shadow[ch][4] = 8'd48;
      csr_mr_shadow[ch][6] = 8'd8;
      csr_mr_shadow[ch][8] = 8'hc2;  // WDQS2CK and level bits set in the shadow are ignored
      csr_mr_shadow[ch][9] = 8'(ch + 1);
    end
    csr_ecc_enable = 1'b1;
    if (!$value$plusargs("fill=%d", csr_fill_enable)) csr_fill_enable = $urandom_range(1);
    csr_init_req = 1'b0;
    csr_update_req = '0;
    csr_arfm_req = 1'b0;
    csr_arfm_level = 2'd1;
    level_seen = '0;
    level_switch_cycle = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      traffic[ch] = 0;
      quiesce_age[ch] = 0;
      window_age[ch] = 0;
      hold_age[ch] = 0;
      drain_age[ch] = 0;
      txq_drain_cycles[ch] = $urandom_range(1, 6);
      rfc_cycles[ch] = $urandom_range(0, 20);
      data_cycles[ch] = $urandom_range(4, 12);
      twr_cycles[ch] = $urandom_range(0, 11);
      raa_left[ch] = 0;
      preab_cycle[ch][0] = -1000;
      preab_cycle[ch][1] = -1000;
      last_mrs_cycle[ch] = -1000;
      idle_since[ch] = -1;
      quiesce_rise[ch] = -1;
      quiesce_fall[ch] = -1;
      quiesce_seen[ch] = 1;
      timing_seen[ch] = '0;
      dp_seen[ch] = '0;
      ack_count[ch] = 0;
      first_reset_release[ch] = -1;
      train_recfg_mr8_req[ch] = 1'b0;
      train_recfg_wdqs2ck[ch] = 1'b0;
      train_recfg_active[ch] = 1'b0;
      train_recfg_init_hold[ch] = 1'b0;
      txq_recfg_idle[ch] = 1'b1;
      refresh_recfg_idle[ch] = 1'b1;
      refresh_recfg_raa_zero[ch] = 1'b1;
      pack_chan_busy[ch] = 1'b0;
      dp_recfg_idle[ch] = 1'b1;
      pack_recfg_mrs_grant[ch] = 1'b0;
      pack_recfg_row_grant[ch][0] = 1'b0;
      pack_recfg_row_grant[ch][1] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      axi_recfg_fill_done[p] = 1'b0;
      fill_seen[p] = 0;
      port_open_seen[p] = 0;
      fill_left[p] = 0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step();

    unique case (scenario)
      "init": scenario_init();
      "update": scenario_update();
      "arfm": scenario_arfm();
      "arfm_busy": scenario_arfm_busy();
      "train_race": scenario_train_race();
      "reset_mid_mrs": scenario_reset_mid_mrs();
      "update_copy": scenario_update_copy();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
