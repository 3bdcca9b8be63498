// Random probe of refresh and scheduling progress over timing sets, refresh
// modes and traffic shapes

// A timing set drawn within the register ranges. Every value also keeps
// the device's own relations (tRC covers tRAS + tRP, tRFCab covers tRFCpb,
// tXS covers tRFCab, tCCDL and tWTRL cover tCCDS and tWTRS), the data bus
// needs tRTW of at least RL - WL + 4, and the auto-precharge fields match
// the row timings.
function automatic timing_t probe_draw_timing(bit slow);
  timing_t t;
  t = standard_timing();
  if (!slow && $urandom_range(3) == 0) return t;

  t.rl = 8'($urandom_range(slow ? 63 : 32, 4));
  t.wl = 8'($urandom_range(slow ? 31 : 16, 4));
  t.ras_h = 9'($urandom_range(200, 4));
  t.rp_h = 9'($urandom_range(90, 4));
  t.rtp_h = 9'($urandom_range(30, 2));
  t.wr_h = 9'($urandom_range(100, 2));
  t.rc = 8'(larger((int'(t.ras_h) + int'(t.rp_h) + 1) / 2, $urandom_range(150, 4)));
  t.rcdrd = 8'($urandom_range(slow ? 60 : 30, 4));
  t.rcdwr = 8'($urandom_range(slow ? 60 : 30, 4));
  t.rrd = 8'($urandom_range(8, 2));
  t.faw = 8'($urandom_range(60, 4));
  t.ccds = 8'($urandom_range(6, 2));
  t.ccdl = 8'($urandom_range(12, t.ccds));
  t.ccdr = 8'($urandom_range(6, 2));
  t.wtrs = 8'($urandom_range(8, 1));
  t.wtrl = 8'($urandom_range(24, t.wtrs));
  t.rtw = 8'($urandom_range(rtw_for(t.rl, t.wl) + (slow ? 20 : 6), rtw_for(t.rl, t.wl)));
  t.rrefd = 8'($urandom_range(30, 2));
  t.rfcpb = 12'($urandom_range(250, 60));
  t.rfcab = 12'(larger(t.rfcpb, $urandom_range(700, 200)));
  t.xs = 12'(t.rfcab + 10);
  t.ap_rtp = 8'(ceil_div(int'(t.rtp_h), 2));
  t.ap_wr = 8'(ceil_div(int'(t.wr_h), 2));
  t.ap_ras = 8'(ceil_div(int'(t.ras_h), 2));
  return t;
endfunction

// W_REFI of the scheduling section, zero where tREFI is not above 3R
function automatic longint probe_aged_wait_refi(timing_t t, int refi_ck);
  longint cost;
  cost = charge_wait(t);
  if (refi_ck <= 3 * cost) return 0;
  return ((aged_wait_bound(t) + cost) * refi_ck + refi_ck - 3 * cost - 1) / (refi_ck - 3 * cost);
endfunction

// Progress bound at any tREFI of at least L. REFpb rounds above F serve one
// line in every W_REFI, so a run with REFpb takes the larger of both bounds.
function automatic int probe_progress_bound(axi_burst b, timing_t t, int refi_ck, int mode);
  int bound;
  bound = refab_progress_bound(b, t, refi_ck);
  if (mode != 0 && refi_ck > refi_round_limit(t))
    bound = larger(bound, 64 + 2 * QUEUE_DEPTH * int'(probe_aged_wait_refi(t, refi_ck)) +
                   port_share_cycles(b, t));
  return bound;
endfunction

// Read bound of a run of reads alone in REFab mode, where tREFI is above
// 3R. The line bound AGE_CAP + ceil(2 x tCCDL x Q / 3) + W meets at most
// 3w / tREFI + 1 charges in a wait of w cycles, each costing R, so
// w <= (line bound + R) x tREFI / (tREFI - 3R). Zero where no bound applies.
function automatic int probe_read_bound(axi_burst b, timing_t t, int refi_ck);
  longint line;
  int cost;
  cost = charge_wait(t);
  if (refi_ck <= 3 * cost) return 0;
  line = 64 + ceil_div(2 * int'(t.ccdl) * QUEUE_DEPTH, 3) + aged_wait_bound(t) + cost;
  return int'((line * refi_ck + refi_ck - 3 * cost - 1) / (refi_ck - 3 * cost)) +
      port_share_cycles(b, t);
endfunction

// One burst on the chosen banks and rows of a port: mostly one 64 B line,
// else a narrow beat or a short INCR burst
function automatic axi_burst probe_burst(int port, bit is_write, int banks[$], int rows[$]);
  bit [AXI_ADDR_BITS-1:0] addr;
  int kind;
  addr = dram_addr(port, banks[$urandom_range(banks.size() - 1)],
                   rows[$urandom_range(rows.size() - 1)],
                   $urandom_range((1 << COL_PAIR_BITS) - 1));
  kind = $urandom_range(9);
  if (kind == 0) begin
    int size;
    size = $urandom_range(5, 2);
    addr += AXI_ADDR_BITS'($urandom_range(LINE_BYTES / (1 << size) - 1) << size);
    return make_burst(port, is_write, AXI_ID_BITS'($urandom_range(7)), addr, 0, size);
  end
  if (kind == 1) begin
    int len;
    len = $urandom_range(3, 1);
    if ((addr % 4096) + (len + 1) * LINE_BYTES > 4096) addr -= AXI_ADDR_BITS'(len * LINE_BYTES);
    return make_burst(port, is_write, AXI_ID_BITS'($urandom_range(7)), addr, len);
  end
  return make_burst(port, is_write, AXI_ID_BITS'($urandom_range(7)), addr, 0);
endfunction

// Draws a timing set, a tREFI from L to L + 300 CK or a long one, a refresh
// mode (REFab, REFpb or a switch every few thousand cycles), URGENT and a
// traffic shape from the seed, runs traffic and checks every burst against
// the progress bound, the refresh limits, the channel models and the
// reference model. +MODE, +URGENT, +REFI, +WRITE_PCT, +BANKS, +ROWS, +OPEN,
// +CYCLES, +SLOW, +CCDS and +CCDL override the draw, +STANDARD keeps the
// standard set, +LONG draws a tREFI of 3,000 to 8,000 CK and +NEAR_F one of
// the round limit F to F + 300 CK. +CROSS_F commits a tREFI on the other side
// of F half way through the traffic.
task automatic test_probe();
  timing_t t;
  int least;
  int refi_ck;
  int mode;
  int per_bank;
  int urgent;
  int write_pct;
  int bank_count;
  int row_count;
  int open_limit;
  int run_cycles;
  int switch_every;
  int refi_change;
  int slow;
  int value;
  int banks[$];
  int rows[$];
  int worst_debt;
  int violations;
  int alarms;
  int excess;
  int most_in_window;
  int worst_wait;
  int worst_margin;
  int switches;
  axi_burst open_bursts[$];
  axi_burst sent[$];
  axi_burst stalled;
  string stall_rule;

  // Draw
  slow = $urandom_range(1);
  void'($value$plusargs("SLOW=%d", slow));
  t = probe_draw_timing(slow);
  if ($test$plusargs("STANDARD")) t = standard_timing();
  if ($value$plusargs("CCDS=%d", value)) t.ccds = 8'(value);
  if ($value$plusargs("CCDL=%d", value)) t.ccdl = 8'(value);
  least = refab_latency(t);
  case ($urandom_range(9))
    0, 1, 2, 3: refi_ck = least + $urandom_range(20);
    4, 5, 6: refi_ck = least + $urandom_range(300);
    default: refi_ck = larger(least, $urandom_range(8000, 3000));
  endcase
  if ($test$plusargs("LONG")) refi_ck = larger(least, $urandom_range(8000, 3000));
  if ($test$plusargs("NEAR_F")) refi_ck = larger(least, refi_round_limit(t) + $urandom_range(300));
  mode = $urandom_range(2);
  urgent = $urandom_range((mode == 1) ? 8 : 7, 1);
  case ($urandom_range(3))
    0: write_pct = 0;
    1: write_pct = 100;
    default: write_pct = $urandom_range(70, 20);
  endcase
  if ($urandom_range(1)) begin
    bank_count = $urandom_range(3, 1);
    row_count = $urandom_range(3, 1);
  end else begin
    bank_count = $urandom_range(BANKS_PER_SID << SID_BITS, 4);
    row_count = $urandom_range(64, 4);
  end
  open_limit = $urandom_range(1) ? $urandom_range(8, 2) : $urandom_range(48, 16);
  run_cycles = (NUM_CHANNELS == 1) ? 12_000 : 6_000;
  switch_every = $urandom_range(4000, 1500);
  void'($value$plusargs("REFI=%d", refi_ck));
  void'($value$plusargs("MODE=%d", mode));
  void'($value$plusargs("URGENT=%d", urgent));
  void'($value$plusargs("WRITE_PCT=%d", write_pct));
  void'($value$plusargs("BANKS=%d", bank_count));
  void'($value$plusargs("ROWS=%d", row_count));
  void'($value$plusargs("OPEN=%d", open_limit));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  refi_change = 0;
  if ($test$plusargs("CROSS_F"))
    refi_change = (refi_ck > refi_round_limit(t)) ? least + $urandom_range(100) :
        refi_round_limit(t) + $urandom_range(100, 1);
  per_bank = (mode == 1);
  for (int k = 0; k < bank_count; k++) begin
    int bank;
    do bank = $urandom_range((BANKS_PER_SID << SID_BITS) - 1); while (bank inside {banks});
    banks.push_back(bank);
  end
  for (int k = 0; k < row_count; k++) rows.push_back($urandom_range((1 << ROW_BITS) - 1));

  $display("tb_hbmc: probe set RL %0d WL %0d tRAS %0d tRP %0d tRTP %0d tWR %0d halves, tRC %0d tRCDRD %0d tRCDWR %0d tRRD %0d tFAW %0d tCCDS %0d tCCDL %0d tCCDR %0d tWTRS %0d tWTRL %0d tRTW %0d tRREFD %0d tRFCab %0d tRFCpb %0d tXS %0d CK",
           t.rl, t.wl, t.ras_h, t.rp_h, t.rtp_h, t.wr_h, t.rc, t.rcdrd, t.rcdwr, t.rrd, t.faw,
           t.ccds, t.ccdl, t.ccdr, t.wtrs, t.wtrl, t.rtw, t.rrefd, t.rfcab, t.rfcpb, t.xs);
  $display("tb_hbmc: probe L %0d CK, F %0d CK, tREFI %0d CK (L + %0d), %s, URGENT %0d, %0d%% writes, %0d banks, %0d rows, %0d open per port, W %0d, R %0d cycles",
           least, refi_round_limit(t), refi_ck, refi_ck - least,
           (mode == 0) ? "REFab" : (mode == 1) ? "REFpb" : "switching", urgent, write_pct,
           bank_count, row_count, open_limit, aged_wait_bound(t), charge_wait(t));
  if (refi_ck < least)
    $fatal(1, "tREFI %0d CK is below the least the specification allows (%0d CK)", refi_ck,
           least);

  // Bring-up with the drawn set at the standard tREFI, which is then cut.
  // The channel models start their tREFI count at the STATUS read that shows
  // INIT_DONE, after the controller's refresh enable, so they lag the
  // controller by up to that read and are never ahead of it.
  reset_dut();
  refi_from_half.delete();
  refi_value_ck.delete();
  t.refi = standard_timing().refi;
  write_timing_set(t);
  foreach (channels[c]) begin
    write_mr_shadows(c, t, 8'h00);
    hand_over_timing(c, t);
  end
  apb.write(REG_REFRESH, refresh_value(per_bank, urgent, 0, 0, 0));
  init_zeroed(-1);
  refi_commit(refi_ck);
  t.refi = REFI_BITS'(refi_ck);

  // Traffic, checked every cycle; a burst past its bound ends the run
  worst_debt = 0;
  worst_wait = 0;
  worst_margin = 0;
  switches = 0;
  violations = 0;
  stalled = null;
  for (int n = 0; (n < run_cycles || any_port_busy()) && stalled == null && violations == 0;
       n++) begin
    @(posedge clk);
    if (refi_change > 0 && n == run_cycles / 2) begin
      refi_commit(refi_change);
      refi_ck = larger(refi_ck, refi_change);
    end
    if (mode == 2 && n < run_cycles && n % switch_every == switch_every - 1) begin
      per_bank = !per_bank;
      apb.write(REG_REFRESH, refresh_value(per_bank, urgent, 0, 0, 0));
      $display("tb_hbmc: cycle %0d: %s mode", cycle, per_bank ? "REFpb" : "REFab");
      switches++;
    end
    foreach (masters[p]) begin
      if (n < run_cycles && masters[p].in_flight() < open_limit && $urandom_range(3) != 0) begin
        axi_burst b;
        b = probe_burst(p, $urandom_range(99) < write_pct, banks, rows);
        masters[p].submit(b);
        open_bursts.push_back(b);
        sent.push_back(b);
      end
    end

    worst_debt = larger(worst_debt, largest_refresh_debt());

    // Before its handshake a burst is timed from its submission
    for (int k = open_bursts.size() - 1; k >= 0; k--) begin
      longint since;
      int bound;
      int read_bound;
      if (open_bursts[k].done) begin
        open_bursts.delete(k);
        continue;
      end
      since = (open_bursts[k].t_addr >= 0) ? open_bursts[k].t_addr : open_bursts[k].t_queued;
      bound = probe_progress_bound(open_bursts[k], t, refi_ck, mode);
      read_bound = (mode == 0 && write_pct == 0 && refi_change == 0) ?
          probe_read_bound(open_bursts[k], t, refi_ck) : 0;
      if (cycle - since > bound) begin
        stalled = open_bursts[k];
        stall_rule = $sformatf("the progress bound of %0d cycles", bound);
      end else if (read_bound > 0 && cycle - since > read_bound) begin
        stalled = open_bursts[k];
        stall_rule = $sformatf("the REFab read bound of %0d cycles", read_bound);
      end
    end
    foreach (channels[c]) violations += channels[c].violation_total();
  end

  if (stalled != null)
    tb_fail($sformatf("cycle %0d: %s, submitted at cycle %0d, AR or AW at cycle %0d, open past %s",
                      cycle, stalled.describe(), stalled.t_queued, stalled.t_addr, stall_rule));
  if (violations != 0)
    tb_fail($sformatf("cycle %0d: the channel models reported %0d violations", cycle, violations));
  if (stalled != null || violations != 0) begin
    refi_least_last_columns();
    allow_open_at_end("the run was stopped");
    return;
  end

  // Finished bursts and the refresh limits
  foreach (sent[k]) begin
    int waited;
    if (!sent[k].done) begin
      tb_fail($sformatf("%s never completed", sent[k].describe()));
      continue;
    end
    waited = int'(sent[k].t_done - sent[k].t_addr);
    if (waited > worst_wait) worst_wait = waited;
  end
  err_count(EVT_REFRESH_ALARM, alarms);
  excess = refi_window_excess(most_in_window);
  $display("tb_hbmc: probe %0d bursts, %0d mode switches, worst wait %0d cycles, progress bound %0d for one line",
           sent.size(), switches, worst_wait,
           probe_progress_bound(make_burst(0, 0, 0, 0, 0), t, refi_ck, mode));
  if (mode == 0 && write_pct == 0 && refi_change == 0 && probe_read_bound(make_burst(0, 0, 0, 0, 0), t, refi_ck) > 0)
    $display("tb_hbmc: probe REFab read bound %0d cycles for one line",
             probe_read_bound(make_burst(0, 0, 0, 0, 0), t, refi_ck));
  $display("tb_hbmc: probe largest debt %0d, REFRESH_ALARM %0d, at most %0d payments within one tREFI",
           worst_debt, alarms, most_in_window);
  if (worst_debt > REFI_MAX_POSTPONED) tb_fail($sformatf("refresh debt reached %0d", worst_debt));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
  if (excess != 0)
    tb_fail($sformatf("%0d payments were over %0d within one tREFI", excess, REFI_MAX_PER_WINDOW));
  if (sent.size() == 0 || (model.checked_bytes == 0 && write_pct < 100)) tb_fail("no request was checked");
endtask
