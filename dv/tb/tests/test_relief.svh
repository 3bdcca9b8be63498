// RAA relief on a device that ignores RFM, and the refresh that follows a
// read waking the channel from power-down

localparam int RELIEF_MMT = 255;
localparam int RELIEF_IMT = 64;
localparam int RELIEF_WAKE_LEAD = 40;

// ---------------------------------------------------------------------------
// RAA relief by REFab

bit relief_hammer_on;
axi_burst relief_reads[$];

// Reads alternating two rows of one bank, at most depth in flight on the
// port, so nearly every read needs an ACT
task automatic relief_hammer(int port, int bank, int depth);
  int n;
  n = 0;
  while (relief_hammer_on) begin
    if (masters[port].in_flight() < depth) begin
      axi_burst b;
      b = make_burst(port, 0, 4'(n % 4), dram_addr(port, bank, 20 + n % 2, n % 16), 0);
      masters[port].submit(b);
      relief_reads.push_back(b);
      n++;
    end
    @(posedge clk);
  end
endtask

function automatic int relief_worst_wait(longint from_cycle);
  int worst;
  worst = 0;
  foreach (relief_reads[n]) begin
    axi_burst b;
    b = relief_reads[n];
    if (b.t_addr < from_cycle || b.t_first_data < 0) continue;
    if (b.t_first_data - b.t_addr > worst) worst = int'(b.t_first_data - b.t_addr);
  end
  return worst;
endfunction

// Relief rate and row rule on one PC since a half: REFab per ACT whose row
// was used, and no row closed before its first RD or WR. A hammered bank
// gets RAADEC ACTs per REFab, so with RAADEC 1 there may be no more REFab
// than used ACTs, one more for a REFab at the end of the run.
function automatic void relief_report(string label, int pc, longint from_half, bit check_rows,
                                      bit check_rate);
  row_use_t usage;
  int refab;
  usage = row_use_scan(0, pc, from_half);
  refab = decoders[0].count(DEC_REFAB, pc, from_half, ALL_TIME);
  $display("tb_hbmc: %s, PC%0d: %0d ACT, %0d of them used, %0d rows closed unused, %0d REFab, relief rate %0.3f REFab per used ACT",
           label, pc, usage.acts, usage.used_acts, usage.closed_unused, refab,
           (usage.used_acts == 0) ? 0.0 : real'(refab) / real'(usage.used_acts));
  if (check_rows && usage.closed_unused != 0)
    tb_fail($sformatf(
            "%s: PC%0d closed %0d opened rows before any RD or WR, the first of bank %0d at T%0d",
            label,
            pc,
            usage.closed_unused,
            usage.first_unused_bank,
            usage.first_unused_half / 2
            ));
  if (check_rate && refab > usage.used_acts + 1)
    tb_fail($sformatf(
            "%s: PC%0d sent %0d REFab for %0d used ACT at RAADEC 1", label, pc, refab,
            usage.used_acts));
endfunction

// Banks 5 and 9 of port 0 are hammered at RAADEC 1 and RAAMMT 255 with RFM
// off, so once a bank reaches RAAMMT only REFab relieves it. We run on for
// two tREFI after the first bank gets there.
task automatic test_relief_norfm();
  int per_bank;
  int waited;
  longint relief_half;
  longint relief_cycle;
  per_bank = 0;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  foreach (channels[c]) begin
    channels[c].set_device_rfm(0, 0);
    channels[c].set_raa_limit_always(1);
    for (int n = 0; n < 4; n++) channels[c].set_raa_level(n, RELIEF_IMT, RELIEF_MMT, 1);
  end
  reset_dut();
  for (int n = 0; n < 4; n++)
    apb.write(REG_RAA_LEVEL0 + 16'(4 * n), {8'd0, 8'd1, 8'(RELIEF_MMT), 8'(RELIEF_IMT)});
  apb.write(REG_REFRESH, refresh_value(per_bank, 4, 0, 0, 1));
  init_zeroed(-1);

  relief_hammer_on = 1;
  fork
    relief_hammer(0, 5, 4);
    relief_hammer(0, 9, 8);
  join_none
  waited = 0;
  while (channels[0].raa_count(0, 5) < RELIEF_MMT && channels[0].raa_count(0, 9) < RELIEF_MMT &&
         waited < 40_000) begin
    @(posedge clk);
    waited++;
  end
  relief_cycle = cycle;
  relief_half = HALVES_PER_CYCLE * cycle;
  if (waited >= 40_000) tb_fail("neither hammered bank reached RAAMMT");
  repeat (2 * channel_timing[0].refi / CK_PER_CYCLE) @(posedge clk);
  relief_hammer_on = 0;
  wait_idle(40_000, "hammer reads");

  $display("tb_hbmc: RAAMMT %0d reached at cycle %0d, worst read wait %0d cycles over the run and %0d from then on (AR handshake to first R beat)",
           RELIEF_MMT, relief_cycle, relief_worst_wait(0), relief_worst_wait(relief_cycle));
  relief_report("whole run", 0, 0, 1, 0);
  relief_report("from RAAMMT", 0, relief_half, 0, 1);
  if (decoders[0].count(DEC_RFMPB, -1, 0, ALL_TIME) + decoders[0].count(DEC_RFMAB, -1, 0, ALL_TIME)
      != 0)
    tb_fail("RFM sent to a device that ignores it");
endtask

// ---------------------------------------------------------------------------
// A read that wakes the channel from power-down with refresh postponed

function automatic int wake_debt(int pc);
  int worst;
  worst = 0;
  for (int sid = 0; sid < (1 << SID_BITS); sid++)
    if (channels[0].refresh_debt(pc, sid) > worst) worst = channels[0].refresh_debt(pc, sid);
  return worst;
endfunction

// Channel 0 sleeps in power-down until PC0 owes the most it can owe there,
// one less than URGENT or 6 in REFpb mode, and the read arrives
// RELIEF_WAKE_LEAD cycles before the charge that would wake it for refresh.
// A stream of sequential reads, which keeps rows open and the queue busy,
// follows for three tREFI. REFpb commands between the PDX and the PC's first
// REFab are counted, and in REFpb mode there must be none, because the
// catch-up REFab pays every SID at once.
task automatic test_refresh_wake();
  int per_bank;
  int urgent;
  int refi;
  int target;
  int waited;
  int debt_at_read;
  int stream_cycles;
  int worst_gap;
  int last_rd;
  int pdx;
  int at_wake;
  longint wake_half;
  longint read_half;
  axi_burst first;
  per_bank = 0;
  at_wake = 0;
  urgent = 8;
  refi = 1500;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("URGENT=%d", urgent));
  void'($value$plusargs("REFI=%d", refi));
  void'($value$plusargs("AT_WAKE=%d", at_wake));
  // In REFpb mode a debt of 7 brings the fallback REFab, which wakes the
  // channel as well
  target = ((urgent > 8) ? 8 : urgent) - 1;
  if (per_bank && target > 6) target = 6;
  reset_dut();
  apb.write(REG_REFRESH, refresh_value(per_bank, urgent, 0, 0, 0));
  init_zeroed(-1);
  set_all_timing(refresh_timing(refi), 8'h00);

  // Random data in every line read after the wake
  write_random_lines(256);
  write_random_at(0, '{dram_addr(0, 3, 40, 1)});
  apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  wait_all_power(MODEL_POWER_DOWN, 3000, "power-down entry");

  waited = 0;
  while (!(wake_debt(0) == target &&
           channels[0].refresh_next_due() - HALVES_PER_CYCLE * cycle <=
           HALVES_PER_CYCLE * RELIEF_WAKE_LEAD) && waited < (urgent + 2) * refi) begin
    @(posedge clk);
    waited++;
  end
  debt_at_read = wake_debt(0);
  if (debt_at_read != target || channels[0].power_state() != MODEL_POWER_DOWN) begin
    tb_fail($sformatf(
            "PC0 debt %0d in power state %0d after %0d cycles, want debt %0d in power-down",
            debt_at_read,
            channels[0].power_state(),
            waited,
            target
            ));
    return;
  end

  // With AT_WAKE the read comes in the cycle the charge wakes the channel,
  // so it meets the catch-up REFab already under way
  wake_half = HALVES_PER_CYCLE * cycle;
  if (at_wake) begin
    waited = 0;
    while (channels[0].power_state() == MODEL_POWER_DOWN && waited < refi / CK_PER_CYCLE) begin
      @(posedge clk);
      waited++;
    end
    $display("tb_hbmc: refresh wake %0d cycles after the debt reached %0d", waited, target);
    if (channels[0].power_state() == MODEL_POWER_DOWN) begin
      tb_fail($sformatf("no refresh wake within %0d cycles", refi / CK_PER_CYCLE));
      return;
    end
  end

  read_half = HALVES_PER_CYCLE * cycle;
  first = make_burst(0, 0, 1, dram_addr(0, 3, 40, 1), 0);
  masters[0].submit(first);
  stream_cycles = 3 * refi / CK_PER_CYCLE;
  for (int n = 0; n < stream_cycles / 2; n++) begin
    if (masters[0].in_flight() < 32)
      masters[0].submit(make_burst(0, 0, 4'(2 + n % 8),
                                   AXI_ADDR_BITS'(longint'(n % 256) << LINE_OFFSET_BITS), 0));
    repeat (2) @(posedge clk);
  end
  wait_idle(40_000, "reads after the wake");

  pdx = decoders[0].find(DEC_PDX, -1, -1, wake_half);
  if (pdx < 0) begin
    tb_fail("no PDX after the read");
    return;
  end

  // Longest pause between RD commands of PC0 from the first one after the PDX
  worst_gap = 0;
  last_rd = -1;
  for (int k = pdx; k < decoders[0].log.size(); k++) begin
    if (decoders[0].log[k].kind != DEC_RD || decoders[0].log[k].pc != 0) continue;
    if (last_rd >= 0 &&
        (decoders[0].log[k].half - decoders[0].log[last_rd].half) / HALVES_PER_CYCLE > worst_gap)
      worst_gap = int'((decoders[0].log[k].half - decoders[0].log[last_rd].half) /
                       HALVES_PER_CYCLE);
    last_rd = k;
  end

  $display("tb_hbmc: refresh wake, %s mode, read %s, URGENT %0d, tREFI %0d CK: PC0 owes %0d at the read, latency %0d cycles (AR handshake to first R beat), longest pause between PC0 reads %0d cycles",
           per_bank ? "REFpb" : "REFab", at_wake ? "at the wake" : "before the wake", urgent, refi,
           debt_at_read,
           first.t_first_data - first.t_addr, worst_gap);
  for (int pc = 0; pc < 2; pc++) begin
    int refab;
    int refpb;
    longint pdx_half;
    longint refab_half;
    pdx_half = decoders[0].log[pdx].half;
    refab = decoders[0].find(DEC_REFAB, pc, -1, pdx_half);
    refab_half = (refab < 0) ? ALL_TIME : decoders[0].log[refab].half;
    refpb = decoders[0].count(DEC_REFPB, pc, pdx_half, refab_half);
    $display("tb_hbmc: refresh wake, PC%0d: first REFab %0d cycles after the PDX, %0d REFpb before it, %0d REFab and %0d REFpb in all after the PDX",
             pc, (refab < 0) ? -1 : (refab_half - pdx_half) / HALVES_PER_CYCLE, refpb,
             decoders[0].count(DEC_REFAB, pc, pdx_half, ALL_TIME),
             decoders[0].count(DEC_REFPB, pc, pdx_half, ALL_TIME));
    if (refab < 0) tb_fail($sformatf("PC%0d: no REFab after the wake", pc));
    if (per_bank && refpb != 0)
      tb_fail($sformatf("PC%0d: %0d REFpb between the PDX and the catch-up REFab", pc, refpb));
  end
endtask
