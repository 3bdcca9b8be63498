// Traffic at the least tREFI the specification allows

// Longest wait of a request at the least tREFI, from its AR or AW handshake
// to its last beat or BRESP. A queued line is picked within AGE_CAP + 2Q x
// ceil(2 x tREFI / 3) cycles of its insert, and the port adds the lines of
// the burst at tCCDL, ceil(RL / 3) and 12 cycles.
function automatic int refi_least_bound(axi_burst b, int refi_ck);
  timing_t t;
  int lines;
  t = standard_timing();
  lines = (b.total_bytes() + LINE_BYTES - 1) / LINE_BYTES;
  return 64 + 2 * QUEUE_DEPTH * ((2 * refi_ck + 2) / 3) + (2 * int'(t.ccdl) * lines + 2) / 3 +
      (int'(t.rl) + 2) / 3 + 12;
endfunction

// One 64 B read or write on a few rows of a port
function automatic axi_burst refi_least_burst(int port, int rows);
  int bank;
  int row;
  int col_pair;
  bank = $urandom_range((BANKS_PER_SID << SID_BITS) - 1);
  row = $urandom_range(rows - 1);
  col_pair = $urandom_range((1 << COL_PAIR_BITS) - 1);
  return make_burst(port, $urandom_range(1), AXI_ID_BITS'($urandom_range(7)),
                    dram_addr(port, bank, row, col_pair), 0);
endfunction

// Last RD and WR of every PC of channel 0, for the report of a stall
function automatic void refi_least_last_columns();
  for (int pc = 0; pc < 2; pc++) begin
    longint last_rd;
    longint last_wr;
    last_rd = -1;
    last_wr = -1;
    foreach (decoders[0].log[k]) begin
      if (decoders[0].log[k].pc != pc) continue;
      if (decoders[0].log[k].kind == DEC_RD) last_rd = decoders[0].log[k].half;
      if (decoders[0].log[k].kind == DEC_WR) last_wr = decoders[0].log[k].half;
    end
    $display("tb_hbmc: channel 0 PC%0d: last RD at CK %0.1f, last WR at CK %0.1f", pc,
             real'(last_rd) / 2.0, real'(last_wr) / 2.0);
  end
endfunction

// +REFI in CK, +PER_BANK, +URGENT, +CYCLES of traffic, +ROWS per port,
// +OPEN bursts in flight per port and +LONG_WRITE_EVERY cycles between
// 15-beat writes (0 for none)
task automatic test_refi_least();
  int refi_ck;
  int per_bank;
  int urgent;
  int run_cycles;
  int rows;
  int open_limit;
  int long_every;
  int bound;
  int worst_debt;
  int violations;
  int alarms;
  int excess;
  int most_in_window;
  int worst_read;
  int worst_write;
  int finished;
  int long_writes;
  longint start_half;
  longint half_way;
  axi_burst open_bursts[$];
  axi_burst sent[$];
  axi_burst stalled;

  refi_ck = REFI_LATENCY_CK;
  per_bank = 0;
  urgent = 8;
  run_cycles = 40_000;
  rows = 4;
  open_limit = 6;
  long_every = 0;
  void'($value$plusargs("REFI=%d", refi_ck));
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("URGENT=%d", urgent));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  void'($value$plusargs("ROWS=%d", rows));
  void'($value$plusargs("OPEN=%d", open_limit));
  void'($value$plusargs("LONG_WRITE_EVERY=%d", long_every));
  if (refi_ck < REFI_LATENCY_CK)
    $fatal(1, "tREFI %0d CK is below the least the specification allows (%0d CK)", refi_ck,
           REFI_LATENCY_CK);

  reset_dut();
  refi_from_half.delete();
  refi_value_ck.delete();
  init_zeroed(4096);
  apb.write(REG_REFRESH, refresh_value(per_bank, urgent, 0, 0, 0));
  refi_commit(refi_ck);
  start_half = HALVES_PER_CYCLE * cycle;
  half_way = start_half + HALVES_PER_CYCLE * longint'(run_cycles / 2);

  // Random traffic, a few bursts open per port, and then the drain, checked
  // every cycle. A request past its bound or a refresh obligation missed ends
  // the run at once.
  worst_debt = 0;
  long_writes = 0;
  stalled = null;
  violations = 0;
  for (int n = 0; (n < run_cycles || any_port_busy()) && stalled == null && violations == 0;
       n++) begin
    @(posedge clk);
    foreach (masters[p]) begin
      if (n >= run_cycles) begin
        continue;
      end else if (long_every > 0 && n % long_every == long_every / 2) begin
        axi_burst b;
        b = make_burst(p, 1, 8, dram_addr(p, 0, $urandom_range(rows - 1), 0), 14);
        masters[p].submit(b);
        open_bursts.push_back(b);
        sent.push_back(b);
        long_writes++;
      end else if (masters[p].in_flight() < open_limit) begin
        axi_burst b;
        b = refi_least_burst(p, rows);
        masters[p].submit(b);
        open_bursts.push_back(b);
        sent.push_back(b);
      end
    end

    foreach (channels[c])
      for (int pc = 0; pc < 2; pc++)
        for (int sid = 0; sid < (1 << SID_BITS); sid++)
          if (channels[c].refresh_debt(pc, sid) > worst_debt)
            worst_debt = channels[c].refresh_debt(pc, sid);

    // Before its handshake a burst is timed from its submission
    for (int k = open_bursts.size() - 1; k >= 0; k--) begin
      longint since;
      if (open_bursts[k].done) begin
        open_bursts.delete(k);
        continue;
      end
      since = (open_bursts[k].t_addr >= 0) ? open_bursts[k].t_addr : open_bursts[k].t_queued;
      if (cycle - since > refi_least_bound(open_bursts[k], refi_ck)) stalled = open_bursts[k];
    end
    foreach (channels[c]) violations += channels[c].violation_total();
  end

  if (stalled != null)
    tb_fail($sformatf("cycle %0d: %s, submitted at cycle %0d, AR or AW at cycle %0d, open for more than %0d cycles at tREFI %0d CK",
                      cycle, stalled.describe(), stalled.t_queued, stalled.t_addr,
                      refi_least_bound(stalled, refi_ck), refi_ck));
  if (violations != 0)
    tb_fail($sformatf("cycle %0d: the channel models reported %0d violations", cycle, violations));
  if (stalled != null || violations != 0) begin
    refi_least_last_columns();
    allow_open_at_end("the run was stopped");
    return;
  end

  // Waits of the finished requests
  worst_read = 0;
  worst_write = 0;
  finished = 0;
  foreach (sent[k]) begin
    axi_burst b;
    int waited;
    b = sent[k];
    if (!b.done) continue;
    waited = int'(b.t_done - b.t_addr);
    bound = refi_least_bound(b, refi_ck);
    finished++;
    if (b.is_write && waited > worst_write) worst_write = waited;
    if (!b.is_write && waited > worst_read) worst_read = waited;
    if (waited > bound)
      tb_fail($sformatf("%s: %0d cycles from cycle %0d to its %s, more than %0d", b.describe(),
                        waited, b.t_addr, b.is_write ? "BRESP" : "last beat", bound));
  end
  if (finished != sent.size())
    tb_fail($sformatf("%0d of %0d requests never completed", sent.size() - finished, sent.size()));

  err_count(EVT_REFRESH_ALARM, alarms);
  excess = refi_window_excess(most_in_window);
  refi_least_last_columns();
  $display("tb_hbmc: tREFI %0d CK, %s, URGENT %0d: %0d requests, %0d 15-beat writes, worst wait %0d cycles (read) and %0d (write), bound %0d for one line",
           refi_ck, per_bank ? "REFpb" : "REFab", urgent, finished, long_writes, worst_read,
           worst_write, refi_least_bound(make_burst(0, 0, 0, 0, 0), refi_ck));
  $display("tb_hbmc: largest debt %0d, REFRESH_ALARM %0d, at most %0d payments within one tREFI",
           worst_debt, alarms, most_in_window);
  for (int pc = 0; pc < 2; pc++) begin
    int reads;
    int writes;
    reads = decoders[0].count(DEC_RD, pc, half_way, ALL_TIME);
    writes = decoders[0].count(DEC_WR, pc, half_way, ALL_TIME);
    $display("tb_hbmc: channel 0 PC%0d: %0d RD and %0d WR in the second half of the run", pc,
             reads, writes);
    if (reads == 0 || writes == 0)
      tb_fail($sformatf("channel 0 PC%0d: no RD or no WR in the second half of the run", pc));
  end
  if (worst_debt > REFI_MAX_POSTPONED) tb_fail($sformatf("refresh debt reached %0d", worst_debt));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
  if (excess != 0)
    tb_fail($sformatf("%0d payments were over %0d within one tREFI", excess, REFI_MAX_PER_WINDOW));
  if (finished == 0 || model.checked_bytes == 0) tb_fail("no request was checked");
  if (long_every > 0 && long_writes == 0) tb_fail("no 15-beat write was sent");
endtask
