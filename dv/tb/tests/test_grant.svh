// Directed cases where two commands meet in the grant stage, checked on
// channel 0 by the channel model and by the expected times computed below

localparam int GRANT_REFI_CYCLES = 5571 / CK_PER_CYCLE;
localparam longint NEVER_HALF = -64'sd1_000_000;

// Commit boundary
//
// The channel model takes a new timing set at the first PREab of an update.
// From there to the commit the channel is quiesced and refresh is held, so no
// command that the old set governs can follow it.
int grant_commit_index;
bit grant_commit_seen;

task automatic grant_commit_watch(int channel, timing_t t, int from_index, int max_cycles);
  grant_commit_seen = 0;
  for (int waited = 0; waited < max_cycles; waited++) begin
    @(negedge clk);
    for (int k = from_index; k < decoders[channel].log.size(); k++) begin
      if (decoders[channel].log[k].kind == DEC_PREAB) begin
        hand_over_timing(channel, t);
        grant_commit_index = k;
        grant_commit_seen = 1;
        return;
      end
    end
  end
  tb_fail($sformatf("channel %0d: no PREab of the update within %0d cycles", channel, max_cycles));
endtask

// Writes the shadow set and MR shadows of channel 0, starts the update and
// moves the model to the new set at its PREab
task automatic grant_update(timing_t t, bit [7:0] mr0);
  int from_index;
  write_timing_set(t);
  write_mr_shadows(0, t, mr0);
  from_index = decoders[0].log.size();
  apb.write(REG_UPDATE, 32'h1);
  grant_commit_watch(0, t, from_index, 20_000);
  wait_status(32'(1) << STATUS_UPDATE_BUSY_SHIFT, 0, 50_000, "update");
endtask

function automatic string grant_time(longint half, longint base);
  return $sformatf("T%0d%s", (half - base) / 2, ((half - base) % 2 != 0) ? ".5" : "");
endfunction

// Index of the last command of a kind on a PC before a log index, or -1
function automatic int grant_last_before(cmd_kind_e kind, int pc, int before_index);
  for (int k = before_index - 1; k >= 0; k--)
    if (decoders[0].log[k].kind == kind && decoders[0].log[k].pc == pc) return k;
  return -1;
endfunction

// Channel 0 commands in a range of halves, for the log of a failing case
function automatic void grant_dump(longint from_half, longint to_half, longint base,
                                   bit rows_only = 0);
  foreach (decoders[0].log[k]) begin
    cmd_entry_t e;
    e = decoders[0].log[k];
    if (e.half < from_half || e.half > to_half) continue;
    if (rows_only && e.kind inside {DEC_RD, DEC_WR}) continue;
    $display("tb_hbmc:   %s %s PC%0d bank %0d row %0d%s", grant_time(e.half, base), e.kind.name(),
             e.pc, e.bank, e.row, e.auto_pre ? " AP" : "");
  end
endfunction

// Keeps port 0 busy with reads that alternate two rows of one bank, so every
// read takes an ACT of that bank
bit grant_hammer_on;

task automatic grant_hammer(int port, int bank, int depth);
  int n;
  n = 0;
  while (grant_hammer_on) begin
    if (masters[port].in_flight() < depth) begin
      masters[port].submit(make_burst(port, 0, 4'(n % 4), dram_addr(port, bank, 20 + n % 2, 0), 0,
                                      5));
      n++;
    end
    @(posedge clk);
  end
endtask

// ---------------------------------------------------------------------------
// Timing-set commit with an ACT and a REFab waiting

// Raises tRC to 72 CK and tRFCab to 410 CK while PC0 hammers one bank with
// an ACT always waiting and PC1 has a REFab falling due during the update.
// Later attempts raise both again, at other offsets from the refresh. The
// channel model judges every command after the commit by the new set. We
// check the PC0 ACT pairs by hand, and a PC1 read sent right after the PC1
// REFab must wait the new tRFCab for its ACT. Rows close after 8 idle
// cycles, so an idle PC1 has every bank closed and refreshes on time.
task automatic test_grant_commit();
  int leads[3] = '{20, 12, 30};
  int reached;
  timing_t t;
  reset_dut();
  init_zeroed(-1);
  apb.write(REG_SCHED0, 32'h0001_0840);
  t = standard_timing();
  grant_hammer_on = 1;
  fork
    grant_hammer(0, 5, 6);
  join_none
  reached = 0;

  for (int attempt = 0; attempt < 3; attempt++) begin
    int refab_index;
    longint refab_cycle;
    int from_index;
    int act_index;
    int pc1_refab;
    int pc1_act;
    longint base;
    longint earliest;
    axi_burst queued;

    t.rc = 8'(72 + 3 * attempt);
    t.rfcab = 12'(410 + 38 * attempt);
    write_timing_set(t);

    // Phase of PC1's refresh
    from_index = decoders[0].log.size();
    refab_index = -1;
    for (int waited = 0; waited < 2 * GRANT_REFI_CYCLES && refab_index < 0; waited++) begin
      @(negedge clk);
      refab_index = decoders[0].find(DEC_REFAB, 1, -1, 0, from_index);
    end
    if (refab_index < 0) begin
      tb_fail("no REFab on PC1 within two tREFI");
      break;
    end
    refab_cycle = decoders[0].log[refab_index].half / HALVES_PER_CYCLE;
    while (cycle < refab_cycle + GRANT_REFI_CYCLES - leads[attempt]) @(posedge clk);

    from_index = decoders[0].log.size();
    apb.write(REG_UPDATE, 32'h1);
    grant_commit_watch(0, t, from_index, 20_000);
    if (!grant_commit_seen) break;
    base = decoders[0].log[grant_commit_index].half;

    // The REFab that fell due during the update, then a PC1 read whose ACT
    // must wait the new tRFCab
    pc1_refab = -1;
    for (int waited = 0; waited < GRANT_REFI_CYCLES && pc1_refab < 0; waited++) begin
      @(negedge clk);
      pc1_refab = decoders[0].find(DEC_REFAB, 1, -1, base, grant_commit_index);
    end
    if (pc1_refab < 0) begin
      tb_fail($sformatf("PC1 owes %0d refreshes, but no REFab followed the commit within tREFI",
                        channels[0].refresh_debt(1, 0)));
      grant_dump(base - 2 * 400, base + 2 * 500, base, 1);
      break;
    end
    queued = read_line(1, dram_addr(1, 3, 40 + attempt, 0), 1);
    wait_burst(queued);
    wait_status(32'(1) << STATUS_UPDATE_BUSY_SHIFT, 0, 50_000, "update");
    pc1_act = decoders[0].find(DEC_ACT, 1, -1, decoders[0].log[pc1_refab].half, pc1_refab);
    if (pc1_act < 0) begin
      tb_fail("the PC1 read took no ACT after the REFab");
      break;
    end
    $display("tb_hbmc: attempt %0d, tRC %0d tRFCab %0d, update PREab at T0, PC1 REFab at %s, PC1 ACT at %s",
             attempt, t.rc, t.rfcab, grant_time(decoders[0].log[pc1_refab].half, base),
             grant_time(decoders[0].log[pc1_act].half, base));
    // An update that raises tRC commits no earlier than the new tRC after its
    // last PREab (specification, Reconfiguration), and the held REFab goes
    // right after the commit
    if (decoders[0].log[pc1_refab].half - base < 2 * (60 + longint'(t.rc))) reached++;
    earliest = decoders[0].log[pc1_refab].half + 2 * longint'(t.rfcab);
    if (decoders[0].log[pc1_act].half < earliest) begin
      tb_fail($sformatf("PC1 ACT at %s after REFab at %s, tRFCab %0d puts it at %s or later",
                        grant_time(decoders[0].log[pc1_act].half, base),
                        grant_time(decoders[0].log[pc1_refab].half, base), t.rfcab,
                        grant_time(earliest, base)));
      grant_dump(base - 2 * 100, decoders[0].log[pc1_act].half, base, 1);
    end

    // PC0: every pair of ACTs to the hammered bank around the commit
    act_index = grant_last_before(DEC_ACT, 0, grant_commit_index);
    while (act_index >= 0) begin
      int next_index;
      next_index = decoders[0].find(DEC_ACT, 0, 5, decoders[0].log[act_index].half + 1,
                                    act_index + 1);
      if (next_index < 0) break;
      if (decoders[0].log[next_index].half >= base &&
          decoders[0].log[next_index].half - decoders[0].log[act_index].half < 2 * t.rc) begin
        tb_fail($sformatf("PC0 bank 5 ACTs at %s and %s, tRC %0d",
                          grant_time(decoders[0].log[act_index].half, base),
                          grant_time(decoders[0].log[next_index].half, base), t.rc));
        grant_dump(decoders[0].log[act_index].half, decoders[0].log[next_index].half, base, 1);
      end
      act_index = next_index;
      if (decoders[0].log[act_index].half > base + 2 * 400) break;
    end
  end

  grant_hammer_on = 0;
  wait_idle(20_000);
  $display("tb_hbmc: %0d of 3 commits had the PC1 REFab within tRC + 60 CK of the update PREab", reached);
  if (reached == 0) tb_fail("no commit met a REFab falling due, so the case was not reached");
endtask

// ---------------------------------------------------------------------------
// Auto-precharge and the next ACT of the bank

// One access to row A and one to row B of a bank, queued together, so the
// last burst to A carries auto-precharge. Reads and writes of 32 B and 64 B
// take turns. The bank closes at
// max(RD + RTP, ACT + RAS) or max(WR + WL + 2 + WR, ACT + RAS) in CK on a
// rising edge, and tRP later, rounded up to a rising edge, row B may open.
// With the standard set that is T48 + 21.5, so T70 and not T69.
task automatic test_grant_ap_reopen();
  int samples;
  timing_t t;
  t = standard_timing();
  reset_dut();
  init_zeroed(-1);
  samples = 0;
  for (int s = 0; s < 8; s++) begin
    bit write;
    int bank;
    int start;
    int act_a;
    int column;
    int act_b;
    longint close_half;
    longint want;
    axi_burst first;
    axi_burst second;
    write = s % 2;
    bank = (2 + 3 * s) % BANKS_PER_SID;
    start = decoders[0].log.size();
    first = make_burst(0, write, 1, dram_addr(0, bank, 60 + s, 0), 0, (s % 4 < 2) ? 5 : 6);
    second = make_burst(0, write, 2, dram_addr(0, bank, 90 + s, 0), 0, (s % 4 < 2) ? 5 : 6);
    masters[0].submit(first);
    masters[0].submit(second);
    wait_burst(first);
    wait_burst(second);
    repeat (40) @(posedge clk);

    act_a = decoders[0].find(DEC_ACT, 0, bank, 0, start);
    if (act_a < 0) begin
      tb_fail($sformatf("no ACT of bank %0d", bank));
      continue;
    end
    act_b = decoders[0].find(DEC_ACT, 0, bank, decoders[0].log[act_a].half + 1, act_a + 1);
    column = -1;
    for (int k = act_a + 1; k < act_b; k++)
      if (decoders[0].log[k].kind == (write ? DEC_WR : DEC_RD) && decoders[0].log[k].pc == 0 &&
          decoders[0].log[k].bank == bank_t'(bank))
        column = k;
    if (column < 0 || act_b < 0) begin
      tb_fail($sformatf("bank %0d: no column command between the two ACTs", bank));
      continue;
    end
    if (refresh_between(0, decoders[0].log[act_a].half, decoders[0].log[act_b].half + 1)) continue;
    if (!decoders[0].log[column].auto_pre) begin
      grant_dump(decoders[0].log[act_a].half, decoders[0].log[act_b].half, decoders[0].log[act_a].half);
      tb_fail($sformatf("bank %0d: the %s before the conflicting row has no auto-precharge", bank,
                        write ? "WR" : "RD"));
      continue;
    end
    samples++;

    close_half = write ? decoders[0].log[column].half + 2 * (t.wl + 2 + t.ap_wr) :
        decoders[0].log[column].half + 2 * t.ap_rtp;
    if (close_half < decoders[0].log[act_a].half + 2 * t.ap_ras)
      close_half = decoders[0].log[act_a].half + 2 * t.ap_ras;
    want = rising_at_or_after(close_half + t.rp_h);
    if (want < decoders[0].log[act_a].half + 2 * t.rc) want = decoders[0].log[act_a].half + 2 * t.rc;
    $display("tb_hbmc: ACT at T0, %sA at %s, closed at %s, next ACT at %s, earliest %s",
             write ? "WR" : "RD", grant_time(decoders[0].log[column].half,
                                             decoders[0].log[act_a].half),
             grant_time(close_half, decoders[0].log[act_a].half),
             grant_time(decoders[0].log[act_b].half, decoders[0].log[act_a].half),
             grant_time(want, decoders[0].log[act_a].half));
    if (decoders[0].log[act_b].half < want)
      tb_fail($sformatf("bank %0d: ACT after %sA at %s, earliest legal %s", bank,
                        write ? "WR" : "RD",
                        grant_time(decoders[0].log[act_b].half, decoders[0].log[act_a].half),
                        grant_time(want, decoders[0].log[act_a].half)));
  end
  if (samples < 4) tb_fail($sformatf("only %0d of 8 samples had auto-precharge and no refresh",
                                     samples));
endtask

// ---------------------------------------------------------------------------
// Two column bursts of one PC close together

// Smallest gaps between column commands of PC0 seen in a log range, by pair
function automatic void grant_column_gaps(int from_index, timing_t t, output int wr_rd,
                                          output int rd_wr, output int rd_rd_short);
  int groups[$];
  wr_rd = 1 << 30;
  rd_wr = 1 << 30;
  rd_rd_short = 1 << 30;
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    cmd_entry_t now_entry;
    now_entry = decoders[0].log[k];
    if (now_entry.pc != 0 || !(now_entry.kind inside {DEC_RD, DEC_WR})) continue;
    for (int j = k - 1; j >= from_index; j--) begin
      cmd_entry_t earlier;
      int gap;
      earlier = decoders[0].log[j];
      if (earlier.pc != 0 || !(earlier.kind inside {DEC_RD, DEC_WR})) continue;
      gap = int'(now_entry.half - earlier.half);
      if (gap > 2 * 64) break;
      if (earlier.kind == DEC_WR && now_entry.kind == DEC_RD) begin
        int need;
        need = 2 * (t.wl + 2) + 2 * (((earlier.bank / BANKS_PER_SID) == (now_entry.bank / BANKS_PER_SID)
            && grant_group(earlier.bank, t) == grant_group(now_entry.bank, t)) ? t.wtrl : t.wtrs);
        if (gap < wr_rd) wr_rd = gap;
        if (gap < need)
          tb_fail($sformatf("PC0 RD bank %0d at T%0d, %0d halves after WR bank %0d, want %0d",
                            now_entry.bank, now_entry.half / 2, gap, earlier.bank, need));
      end
      if (earlier.kind == DEC_RD && now_entry.kind == DEC_WR) begin
        if (gap < rd_wr) rd_wr = gap;
        if (gap < 2 * t.rtw)
          tb_fail($sformatf("PC0 WR bank %0d at T%0d, %0d halves after RD bank %0d, tRTW %0d",
                            now_entry.bank, now_entry.half / 2, gap, earlier.bank, t.rtw));
      end
      if (earlier.kind == DEC_RD && now_entry.kind == DEC_RD &&
          grant_group(earlier.bank, t) != grant_group(now_entry.bank, t) &&
          earlier.bank / BANKS_PER_SID == now_entry.bank / BANKS_PER_SID) begin
        if (gap < rd_rd_short) rd_rd_short = gap;
        if (gap < 2 * t.ccds)
          tb_fail($sformatf("PC0 RD bank %0d at T%0d, %0d halves after RD bank %0d, tCCDS %0d",
                            now_entry.bank, now_entry.half / 2, gap, earlier.bank, t.ccds));
      end
    end
  end
endfunction

function automatic int grant_group(int bank, timing_t t);
  logic [3:0] ba;
  ba = 4'(bank % BANKS_PER_SID);
  return {ba[t.bg_sel[1]], ba[t.bg_sel[0]]};
endfunction

// Writes to bank group 0 with reads to bank group 1 of the same SID waiting
// behind them, partial writes to bank group 2 that read first, and then the
// same with tCCDS at 3 CK and an MR update that sends PREab through streaming
// traffic
task automatic test_grant_same_cycle();
  int from_index;
  int wr_rd;
  int rd_wr;
  int rd_rd;
  int preab_checked;
  timing_t t;
  reset_dut();
  init_zeroed(-1);
  t = standard_timing();

  // Write batches ending with reads waiting, and read-modify-writes
  from_index = decoders[0].log.size();
  for (int round = 0; round < 6; round++) begin
    for (int n = 0; n < 12; n++)
      masters[0].submit(make_burst(0, 1, 4'(n % 4), dram_addr(0, n % 4, 5 + round % 2, n % 8), 0));
    for (int n = 0; n < 8; n++)
      masters[0].submit(make_burst(0, 0, 4'(4 + n % 4), dram_addr(0, 4 + n % 4, 7, n % 8), 0));
    for (int n = 0; n < 4; n++) begin
      axi_burst partial;
      partial = make_burst(0, 1, 4'(8 + n), dram_addr(0, 8 + n, 9, n), 0);
      partial.wstrb[0] = 64'h0000_0000_FFFF_00F0;
      masters[0].submit(partial);
    end
    wait_idle(20_000, "write batch with reads waiting");
  end
  grant_column_gaps(from_index, t, wr_rd, rd_wr, rd_rd);
  $display("tb_hbmc: write batches: shortest WR to RD %0d halves, RD to WR %0d, RD to RD across groups %0d",
           wr_rd, rd_wr, rd_rd);
  if (wr_rd == (1 << 30) || rd_wr == (1 << 30)) tb_fail("no turnaround in the write batches");

  // tCCDS of 3 CK: PC0 columns sit on even CK, so two reads of two bank
  // groups are 4 CK apart at the least
  t.ccds = 3;
  grant_update(t, 8'h00);
  from_index = decoders[0].log.size();
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < 16; n++)
      masters[0].submit(make_burst(0, 0, 4'(n % 4), dram_addr(0, 4 * (n % 4), 11, n % 8), 0));
    wait_idle(20_000, "reads across bank groups");
  end
  grant_column_gaps(from_index, t, wr_rd, rd_wr, rd_rd);
  $display("tb_hbmc: tCCDS 3: shortest RD to RD across groups %0d halves", rd_rd);
  if (rd_rd == (1 << 30)) tb_fail("no two reads of two bank groups with tCCDS 3");
  if (rd_rd < 8) tb_fail($sformatf("reads %0d halves apart with tCCDS 3 on even CK", rd_rd));

  // PREab of an MR update against the column bursts just before it
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  random_traffic(60, 0, 64 * 1024, 50, 4, 3);
  repeat (200) @(posedge clk);
  t = timing_with_latency(17, 8);
  t.ccds = 3;
  from_index = decoders[0].log.size();
  grant_update(t, 8'h00);
  preab_checked = 0;
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    cmd_entry_t preab;
    int rd_index;
    int wr_index;
    int act_index;
    timing_t old;
    preab = decoders[0].log[k];
    if (preab.kind != DEC_PREAB) continue;
    old = timing_with_latency(16, 8);
    rd_index = grant_last_before(DEC_RD, preab.pc, k);
    wr_index = grant_last_before(DEC_WR, preab.pc, k);
    act_index = grant_last_before(DEC_ACT, preab.pc, k);
    if (rd_index >= 0 && preab.half < decoders[0].log[rd_index].half + old.rtp_h)
      tb_fail($sformatf("PREab PC%0d at T%0d, %0d halves after RD (tRTP %0d)", preab.pc,
                        preab.half / 2, preab.half - decoders[0].log[rd_index].half, old.rtp_h));
    if (wr_index >= 0 &&
        preab.half < decoders[0].log[wr_index].half + 2 * (old.wl + 2) + old.wr_h)
      tb_fail($sformatf("PREab PC%0d at T%0d, %0d halves after WR (WL + 2 and tWR %0d)",
                        preab.pc, preab.half / 2, preab.half - decoders[0].log[wr_index].half,
                        old.wr_h));
    if (act_index >= 0 && preab.half < decoders[0].log[act_index].half + old.ras_h)
      tb_fail($sformatf("PREab PC%0d at T%0d, %0d halves after ACT (tRAS %0d)", preab.pc,
                        preab.half / 2, preab.half - decoders[0].log[act_index].half, old.ras_h));
    if (rd_index >= 0 || wr_index >= 0)
      $display("tb_hbmc: PREab PC%0d at T%0d, last RD %0d and last WR %0d halves before", preab.pc,
               preab.half / 2,
               (rd_index < 0) ? -1 : preab.half - decoders[0].log[rd_index].half,
               (wr_index < 0) ? -1 : preab.half - decoders[0].log[wr_index].half);
    preab_checked++;
  end
  if (preab_checked == 0) tb_fail("the MR update sent no PREab");
  wait_idle(50_000);
endtask

// ---------------------------------------------------------------------------
// RAAMMT while RFM cannot go

// Reads hammer banks 5 and 9 of PC0 with RAAIMT 3 and RAAMMT 4, in REFpb
// mode with a short tREFI, so that a round may end just as one of them
// reaches RAAMMT and its RFM must wait tRFCpb. Two banks are hammered because
// refresh takes a busy bank last, and the REFpb that ends the round also
// keeps that bank from opening. With +NO_RFM=1 the device
// ignores RFM, no RFM may be sent and only refresh lowers the counts. The
// channel model flags any ACT to a bank at RAAMMT, in both settings. We count
// the cycles in which a bank sat at RAAMMT, and those inside tRFCpb after a
// completed round of the PC. The second count is only printed. In the small
// build it stays at zero, because the REFpb that ends a round goes to a
// hammered bank, which then cannot open either. In the large build the rounds
// of the other SIDs hold RFM off too, and the count is well above zero.
// Without RFM the REFab relief rate and the rows closed unused are printed,
// and +ROW_RULE=1 fails on a row closed before its first RD or WR and on more
// REFab than used ACTs.
task automatic test_grant_raammt();
  int at_limit;
  int at_limit_no_rfm;
  int scan;
  int rfm_count;
  int rounds;
  int no_rfm;
  int row_rule;
  int refpb_count[4];
  longint round_end;
  timing_t t;
  no_rfm = 0;
  row_rule = 0;
  void'($value$plusargs("NO_RFM=%d", no_rfm));
  void'($value$plusargs("ROW_RULE=%d", row_rule));
  foreach (channels[c]) begin
    channels[c].set_device_rfm(!no_rfm, 0);
    channels[c].set_raa_limit_always(1);
    for (int n = 0; n < 4; n++) channels[c].set_raa_level(n, 3, 4, 1);
  end
  reset_dut();
  for (int n = 0; n < 4; n++) apb.write(REG_RAA_LEVEL0 + 16'(4 * n), 32'h0001_0403);
  apb.write(REG_REFRESH, refresh_value(1, 4, !no_rfm, 0, 1));
  init_zeroed(-1);
  t = standard_timing();
  t.refi = 14'(1500);
  grant_update(t, 8'h00);

  grant_hammer_on = 1;
  fork
    grant_hammer(0, 5, 4);
    grant_hammer(0, 9, 8);
  join_none
  rounds = 0;
  at_limit = 0;
  at_limit_no_rfm = 0;
  refpb_count = '{0, 0, 0, 0};
  round_end = NEVER_HALF;
  scan = decoders[0].log.size();
  for (int n = 0; n < 12 * 500; n++) begin
    @(negedge clk);
    while (scan < decoders[0].log.size()) begin
      cmd_entry_t e;
      e = decoders[0].log[scan];
      scan++;
      if (e.pc != 0) continue;
      if (e.kind == DEC_REFAB) refpb_count = '{0, 0, 0, 0};
      if (e.kind != DEC_REFPB) continue;
      refpb_count[e.bank/BANKS_PER_SID]++;
      if (refpb_count[e.bank/BANKS_PER_SID] % BANKS_PER_SID == 0) begin
        round_end = e.half;
        rounds++;
      end
    end
    if (channels[0].raa_count(0, 5) >= 4 || channels[0].raa_count(0, 9) >= 4) begin
      at_limit++;
      if (HALVES_PER_CYCLE * cycle < round_end + 2 * longint'(t.rfcpb)) at_limit_no_rfm++;
    end
  end
  grant_hammer_on = 0;
  wait_idle(20_000);
  rfm_count = decoders[0].count(DEC_RFMPB, 0, 0, ALL_TIME) +
      decoders[0].count(DEC_RFMAB, 0, 0, ALL_TIME);
  $display("tb_hbmc: %0d REFpb in %0d rounds and %0d RFM on PC0, banks 5 or 9 at RAAMMT for %0d cycles, %0d of them inside tRFCpb after a round",
           decoders[0].count(DEC_REFPB, 0, 0, ALL_TIME), rounds, rfm_count, at_limit,
           at_limit_no_rfm);
  if (no_rfm && rfm_count != 0) tb_fail("RFM sent to a device that ignores it");
  if (at_limit == 0) tb_fail("neither bank reached RAAMMT");
  if (no_rfm) relief_report("RAAMMT 4 without RFM", 0, 0, row_rule, row_rule);
endtask

// ---------------------------------------------------------------------------
// MRS against refresh, and power-down entry against a queued ACT

// Updates that write MR2 (RL 16 and 17 in turn) requested around the time a
// REFab falls due, at several offsets. No MRS may fall inside tRFCab and the
// refresh ledger must stay within its limits.
task automatic test_grant_mrs_refresh();
  int offsets[6] = '{12, 6, 3, 0, -3, -8};
  int near;
  timing_t t;
  reset_dut();
  init_zeroed(-1);
  apb.write(REG_SCHED0, 32'h0001_0840);
  foreach (masters[p]) masters[p].set_backpressure(30, 100, 0, 0);
  near = 0;
  for (int attempt = 0; attempt < 6; attempt++) begin
    int refab_index;
    int from_index;
    longint refab_cycle;
    from_index = decoders[0].log.size();
    refab_index = -1;
    random_traffic(20, 0, 16 * 1024, 40, 4, 1);
    for (int waited = 0; waited < 2 * GRANT_REFI_CYCLES && refab_index < 0; waited++) begin
      @(negedge clk);
      refab_index = decoders[0].find(DEC_REFAB, 0, -1, 0, from_index);
    end
    if (refab_index < 0) begin
      tb_fail("no REFab on PC0 within two tREFI");
      break;
    end
    refab_cycle = decoders[0].log[refab_index].half / HALVES_PER_CYCLE;
    t = timing_with_latency(16 + (attempt + 1) % 2, 8);
    write_timing_set(t);
    apb.write(reg_mr(0, 1), t.wl);
    apb.write(reg_mr(0, 2), t.rl);
    wait_idle(20_000);
    random_traffic(6, 0, 16 * 1024, 40, 4, 1);
    while (cycle < refab_cycle + GRANT_REFI_CYCLES - offsets[attempt] - 4) @(posedge clk);
    from_index = decoders[0].log.size();
    apb.write(REG_UPDATE, 32'h1);
    grant_commit_watch(0, t, from_index, 20_000);
    if (!grant_commit_seen) break;
    wait_status(32'(1) << STATUS_UPDATE_BUSY_SHIFT, 0, 50_000, "update");

    for (int k = from_index; k < decoders[0].log.size(); k++) begin
      if (decoders[0].log[k].kind != DEC_MRS) continue;
      for (int pc = 0; pc < 2; pc++) begin
        int refab;
        refab = grant_last_before(DEC_REFAB, pc, k);
        if (refab < 0) continue;
        $display("tb_hbmc: attempt %0d, MRS at T%0d, %0d CK after the REFab of PC%0d", attempt,
                 decoders[0].log[k].half / 2,
                 (decoders[0].log[k].half - decoders[0].log[refab].half) / 2, pc);
        if (decoders[0].log[k].half - decoders[0].log[refab].half < 2 * 600) near++;
        if (decoders[0].log[k].half < decoders[0].log[refab].half + 2 * t.rfcab)
          tb_fail($sformatf("MRS at T%0d inside tRFCab of the REFab of PC%0d at T%0d",
                            decoders[0].log[k].half / 2, pc, decoders[0].log[refab].half / 2));
      end
    end
  end
  wait_idle(50_000);
  $display("tb_hbmc: %0d MRS within 600 CK of a REFab", near);
  if (near == 0) tb_fail("no MRS came near a REFab, so the case was not reached");
endtask

// A two-cycle power-down idle time and single reads to closed banks sent at
// every delay from 0 to 47 cycles after the previous read completes, so some
// arrive while the entry is under way. No PDE may go out with a bank open.
task automatic test_grant_pde_act();
  int entries;
  int close_calls;
  reset_dut();
  init_zeroed(-1);
  power_watch_start();
  apb.write(REG_PWR_IDLE, pwr_idle_value(2, 0));
  close_calls = 0;
  for (int delay = 0; delay < 48; delay++) begin
    axi_burst b;
    int start;
    longint sent;
    repeat (delay) @(posedge clk);
    start = decoders[0].log.size();
    sent = cycle;
    b = read_line(delay % 2, dram_addr(delay % 2, delay % 16, 200 + delay, 0), 1);
    wait_burst(b);
    for (int k = start; k < decoders[0].log.size(); k++) begin
      int act;
      if (decoders[0].log[k].kind != DEC_PDE) continue;
      act = grant_last_before(DEC_ACT, delay % 2, decoders[0].log.size());
      if (act >= 0 && decoders[0].log[k].half - decoders[0].log[act].half < 2 * 60) close_calls++;
    end
  end
  wait_idle(20_000);
  entries = decoders[0].count(DEC_PDE, -1, 0, ALL_TIME);
  $display("tb_hbmc: %0d PDE, %0d within 60 CK of an ACT", entries, close_calls);
  if (entries < 8) tb_fail($sformatf("only %0d power-down entries", entries));
endtask

// ---------------------------------------------------------------------------
// ACT spill against the other PC's row command

// PC0 reads random rows so that its ACTs often spill into half 0 of the next
// cycle, while PC1 refreshes per bank with a short tREFI and takes a few ACTs
// of its own. The channel model flags any command inside an ACT and every
// Table 32 pairing. We count the cycles in which a PC1 REFpb followed a
// spilled PC0 ACT.
task automatic test_grant_spill();
  int spills;
  int refpb_after;
  int row_after;
  int from_index;
  timing_t t;
  reset_dut();
  apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  init_zeroed(-1);
  t = standard_timing();
  // REFpb rounds run only above the round limit, which is 2,880 CK in the
  // large build with the standard set
  t.refi = 14'((refi_round_limit(t) < 1500) ? 1500 : refi_round_limit(t) + 100);
  grant_update(t, 8'h00);
  from_index = decoders[0].log.size();
  for (int n = 0; n < 600; n++)
    masters[0].submit(make_burst(0, 0, 4'(n % 8), dram_addr(0, $urandom_range(
                                 (BANKS_PER_SID << SID_BITS) - 1), $urandom_range(2047), 0), 0));
  for (int n = 0; n < 40; n++)
    masters[1].submit(make_burst(1, 0, 4'(n % 8), dram_addr(1, $urandom_range(
                                 (BANKS_PER_SID << SID_BITS) - 1), $urandom_range(2047), 0), 0));
  wait_idle(100_000);
  spills = 0;
  refpb_after = 0;
  row_after = 0;
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    cmd_entry_t act;
    act = decoders[0].log[k];
    if (act.kind != DEC_ACT || act.pc != 0 || act.half % HALVES_PER_CYCLE != 0) continue;
    spills++;
    for (int j = k + 1; j < decoders[0].log.size(); j++) begin
      cmd_entry_t other;
      other = decoders[0].log[j];
      if (other.half >= act.half + HALVES_PER_CYCLE) break;
      if (other.pc != 1 || other.kind inside {DEC_RD, DEC_WR, DEC_MRS}) continue;
      if (other.half <= act.half)
        tb_fail($sformatf("PC1 %s at T%0d inside the PC0 ACT ending at T%0d", other.kind.name(),
                          other.half / 2, act.half / 2));
      row_after++;
      if (other.kind == DEC_REFPB) refpb_after++;
    end
  end
  $display("tb_hbmc: %0d spilled PC0 ACTs, %0d PC1 row commands in their cycles, %0d of them REFpb",
           spills, row_after, refpb_after);
  if (spills == 0) tb_fail("no PC0 ACT spilled into the next cycle");
  if (refpb_after == 0) tb_fail("no PC1 REFpb in the cycle of a spilled PC0 ACT");
endtask
