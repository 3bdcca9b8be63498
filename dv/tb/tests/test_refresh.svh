// Refresh modes, postponement limits, RAA, RFM and ARFM changes, checked by
// the channel models' own refresh ledger and RAA counters

localparam int REFRESH_URGENT_SHIFT = 4;
localparam int REFRESH_DEV_RFM = 8;
localparam int REFRESH_DEV_ARFM = 9;
localparam int REFRESH_RAA_EN_SHIFT = 16;

function automatic bit [31:0] refresh_value(bit per_bank, int urgent, bit dev_rfm, bit dev_arfm,
                                            bit raa);
  return 32'(per_bank) | (32'(urgent) << REFRESH_URGENT_SHIFT) | (32'(dev_rfm) << REFRESH_DEV_RFM) |
      (32'(dev_arfm) << REFRESH_DEV_ARFM) | ((raa ? 32'hF : 32'h0) << REFRESH_RAA_EN_SHIFT);
endfunction

// Resets with RAA levels IMT 8, MMT 24 and DEC 8 in the device and the
// controller, REFab mode at URGENT 4 and RAA counting on
task automatic reset_with_raa_levels(bit dev_rfm, bit dev_arfm);
  foreach (channels[c]) begin
    channels[c].set_device_rfm(dev_rfm, dev_arfm);
    for (int n = 0; n < 4; n++) channels[c].set_raa_level(n, 8, 24, 8);
  end
  reset_dut();
  for (int n = 0; n < 4; n++) apb.write(REG_RAA_LEVEL0 + 16'(4 * n), 32'h0008_1808);
  apb.write(REG_REFRESH, refresh_value(0, 4, dev_rfm, dev_arfm, 1));
endtask

// Keeps every port busy with reads and writes over a few rows of each bank
task automatic background_traffic(int bursts_per_port);
  foreach (masters[p]) begin
    for (int n = 0; n < bursts_per_port; n++) begin
      masters[p].submit(
          make_burst(
          p, $urandom_range(1), n % 8, AXI_ADDR_BITS'($urandom_range(4095) * LINE_BYTES), 0));
    end
  end
endtask

// Largest refresh debt the channel models have seen, sampled every cycle
task automatic run_and_watch_debt(int cycles_to_run, output int worst);
  worst = 0;
  repeat (cycles_to_run) begin
    @(posedge clk);
    foreach (channels[c])
    for (int pc = 0; pc < 2; pc++)
    for (int sid = 0; sid < (1 << SID_BITS); sid++)
    if (channels[c].refresh_debt(pc, sid) > worst) worst = channels[c].refresh_debt(pc, sid);
  end
endtask

// REFpb rounds of channel 0, followed through the command log as it grows.
// A REFab of a PC clears the rounds of all its SIDs, as the specification
// has it. We keep what the last REFab of each PC cleared and how many rounds
// each SID had completed by then.
int modes_scan_next;
int modes_repeats;
logic [BANKS_PER_SID-1:0] modes_round[2][1 << MAX_SID_BITS];
logic [BANKS_PER_SID-1:0] modes_cleared[2][1 << MAX_SID_BITS];
int modes_complete[2][1 << MAX_SID_BITS];
int modes_complete_at_refab[2][1 << MAX_SID_BITS];
int modes_refab_count[2];
int modes_refab_inside[2];

function automatic void modes_scan_reset();
  modes_scan_next = 0;
  modes_repeats = 0;
  modes_refab_count = '{0, 0};
  modes_refab_inside = '{0, 0};
  for (int pc = 0; pc < 2; pc++)
  for (int sid = 0; sid < (1 << MAX_SID_BITS); sid++) begin
    modes_round[pc][sid] = '0;
    modes_cleared[pc][sid] = '0;
    modes_complete[pc][sid] = 0;
    modes_complete_at_refab[pc][sid] = 0;
  end
endfunction

function automatic void modes_scan();
  for (; modes_scan_next < decoders[0].log.size(); modes_scan_next++) begin
    cmd_entry_t e;
    int sid;
    int bank;
    e = decoders[0].log[modes_scan_next];
    if (e.kind == DEC_REFAB) begin
      bit cut_short;
      cut_short = 0;
      for (int other = 0; other < (1 << MAX_SID_BITS); other++) begin
        if (modes_round[e.pc][other] != '0) cut_short = 1;
        modes_cleared[e.pc][other] = modes_round[e.pc][other];
        modes_complete_at_refab[e.pc][other] = modes_complete[e.pc][other];
        modes_round[e.pc][other] = '0;
      end
      modes_refab_count[e.pc]++;
      if (cut_short) modes_refab_inside[e.pc]++;
    end
    if (e.kind != DEC_REFPB) continue;
    sid  = int'(e.bank) / BANKS_PER_SID;
    bank = int'(e.bank) % BANKS_PER_SID;
    if (modes_round[e.pc][sid][bank]) modes_repeats++;
    modes_round[e.pc][sid][bank] = 1'b1;
    if (&modes_round[e.pc][sid]) begin
      modes_round[e.pc][sid] = '0;
      modes_complete[e.pc][sid]++;
    end
  end
endfunction

// REFab, then REFpb, then REFab in the middle of a round of channel 0, and
// REFpb again once a REFab of that PC is on the pins, with traffic
// throughout. The REFab must land inside the round, and every
// SID whose round it cut short must then finish a whole round of 16 banks
// refreshed after it.
task automatic test_refresh_modes();
  int worst;
  int phase_worst;
  int alarms;
  int refi_cycles;
  int switch_pc;
  int switch_sid;
  int refab_before;
  int refab_wait;
  int least_debt;
  bit found;
  reset_dut();
  init_zeroed(4096);
  modes_scan_reset();
  refi_cycles = standard_timing().refi / CK_PER_CYCLE;
  foreach (masters[p]) masters[p].set_backpressure(20, 90, 2, 0);
  background_traffic(4000);
  run_and_watch_debt(3 * refi_cycles, worst);
  apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  run_and_watch_debt(3 * refi_cycles, phase_worst);
  if (phase_worst > worst) worst = phase_worst;

  // Leave REFpb mode while a round of channel 0 has 1 to 8 banks done, so
  // that a REFpb already granted cannot finish it
  switch_pc  = -1;
  switch_sid = -1;
  for (int n = 0; n < 4 * refi_cycles && switch_pc < 0; n++) begin
    @(posedge clk);
    modes_scan();
    for (int pc = 0; pc < 2; pc++)
    for (int sid = 0; sid < (1 << SID_BITS); sid++)
    if (switch_pc < 0 && modes_round[pc][sid] != '0 && $countones(
            modes_round[pc][sid]
        ) <= BANKS_PER_SID / 2) begin
      switch_pc  = pc;
      switch_sid = sid;
    end
  end
  if (switch_pc < 0) begin
    tb_fail("no partly done round of channel 0 to switch in");
    return;
  end
  apb.write(REG_REFRESH, refresh_value(0, 1, 0, 0, 0));
  refab_before = modes_refab_count[switch_pc];
  least_debt   = 0;
  for (int sid = 0; sid < (1 << SID_BITS); sid++)
    if (channels[0].refresh_debt(switch_pc, sid) < least_debt)
      least_debt = channels[0].refresh_debt(switch_pc, sid);

  // REFab mode at URGENT 1 until the next REFab of that PC is on the pins.
  // Under traffic a REFab waits for urgency, so the wait is bounded by the
  // tREFI that the channel model's debt needs to reach 1, plus one.
  refab_wait = (2 - least_debt) * refi_cycles;
  for (int n = 0; n < refab_wait && modes_refab_count[switch_pc] == refab_before; n++) begin
    run_and_watch_debt(1, phase_worst);
    if (phase_worst > worst) worst = phase_worst;
    modes_scan();
  end
  if (modes_refab_count[switch_pc] == refab_before) begin
    tb_fail($sformatf("no REFab of PC%0d in %0d cycles of REFab mode", switch_pc, refab_wait));
    return;
  end
  $display("tb_hbmc: cycle %0d: REFab of PC%0d of channel 0 with banks %b of SID%0d done", cycle,
           switch_pc, modes_cleared[switch_pc][switch_sid], switch_sid);
  if (modes_cleared[switch_pc][switch_sid] == '0)
    tb_fail(
        $sformatf(
        "the REFab of PC%0d found the round of SID%0d no longer partly done", switch_pc, switch_sid
        ));

  // REFpb again, until every SID that the REFab cut short has a whole round
  apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  found = 0;
  for (int n = 0; n < 3 * refi_cycles && !found; n++) begin
    run_and_watch_debt(1, phase_worst);
    if (phase_worst > worst) worst = phase_worst;
    modes_scan();
    found = 1;
    for (int sid = 0; sid < (1 << SID_BITS); sid++)
    if (modes_cleared[switch_pc][sid] != '0 &&
          modes_complete[switch_pc][sid] == modes_complete_at_refab[switch_pc][sid])
      found = 0;
  end
  $display("tb_hbmc: cycle %0d: every round of PC%0d cut short by the REFab restarted and finished",
           cycle, switch_pc);
  if (!found)
    tb_fail($sformatf(
            "PC%0d: a SID cut short by the REFab finished no whole round in %0d cycles",
            switch_pc,
            3 * refi_cycles
            ));
  apb.write(REG_REFRESH, refresh_value(0, 4, 0, 0, 0));
  run_and_watch_debt(refi_cycles, phase_worst);
  if (phase_worst > worst) worst = phase_worst;

  drop_unsent();
  wait_idle(50_000);
  modes_scan();
  err_count(EVT_REFRESH_ALARM, alarms);
  $display(
      "tb_hbmc: largest refresh debt %0d, REFRESH_ALARM count %0d, REFab inside a round %0d on PC0 and %0d on PC1, %0d banks repeated in a round",
      worst, alarms, modes_refab_inside[0], modes_refab_inside[1], modes_repeats);
  if (worst > 8) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
  if (modes_repeats != 0)
    tb_fail($sformatf("%0d REFpb repeated a bank within its round", modes_repeats));
  if (decoders[0].count(DEC_REFPB, -1, 0, ALL_TIME) == 0) tb_fail("no REFpb in REFpb mode");
endtask

// Saturated traffic with the highest urgency level: refresh may wait, but
// never past eight postponed REFab
task automatic test_refresh_debt();
  int worst;
  int alarms;
  int refi_cycles;
  reset_dut();
  init_zeroed(4096);
  apb.write(REG_REFRESH, refresh_value(0, 8, 0, 0, 0));
  refi_cycles = standard_timing().refi / CK_PER_CYCLE;
  background_traffic(8000);
  run_and_watch_debt(12 * refi_cycles, worst);
  drop_unsent();
  wait_idle(50_000);
  err_count(EVT_REFRESH_ALARM, alarms);
  $display("tb_hbmc: largest refresh debt %0d under saturated traffic", worst);
  if (worst > 8) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
endtask

// One row of Table 37, from +DEV_RFM, +DEV_ARFM and +LEVEL: row hammering on
// one bank, with RFM only where the device recognizes it
task automatic test_raa_rfm();
  int dev_rfm;
  int dev_arfm;
  int level;
  int rfm_count;
  int illegal;
  bit recognized;
  dev_rfm = 0;
  dev_arfm = 0;
  level = 0;
  void'($value$plusargs("DEV_RFM=%d", dev_rfm));
  void'($value$plusargs("DEV_ARFM=%d", dev_arfm));
  void'($value$plusargs("LEVEL=%d", level));
  reset_with_raa_levels(dev_rfm, dev_arfm);
  init_controller();
  if (level != 0) begin
    apb.write(REG_ARFM, 32'(level) | 32'h100);

    // Without DEV_ARFM the request is dropped, so no change starts
    if (dev_arfm) wait_busy_done(STATUS_ARFM_BUSY, 100_000, "ARFM change");
    else apb.check(REG_STATUS, 0, STATUS_ARFM_BUSY, "ARFM_BUSY after a dropped request");
  end
  err_count(EVT_ILLEGAL_CFG, illegal);
  if (level != 0 && !dev_arfm) begin
    if (illegal == 0) tb_fail("ARFM level without DEV_ARFM was not logged as illegal");
    level = 0;
  end else if (illegal != 0) begin
    tb_fail($sformatf("ILLEGAL_CFG count %0d for a legal setting", illegal));
  end
  foreach (channels[c])
    if (channels[c].mr_value(8) [5:4] != 2'(level))
      tb_fail($sformatf(
              "channel %0d MR8 ARFM level %0d, want %0d", c, channels[c].mr_value(8) [5:4], level));
  recognized = (level == 0) ? dev_rfm : dev_arfm;

  // Alternate two rows of bank 5 so that every read needs an ACT
  for (int n = 0; n < 240; n++) void'(read_line(0, dram_addr(0, 5, 10 + n % 2, 0), n % 4));
  wait_idle(100_000);
  rfm_count = decoders[0].count(DEC_RFMPB, 0, 0, ALL_TIME) +
      decoders[0].count(DEC_RFMAB, 0, 0, ALL_TIME);
  $display("tb_hbmc: DEV_RFM %0d DEV_ARFM %0d level %0d: %0d RFM on PC0, RAA of bank 5 now %0d",
           dev_rfm, dev_arfm, level, rfm_count, channels[0].raa_count(0, 5));
  if (recognized && rfm_count == 0) tb_fail("no RFM although the device recognizes it");
  if (!recognized && rfm_count != 0) tb_fail("RFM sent although the device ignores it");
endtask

// An ARFM change while a bank of the last channel holds a nonzero RAA
task automatic test_arfm_change();
  int target;
  int raa_before;
  reset_with_raa_levels(1, 1);
  init_zeroed(4096);
  target = NUM_PORTS - 1;
  // Rows 0 to 3 lie inside the 4096-line capacity in both builds
  for (int n = 0; n < 4; n++) do_burst(make_burst(target, 0, 1, dram_addr(target, 7, n, 0), 0));
  raa_before = channels[target/2].raa_count(target % 2, 7);
  if (raa_before == 0) tb_fail("RAA of the hammered bank is still zero");
  background_traffic(400);
  apb.write(REG_ARFM, 32'h101);
  wait_busy_done(STATUS_ARFM_BUSY, 100_000, "ARFM change");
  foreach (channels[c])
    if (channels[c].mr_value(8) [5:4] != 2'd1)
      tb_fail($sformatf(
              "channel %0d MR8 ARFM level %0d after the change", c, channels[c].mr_value(8) [5:4]));
  wait_idle(100_000);
  $display("tb_hbmc: RAA %0d before the ARFM change on channel %0d, all channels now at level A",
           raa_before, target / 2);
endtask
