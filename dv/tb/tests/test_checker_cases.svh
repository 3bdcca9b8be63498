// Runs in which the queue and training checkers once stopped legal traffic

// ---------------------------------------------------------------------------
// Wait bound of the oldest aged request

// ceil(a / b) for the CK-to-cycle conversions below
function automatic int ceil_div(int a, int b);
  return (a + b - 1) / b;
endfunction

function automatic int larger(int a, int b);
  return (a > b) ? a : b;
endfunction

// Issue-window entries that the bound lets drain ahead of an aged request
localparam int WINDOW_DEPTH = 4;

// tRFCpb after a round less the other PC's two REFpb beside it
function automatic int round_gap(timing_t t);
  return larger(int'(t.rfcpb) - 2 * int'(t.rrefd), 0);
endfunction

// Urgent REFpb rounds of both PCs and the request's own bank refreshed
function automatic int round_wait(timing_t t);
  return 2 * 16 * (1 << SID_BITS) * ceil_div(int'(t.rrefd), 3) +
      ceil_div(((1 << SID_BITS) - 1) * round_gap(t), 3) + ceil_div(int'(t.rfcpb), 3);
endfunction

// Write recovery from a WR, in halves
function automatic int write_recovery_h(timing_t t);
  return 2 * (int'(t.wl) + 2) + int'(t.wr_h);
endfunction

// W of the specification (Command pipeline) for a timing set, in cycles:
// the rounds, the bank's close and open, one tFAW, the issue window
// draining with one turnaround, and the pipeline. The halves of tRAS, tRP,
// tRTP and tWR are kept until the last division.
function automatic int aged_wait_bound(timing_t t);
  int close_h;
  int cycle_h;
  int rcd;
  int ccd;
  int turnaround;
  close_h = larger(larger(int'(t.ras_h), int'(t.rtp_h)), write_recovery_h(t));
  cycle_h = larger(close_h + int'(t.rp_h), 2 * int'(t.rc));
  rcd = larger(int'(t.rcdrd), int'(t.rcdwr));
  ccd = larger(int'(t.ccds), int'(t.ccdl));
  turnaround = larger(int'(t.rtw), int'(t.wl) + 2 + int'(t.wtrl));
  return round_wait(t) + ceil_div(cycle_h + 2 * rcd, 6) + ceil_div(int'(t.faw), 3) +
      ceil_div(2 * WINDOW_DEPTH * ccd + turnaround, 3) + 16;
endfunction

// R, what one tREFI charge in the wait adds: a round per SID with the own
// bank again, or one REFab with the close before it
function automatic int charge_wait(timing_t t);
  return round_wait(t) +
      ceil_div(larger(int'(t.ras_h), write_recovery_h(t)) + int'(t.rp_h) + 2 * int'(t.rfcab), 6) +
      8;
endfunction

// W_REFI, the bound on the oldest aged request with the charges that fall
// in its wait, or -1 where it is not defined (tREFI <= 3R)
function automatic int charged_wait_bound(timing_t t);
  longint w;
  longint r;
  longint refi;
  w = aged_wait_bound(t);
  r = charge_wait(t);
  refi = longint'(t.refi);
  if (refi <= 3 * r) return -1;
  return int'(((w + r) * refi + refi - 3 * r - 1) / (refi - 3 * r));
endfunction

// AR handshake to the last beat of a read burst of a few lines: the age
// cap, up to a queue of older row hits in one bank group, W_REFI, the
// burst's other lines as row hits, RL and the port. -1 where W_REFI is not
// stated.
function automatic int read_burst_bound(timing_t t, int age_cap, int lines);
  int b;
  b = charged_wait_bound(t);
  if (b < 0) return -1;
  return age_cap + ceil_div(2 * int'(t.ccdl) * QUEUE_DEPTH, 3) + b +
      ceil_div(2 * int'(t.ccdl) * lines, 3) + latency_limit(int'(t.rl));
endfunction

// ---------------------------------------------------------------------------
// Conflicting reads inside a row-hit stream under urgent REFpb

// Each port streams single-line reads to the open row of one bank, and
// every 300 cycles a 4-line read starts on another row of that bank. The
// reads are not waited for one by one, so several can be aged at once.
// +CYCLES sets the length of the stream.
task automatic test_checker_starve();
  axi_burst conflicts[$];
  timing_t t;
  int refi;
  int run_cycles;
  int age_cap;
  int bound;
  int worst;
  int over;
  int alarms;
  longint start;
  bit feeding;

  refi = 1500;
  run_cycles = 16_000;
  void'($value$plusargs("REFI=%d", refi));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  sched_kind = "starve";
  sched_timing = standard_timing();
  sched_timing.refi = REFI_BITS'(refi);
  sched_refresh = refresh_value(1, 1, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_bring_up();
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  pick_storm_banks(1, 2);
  t = channel_timing[0];
  age_cap = int'(sched_sched0[7:0]);
  bound = read_burst_bound(t, age_cap, 4);
  start = cycle;
  feeding = 1;

  fork
    // Row hits, a few always waiting in each master
    while (feeding) begin
      foreach (masters[p])
        if (masters[p].ar_q.size() < 4)
          masters[p].submit(sched_burst(p, 0, sched_banks[p][0], sched_rows[p][0],
                                        $urandom_range(15), $urandom_range(3), 0));
      @(posedge clk);
    end

    // Column pairs up to 14 keep the four lines inside the page
    begin
      while (cycle - start < run_cycles) begin
        repeat (300) @(posedge clk);
        foreach (masters[p]) begin
          axi_burst b;
          b = sched_burst(p, 0, sched_banks[p][0], sched_rows[p][1], $urandom_range(14), 9, 3);
          masters[p].submit(b);
          conflicts.push_back(b);
        end
      end
      feeding = 0;
    end
  join
  wait_idle(40_000, "row hits and conflicting reads");
  print_row_bus("row hits", start, cycle);

  worst = 0;
  over = 0;
  foreach (conflicts[k]) begin
    int waited;
    if (!conflicts[k].done) continue;
    waited = int'(conflicts[k].t_done - conflicts[k].t_addr);
    if (waited > worst) worst = waited;
    if (bound >= 0 && waited > bound) begin
      over++;
      if (over <= 5)
        tb_fail($sformatf("%s: AR at cycle %0d to last beat %0d cycles, bound %0d",
                          conflicts[k].describe(), conflicts[k].t_addr, waited, bound));
    end
  end
  if (bound < 0)
    tb_fail($sformatf("no wait bound is stated for this set: tREFI %0d CK, R %0d cycles", refi,
                      charge_wait(t)));
  $display("tb_hbmc: %0d conflicting 4-line reads under urgent REFpb, tREFI %0d CK: worst %0d cycles from AR to the last beat, bound %0d (W %0d, R %0d, W_REFI %0d), %0d over it",
           conflicts.size(), refi, worst, bound, aged_wait_bound(t), charge_wait(t),
           charged_wait_bound(t), over);
  if (conflicts.size() < 8 * NUM_PORTS) tb_fail("fewer conflicting reads than planned");

  err_count(EVT_REFRESH_ALARM, alarms);
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
endtask

// ---------------------------------------------------------------------------
// Random timing sets under random traffic

// A set drawn inside the registers' fields and the device's rules, with
// the auto-precharge values rounded up from the halves. +SHAPE picks the
// corner: ccd (tCCDS 3 to 6, tCCDL 5 to 12), rl63 (RL 63, WL 10, tRCD 48,
// tRTW 57), rfc (tRFCab 600 to 1,000) or rc (tRC 30 to 80 CK above tRAS
// and tRP).
function automatic timing_t random_timing_set(string shape);
  timing_t t;
  t = standard_timing();
  t.rl = 8'($urandom_range(40, 4));
  t.wl = 8'($urandom_range(16, 4));
  t.ras_h = 9'($urandom_range(200, 60));
  t.rp_h = 9'($urandom_range(80, 20));
  t.rtp_h = 9'($urandom_range(30, 8));
  t.wr_h = 9'($urandom_range(80, 20));
  t.rc = 8'(ceil_div(int'(t.ras_h) + int'(t.rp_h), 2) + $urandom_range(10));
  t.rcdrd = 8'($urandom_range(40, 8));
  t.rcdwr = 8'($urandom_range(40, 8));
  t.rrd = 8'($urandom_range(8, 2));
  t.faw = 8'($urandom_range(60, 4 * int'(t.rrd)));
  t.ccds = 8'($urandom_range(4, 2));
  t.ccdl = 8'($urandom_range(12, int'(t.ccds)));
  t.ccdr = 8'($urandom_range(6, 2));
  t.wtrs = 8'($urandom_range(10, 2));
  t.wtrl = 8'($urandom_range(16, int'(t.wtrs)));
  t.rrefd = 8'($urandom_range(20, int'(t.rrd)));
  t.rfcpb = 12'($urandom_range(300, 100));
  t.rfcab = 12'($urandom_range(600, int'(t.rfcpb) + 100));
  case (shape)
    "ccd": begin
      t.ccds = 8'($urandom_range(6, 3));
      t.ccdl = 8'($urandom_range(12, (t.ccds > 5) ? int'(t.ccds) : 5));
    end
    "rl63": begin
      t.rl = 63;
      t.wl = 10;
      t.rcdrd = 48;
      t.rcdwr = 48;
    end
    "rfc": t.rfcab = 12'($urandom_range(1000, 600));
    "rc": t.rc = 8'(ceil_div(int'(t.ras_h) + int'(t.rp_h), 2) + $urandom_range(80, 30));
    default: ;
  endcase
  t.rtw = 8'(rtw_for(t.rl, t.wl) + ((shape == "rl63") ? 0 : $urandom_range(8)));
  t.mrd = 8'($urandom_range(16, 8));
  t.mod = 8'($urandom_range(24, 16));
  t.rdmrs = 8'($urandom_range(20, 12));
  t.xs = 12'(int'(t.rfcab) + 10);
  t.ap_rtp = 8'(ceil_div(int'(t.rtp_h), 2));
  t.ap_wr = 8'(ceil_div(int'(t.wr_h), 2));
  t.ap_ras = 8'(ceil_div(int'(t.ras_h), 2));
  return t;
endfunction

function automatic string timing_text(timing_t t);
  return $sformatf(
      "RL %0d WL %0d tRAS %0d tRP %0d tRTP %0d tWR %0d halves, tRC %0d tRCD %0d/%0d tRRD %0d tFAW %0d tCCDS %0d tCCDL %0d tCCDR %0d tWTR %0d/%0d tRTW %0d tRREFD %0d tRFC %0d/%0d",
      t.rl, t.wl, t.ras_h, t.rp_h, t.rtp_h, t.wr_h, t.rc, t.rcdrd, t.rcdwr, t.rrd, t.faw, t.ccds,
      t.ccdl, t.ccdr, t.wtrs, t.wtrl, t.rtw, t.rrefd, t.rfcab, t.rfcpb);
endfunction

// Random bursts over a few rows of every bank on each port, under a random
// timing set, refresh mode and age cap, and the whole span read back at the
// end. The bursts come in groups of one direction, so that one queue often
// runs alone. Reads are checked against the line bound of the set.
task automatic test_checker_timing();
  string shape;
  timing_t t;
  int bursts;
  int span_lines;
  int per_bank;
  int urgent;
  int write_pct;
  int grouped;
  int age_cap;
  int bound;
  int worst;
  int over;
  longint start;

  shape = "any";
  bursts = 400;
  span_lines = 512;
  grouped = 0;
  void'($value$plusargs("SHAPE=%s", shape));
  void'($value$plusargs("BURSTS=%d", bursts));
  void'($value$plusargs("GROUPED=%d", grouped));
  per_bank = ($urandom_range(2) != 0);
  urgent = ($urandom_range(1) == 0) ? 1 : $urandom_range(8, 1);
  write_pct = $urandom_range(60, 20);
  sched_kind = "timing";
  sched_timing = random_timing_set(shape);
  sched_refresh = refresh_value(per_bank, urgent, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_bring_up();
  age_cap = $urandom_range(64, 4);
  sched_sched0[7:0] = 8'(age_cap);
  apb.write(REG_SCHED0, sched_sched0);
  $display("tb_hbmc: timing set (%s): %s; REFRESH PER_BANK %0d URGENT %0d; AGE_CAP %0d; %0d%% write groups",
           shape, timing_text(sched_timing), per_bank, urgent, age_cap, write_pct);
  t = channel_timing[0];
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);

  start = cycle;
  if (grouped) begin
    for (int n = 0; n < bursts; n += 40)
      random_traffic(40, 0, span_lines * LINE_BYTES, ($urandom_range(99) < write_pct) ? 100 : 0,
                     16, 16);
  end else begin
    random_traffic(bursts, 0, span_lines * LINE_BYTES, write_pct, 16, 16);
  end
  wait_idle(400 * bursts + 40_000, "random traffic");
  print_row_bus("random timing set", start, cycle);
  foreach (masters[p]) begin
    masters[p].set_backpressure(0, 100, 0, 0);
    for (int a = 0; a < span_lines * LINE_BYTES; a += 4096)
      masters[p].submit(make_burst(p, 0, AXI_ID_BITS'(a / 4096), a, 63));
  end
  wait_idle(100_000, "read back");

  // Single-line reads one at a time meet no queue ahead of them
  worst = 0;
  over = 0;
  bound = read_burst_bound(t, age_cap, 1);
  foreach (masters[p]) begin
    for (int n = 0; n < 16; n++) begin
      axi_burst b;
      b = make_burst(p, 0, 1, AXI_ADDR_BITS'($urandom_range(span_lines - 1) * LINE_BYTES), 0);
      do_burst(b);
      if (int'(b.t_done - b.t_addr) > worst) worst = int'(b.t_done - b.t_addr);
      if (b.t_done - b.t_addr > bound) over++;
    end
  end
  $display("tb_hbmc: single reads: worst %0d cycles from AR to the last beat, bound %0d (W %0d, R %0d, W_REFI %0d)",
           worst, bound, aged_wait_bound(t), charge_wait(t), charged_wait_bound(t));
  if (bound < 0) tb_fail("no wait bound is stated for this set");
  else if (over != 0) tb_fail($sformatf("%0d single reads over the bound %0d", over, bound));
endtask

// ---------------------------------------------------------------------------
// Deskew windows against power-state entries

// Open eyes and a sweep of seven windows on one port
task automatic checker_sweep_setup(int port, int length, int gap);
  group_eye_t eyes[DESKEW_GROUPS];
  deskew_sweep_t sweep;
  foreach (eyes[g]) eyes[g] = make_eye(0, 255, 0, 255);
  set_port_eyes(port, eyes);
  enable_train_row(port, TRAIN_ROW);
  sweep = '{low: 0, high: 16, step: 8, coarse: 16};
  set_deskew_sweep(sweep, length, gap);
endtask

// Commands of a channel from a log index, printed around a race
function automatic void print_commands(int c, int from_index, int to_index);
  for (int k = from_index; k < to_index && k < decoders[c].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[c].log[k];
    $display("tb_hbmc:   T%0d%s %s PC%0d bank %0d row %0d col %0d", e.half / 2,
             (e.half % 2) ? ".5" : "", e.kind.name(), e.pc, e.bank, e.row, e.col);
  end
endfunction

// No power stay of channel 0 since a log index, from its PDE or SRE to the
// end of tXP or tXS after the exit, meets a window of the PC from its ACT to
// its closing PREpb
function automatic void check_power_stays(int pc, int from_index, train_window_t windows[$],
                                          string what);
  longint asleep_from;
  timing_t t;
  t = channel_timing[0];
  asleep_from = -1;
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    cmd_entry_t e;
    longint awake_at;
    e = decoders[0].log[k];
    if (e.kind inside {DEC_PDE, DEC_SRE}) asleep_from = e.half;
    if (!(e.kind inside {DEC_PDX, DEC_SRX}) || asleep_from < 0) continue;
    awake_at = e.half + 2 * ((e.kind == DEC_PDX) ? int'(t.xp) : int'(t.xs));
    foreach (windows[i])
    if (windows[i].act_half < awake_at &&
          (windows[i].close_half < 0 || windows[i].close_half > asleep_from))
      tb_fail($sformatf("%s: PC%0d window from T%0d to T%0d meets the power stay from T%0d to T%0d",
                        what, pc, windows[i].act_half / 2, windows[i].close_half / 2,
                        asleep_from / 2, awake_at / 2));
    asleep_from = -1;
  end
  if (asleep_from >= 0)
    foreach (windows[i])
    if (windows[i].close_half < 0 || windows[i].close_half > asleep_from)
      tb_fail($sformatf("%s: PC%0d window at T%0d meets the power stay from T%0d", what, pc,
                        windows[i].act_half / 2, asleep_from / 2));
endfunction

// Every window of port 1 since a log index lies within DESKEW_LENGTH and
// outside the power stays
function automatic void check_power_windows(int from_index, int length, string what);
  train_window_t windows[$];
  longint longest;
  longint shortest_gap;
  longint longest_span;
  find_windows(0, 1, TRAIN_ROW, from_index, windows);
  check_windows(1, windows, length, 0, what, longest, shortest_gap, longest_span);
  if (windows.size() == 0) tb_fail($sformatf("%s: no deskew window on port 1", what));
  check_power_stays(1, from_index, windows, what);
endfunction

// Sweeps the delay between the power write and DESKEW_REQ of port 1 over
// [+DELAY_FROM, +DELAY_TO], each from a fresh reset and initialization.
// The power write comes +SETTLE cycles after initialization.
// +STATE=0 writes PWR_IDLE.PD 6 on the idle channel. +STATE=1 writes
// SR_ENTER, and SR_EXIT 600 cycles after the SRE, which may come before the
// sweep or after it.
task automatic test_checker_power();
  int state;
  int delay_from;
  int delay_to;
  group_eye_t eyes[DESKEW_GROUPS];
  int zero[DESKEW_GROUPS];
  deskew_result_t want;
  int settle;
  state = 0;
  settle = 200;
  delay_from = 120;
  delay_to = 132;
  void'($value$plusargs("STATE=%d", state));
  void'($value$plusargs("DELAY_FROM=%d", delay_from));
  void'($value$plusargs("DELAY_TO=%d", delay_to));
  void'($value$plusargs("SETTLE=%d", settle));
  train_model_setup();
  foreach (eyes[g]) eyes[g] = make_eye(0, 255, 0, 255);
  foreach (zero[g]) zero[g] = 0;
  want = deskew_expected(eyes, zero, zero, '{low: 0, high: 16, step: 8, coarse: 16});

  for (int delay = delay_from; delay <= delay_to; delay++) begin
    string what;
    int from_index;
    int fail_before;
    int first_entry;
    longint from_half;
    longint request_half;
    what = $sformatf("%s, delay %0d", state ? "SR_ENTER" : "PWR_IDLE.PD", delay);
    reset_dut();
    foreach (decoders[c]) decoders[c].act_open = 0;
    init_zeroed(1024);
    checker_sweep_setup(1, 256, 64);
    err_count(EVT_TRAIN_FAIL, fail_before);
    repeat (settle) @(posedge clk);
    from_index = decoders[0].log.size();
    from_half = HALVES_PER_CYCLE * cycle;

    if (state == 0) apb.write(REG_PWR_IDLE, pwr_idle_value(6, 0));
    else power_request(1, 0);
    repeat (delay) @(posedge clk);
    request_half = HALVES_PER_CYCLE * cycle;
    apb.write(REG_TRAIN_CTRL, 32'(2) << TRAIN_DESKEW_REQ_SHIFT);

    // The SRE may come first, and then nothing of training until SR_EXIT,
    // or the request may cancel the entry, and then SRE follows the sweep
    if (state == 1) begin
      bit [31:0] status;
      int waited;
      waited = 0;
      forever begin
        if (channels[0].power_state() == MODEL_SELF_REFRESH) break;
        apb.read(REG_TRAIN_STATUS, status);
        if (!status[TRAIN_DESKEW_BUSY_SHIFT+1] && waited > 300) begin
          wait_model_power(0, MODEL_SELF_REFRESH, 3000, {what, ": SRE after the sweep"});
          break;
        end
        repeat (8) @(posedge clk);
        waited += 11;
        if (waited > 20_000) begin
          tb_fail({what, ": neither SRE nor the end of the sweep"});
          break;
        end
      end
      repeat (600) @(posedge clk);
      power_request(0, 1);
    end
    wait_train_idle(200_000, what);
    apb.write(REG_PWR_IDLE, 0);
    first_entry = decoders[0].find(state ? DEC_SRE : DEC_PDE, -1, -1, from_half);
    $display("tb_hbmc: %s: %0d PDE and %0d SRE, the first at T%0d, request at T%0d", what,
             decoders[0].count(DEC_PDE, -1, from_half, ALL_TIME),
             decoders[0].count(DEC_SRE, -1, from_half, ALL_TIME),
             (first_entry >= 0) ? decoders[0].log[first_entry].half / 2 : -1, request_half / 2);
    if (state == 1 && decoders[0].count(DEC_SRE, -1, from_half, ALL_TIME) != 1)
      tb_fail($sformatf("%s: %0d SRE, want 1", what,
                        decoders[0].count(DEC_SRE, -1, from_half, ALL_TIME)));
    check_power_windows(from_index, 256, what);
    check_deskew_codes(1, want, what);
    check_train_event(fail_before, 0, -1, 0, 0, -1, what);
  end
endtask

// ---------------------------------------------------------------------------
// DESKEW_LENGTH and DESKEW_GAP written during a sweep

// Cycles a window may still wait once tXS has passed after an SRX: the
// refresh that self-refresh held back (a REFab at the standard set takes 124)
// and the window's own hold
localparam int GAP_EXIT_SLACK = 200;

// Watches port 0's windows on the frame: window count and RD count of the
// open window
int watch_windows;
int watch_reads;
bit watch_open;
int watch_index;

function automatic void watch_step();
  for (; watch_index < decoders[0].log.size(); watch_index++) begin
    cmd_entry_t e;
    e = decoders[0].log[watch_index];
    if (e.pc != 0 || e.bank != 0) continue;
    if (e.kind == DEC_ACT && int'(e.row) == TRAIN_ROW) begin
      watch_windows++;
      watch_reads = 0;
      watch_open  = 1;
    end else if (e.kind == DEC_RD && watch_open) begin
      watch_reads++;
    end else if (e.kind inside {DEC_PREPB, DEC_PREAB}) begin
      watch_open = 0;
    end
  end
endfunction

// +CASE=length writes DESKEW_LENGTH from 256 to 10 after the second RD of
// the fourth window. +CASE=gap sends the channel into self-refresh after
// the second window, so the third waits past the gap of 64 cycles, and
// raises DESKEW_GAP to 1500 before SR_EXIT.
task automatic test_checker_window();
  string which;
  train_window_t windows[$];
  int from_index;
  int fail_before;
  int fail_after;
  longint longest;
  longint shortest_gap;
  longint longest_span;
  longint written_half;
  longint release_cycle;
  bit [31:0] status;
  which = "length";
  void'($value$plusargs("CASE=%s", which));
  train_model_setup();
  reset_dut();
  init_zeroed(1024);
  checker_sweep_setup(0, 256, 64);
  err_count(EVT_TRAIN_FAIL, fail_before);
  from_index = decoders[0].log.size();
  watch_index = from_index;
  watch_windows = 0;
  watch_reads = 0;
  watch_open = 0;
  written_half = -1;
  apb.write(REG_TRAIN_CTRL, 32'(1) << TRAIN_DESKEW_REQ_SHIFT);

  for (int n = 0; n < 20_000 && written_half < 0; n++) begin
    @(posedge clk);
    watch_step();
    if (which == "length" && watch_windows == 4 && watch_reads == 2) begin
      apb.write(REG_DESKEW_LENGTH, 10);
      written_half = HALVES_PER_CYCLE * cycle;
    end
    if (which == "gap" && watch_windows == 2 && !watch_open) begin
      release_cycle = cycle;
      power_request(1, 0);
      wait_model_power(0, MODEL_SELF_REFRESH, 1000, "self-refresh in the gap");
      while (cycle < release_cycle + 200) @(posedge clk);
      apb.write(REG_DESKEW_GAP, 1500);
      written_half = HALVES_PER_CYCLE * cycle;
      while (cycle < release_cycle + 300) @(posedge clk);
      power_request(0, 1);
    end
  end
  if (written_half < 0) tb_fail($sformatf("%s: the sweep never reached the write", which));
  wait_train_idle(200_000, "sweep with a register write");
  find_windows(0, 0, TRAIN_ROW, from_index, windows);
  foreach (windows[i])
    $display("tb_hbmc: window %0d: T%0d to T%0d, %0d cycles, %0d WR, %0d RD", i + 1,
             windows[i].act_half / 2, windows[i].close_half / 2,
             (windows[i].close_half - windows[i].act_half) / HALVES_PER_CYCLE, windows[i].writes,
             windows[i].reads);
  $display("tb_hbmc: %s written at T%0d", which, written_half / 2);

  err_count(EVT_TRAIN_FAIL, fail_after);
  apb.read(REG_TRAIN_STATUS, status);
  $display("tb_hbmc: TRAIN_FAIL events %0d, TRAIN_STATUS %h", fail_after - fail_before, status);

  // The window under way keeps 256. Every later one gets 10 cycles, less
  // than the close-out reserve, so it aborts before its first command, and
  // the fourth abort abandons the sweep in its read part, loading nothing.
  if (which == "length") begin
    int zero[DESKEW_GROUPS];
    deskew_result_t want;
    check_windows(0, windows, 256, 64, which, longest, shortest_gap, longest_span);
    if (windows.size() != 4)
      tb_fail($sformatf("length: %0d windows, want the four before the write", windows.size()));
    foreach (windows[i])
    if (windows[i].writes != 2 || windows[i].reads != 2 || windows[i].close_half < 0)
      tb_fail($sformatf("length: window %0d has %0d WR and %0d RD", i + 1, windows[i].writes,
                        windows[i].reads));
    check_train_event(fail_before, 1, 0, 0, TRAIN_KIND_READ, 6'h3F, which);
    if (!status[TRAIN_DESKEW_FAIL_SHIFT]) tb_fail("length: DESKEW_FAIL of port 0 is clear");
    foreach (zero[g]) zero[g] = 0;
    want.write_code = zero;
    want.read_code = zero;
    check_deskew_codes(0, want, which);
  end

  // The gap under way when the write came keeps 64, so the third window
  // opens once the channel is out of self-refresh, and the gaps after it
  // take 1500
  if (which == "gap") begin
    int zero[DESKEW_GROUPS];
    group_eye_t eyes[DESKEW_GROUPS];
    deskew_result_t want;
    int exit_index;
    longint ready_half;
    timing_t t;
    t = channel_timing[0];
    foreach (eyes[g]) eyes[g] = make_eye(0, 255, 0, 255);
    foreach (zero[g]) zero[g] = 0;
    want = deskew_expected(eyes, zero, zero, '{low: 0, high: 16, step: 8, coarse: 16});
    if (windows.size() != want.windows)
      tb_fail($sformatf("gap: %0d windows, the sweep takes %0d", windows.size(), want.windows));
    for (int i = 1; i < windows.size(); i++) begin
      int governing;
      longint apart;
      governing = (i <= 2) ? 64 : 1500;
      apart = (windows[i].act_half - windows[i-1].close_half) / HALVES_PER_CYCLE;
      $display("tb_hbmc: gap before window %0d: %0d cycles, DESKEW_GAP %0d", i + 1, apart,
               governing);
      if (apart < governing - WINDOW_SLACK_CYCLES)
        tb_fail($sformatf("gap: window %0d starts %0d cycles after the previous one, DESKEW_GAP %0d",
                          i + 1, apart, governing));
    end
    exit_index = decoders[0].find(DEC_SRX, -1, -1, written_half);
    if (exit_index < 0) begin
      tb_fail("gap: no SRX after the write");
    end else if (windows.size() > 2) begin
      ready_half = decoders[0].log[exit_index].half + 2 * int'(t.xs) +
          HALVES_PER_CYCLE * GAP_EXIT_SLACK;
      if (windows[2].act_half > ready_half)
        tb_fail($sformatf("gap: third window at T%0d, past T%0d, tXS and %0d cycles after the SRX",
                          windows[2].act_half / 2, ready_half / 2, GAP_EXIT_SLACK));
    end
    check_power_stays(0, from_index, windows, which);
    check_train_event(fail_before, 0, -1, 0, 0, -1, which);
    check_deskew_codes(0, want, which);
  end
endtask
