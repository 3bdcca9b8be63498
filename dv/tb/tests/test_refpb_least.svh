// Traffic in REFpb mode at and just above the least tREFI

// Timing sets of the runs. Set 1 has the longer refresh times, whose REFpb
// round of a SID (16 x tRREFD + tRFCpb) takes most of the least tREFI, and
// set 2 adds a long RL and tRCD to set 1.
function automatic timing_t refpb_least_timing(int set);
  timing_t t;
  t = standard_timing();
  if (set == 0) return t;
  t.rrefd = 24;
  t.rfcpb = 165;
  t.rfcab = 419;
  t.xs = 424;
  if (set == 1) return t;
  t.rl = 63;
  t.wl = 10;
  t.rcdrd = 48;
  t.rcdwr = 48;
  t.rtw = 56;
  return t;
endfunction

// A 64 B line or a narrow single beat on one of a few rows of a few banks
function automatic axi_burst refpb_least_burst(int port, int banks, int rows, int write_pct);
  axi_burst b;
  bit [AXI_ADDR_BITS-1:0] addr;
  int size;
  addr = dram_addr(port, $urandom_range(banks - 1), $urandom_range(rows - 1),
                   $urandom_range((1 << COL_PAIR_BITS) - 1));
  size = 6;
  if ($urandom_range(99) < 30) begin
    size = $urandom_range(5);
    addr += AXI_ADDR_BITS'($urandom_range(LINE_BYTES - 1) & ~((1 << size) - 1));
  end
  b = make_burst(port, $urandom_range(99) < write_pct, AXI_ID_BITS'($urandom_range(7)), addr, 0,
                 size);
  return b;
endfunction

// Last ACT, RD and WR of every PC, for the report of a stall
function automatic void refpb_least_last_commands();
  foreach (decoders[c])
    for (int pc = 0; pc < 2; pc++) begin
      longint last[3];
      cmd_kind_e kinds[3];
      kinds = '{DEC_ACT, DEC_RD, DEC_WR};
      last = '{-1, -1, -1};
      for (int k = decoders[c].log.size() - 1; k >= 0; k--) begin
        if (decoders[c].log[k].pc != pc) continue;
        foreach (kinds[i])
          if (last[i] < 0 && decoders[c].log[k].kind == kinds[i]) last[i] = decoders[c].log[k].half;
        if (last[0] >= 0 && last[1] >= 0 && last[2] >= 0) break;
      end
      $display("tb_hbmc: channel %0d PC%0d: last ACT at CK %0.1f, RD at CK %0.1f, WR at CK %0.1f",
               c, pc, real'(last[0]) / 2.0, real'(last[1]) / 2.0, real'(last[2]) / 2.0);
    end
endfunction

// Installs a timing set under an update of every channel. The channel model
// takes the looser of the two sets while the update runs.
task automatic refpb_least_apply(timing_t t);
  write_timing_set(t);
  foreach (channels[c]) begin
    write_mr_shadows(c, t, 8'h00);
    channels[c].set_timing(looser_timing(channel_timing[c], t));
    apb.write(REG_UPDATE, 32'(1) << c);
    wait_busy_done(32'(1) << (STATUS_UPDATE_BUSY_SHIFT + c), 50_000, "timing update");
    hand_over_timing(c, t);
  end
  refi_from_half.push_back(HALVES_PER_CYCLE * cycle);
  refi_value_ck.push_back(int'(t.refi));
endtask

// +SET timing set, +ABOVE CK over the least tREFI, +URGENT, +CYCLES of
// traffic, +OPEN bursts waiting per port, +BANKS and +ROWS per port and
// +WRITE_PCT
task automatic test_refpb_least();
  timing_t t;
  int set;
  int above;
  int urgent;
  int run_cycles;
  int open_limit;
  int banks;
  int rows;
  int write_pct;
  int least;
  int refi_ck;
  int worst_debt;
  int violations;
  int alarms;
  int worst_read;
  int worst_write;
  int finished;
  longint half_way;
  axi_burst open_bursts[NUM_PORTS][$];
  axi_burst sent[$];
  axi_burst stalled;

  set = 1;
  above = 0;
  urgent = 2;
  run_cycles = 15_000;
  open_limit = 4;
  banks = 3;
  rows = 3;
  write_pct = 45;
  void'($value$plusargs("SET=%d", set));
  void'($value$plusargs("ABOVE=%d", above));
  void'($value$plusargs("URGENT=%d", urgent));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  void'($value$plusargs("OPEN=%d", open_limit));
  void'($value$plusargs("BANKS=%d", banks));
  void'($value$plusargs("ROWS=%d", rows));
  void'($value$plusargs("WRITE_PCT=%d", write_pct));
  t = refpb_least_timing(set);
  least = refab_latency(t);
  refi_ck = least + above;
  t.refi = REFI_BITS'(refi_ck);
  $display("tb_hbmc: timing set %0d, least tREFI %0d CK, tREFI %0d CK, round limit %0d CK, REFpb, URGENT %0d",
           set, least, refi_ck, refi_round_limit(t), urgent);

  // Above the round limit the specification bounds the wait by W_REFI,
  // which this test does not compute
  if (refi_ck > refi_round_limit(t))
    $fatal(1, "tREFI %0d CK is above the round limit %0d CK, where the test has no bound",
           refi_ck, refi_round_limit(t));

  reset_dut();
  refi_from_half.delete();
  refi_value_ck.delete();
  init_zeroed(4096);
  apb.write(REG_REFRESH, refresh_value(1, urgent, 0, 0, 0));
  refpb_least_apply(t);
  half_way = HALVES_PER_CYCLE * (cycle + longint'(run_cycles / 2));

  // Traffic and then the drain, checked every cycle. A request past its
  // bound or a channel model violation ends the run at once.
  worst_debt = 0;
  violations = 0;
  stalled = null;
  for (int n = 0; (n < run_cycles || any_port_busy()) && stalled == null && violations == 0;
       n++) begin
    @(posedge clk);
    foreach (masters[p]) begin
      for (int k = open_bursts[p].size() - 1; k >= 0; k--) begin
        longint since;
        if (open_bursts[p][k].done) begin
          open_bursts[p].delete(k);
          continue;
        end
        // Before its handshake a burst is timed from its submission
        since = (open_bursts[p][k].t_addr >= 0) ? open_bursts[p][k].t_addr :
            open_bursts[p][k].t_queued;
        if (cycle - since > refab_progress_bound(open_bursts[p][k], t, refi_ck))
          stalled = open_bursts[p][k];
      end
      if (n < run_cycles && open_bursts[p].size() < open_limit) begin
        axi_burst b;
        b = refpb_least_burst(p, banks, rows, write_pct);
        masters[p].submit(b);
        open_bursts[p].push_back(b);
        sent.push_back(b);
      end
    end

    worst_debt = larger(worst_debt, largest_refresh_debt());
    foreach (channels[c]) violations += channels[c].violation_total();
  end

  if (stalled != null)
    tb_fail($sformatf("cycle %0d: %s, submitted at cycle %0d, AR or AW at cycle %0d, open for more than %0d cycles at tREFI %0d CK",
                      cycle, stalled.describe(), stalled.t_queued, stalled.t_addr,
                      refab_progress_bound(stalled, t, refi_ck), refi_ck));
  if (violations != 0)
    tb_fail($sformatf("cycle %0d: the channel models reported %0d violations", cycle, violations));
  if (stalled != null || violations != 0) begin
    refpb_least_last_commands();
    allow_open_at_end("the run was stopped");
    return;
  end

  // Waits of the finished requests
  worst_read = 0;
  worst_write = 0;
  finished = 0;
  foreach (sent[k]) begin
    int waited;
    if (!sent[k].done) continue;
    finished++;
    waited = int'(sent[k].t_done - sent[k].t_addr);
    if (sent[k].is_write && waited > worst_write) worst_write = waited;
    if (!sent[k].is_write && waited > worst_read) worst_read = waited;
    if (waited > refab_progress_bound(sent[k], t, refi_ck))
      tb_fail($sformatf("%s: %0d cycles from cycle %0d to its %s, more than %0d",
                        sent[k].describe(), waited, sent[k].t_addr,
                        sent[k].is_write ? "BRESP" : "last beat",
                        refab_progress_bound(sent[k], t, refi_ck)));
  end
  if (finished != sent.size())
    tb_fail($sformatf("%0d of %0d requests never completed", sent.size() - finished, sent.size()));

  err_count(EVT_REFRESH_ALARM, alarms);
  refpb_least_last_commands();
  $display("tb_hbmc: %0d requests, worst wait %0d cycles (read) and %0d (write), bound %0d for one line",
           finished, worst_read, worst_write,
           refab_progress_bound(make_burst(0, 0, 0, 0, 0), t, refi_ck));
  $display("tb_hbmc: largest debt %0d, REFRESH_ALARM %0d", worst_debt, alarms);
  foreach (decoders[c])
    for (int pc = 0; pc < 2; pc++) begin
      int reads;
      int writes;
      reads = decoders[c].count(DEC_RD, pc, half_way, ALL_TIME);
      writes = decoders[c].count(DEC_WR, pc, half_way, ALL_TIME);
      if (reads == 0 || writes == 0)
        tb_fail($sformatf("channel %0d PC%0d: %0d RD and %0d WR in the second half of the run", c,
                          pc, reads, writes));
    end
  if (worst_debt > REFI_MAX_POSTPONED) tb_fail($sformatf("refresh debt reached %0d", worst_debt));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
  if (finished == 0 || model.checked_bytes == 0) tb_fail("no request was checked");
endtask
