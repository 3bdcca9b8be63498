// Host requests to bank 0 beside deskew windows

// Reads of bank 0 in flight, and the first one found over its bound
int bank0_worst;
int bank0_reads_done;
bit bank0_running;
axi_burst bank0_stalled;
longint bank0_stalled_limit;
longint bank0_stalled_at;

function automatic int bank0_row(int reserved, int other = -1);
  int row;
  do row = $urandom_range(32767); while (row == reserved || row == other);
  return row;
endfunction

// Bank 0 opened again after a window's PREpb, ceil((tRP + tRCD) / 3)
function automatic int bank0_reopen(timing_t t);
  return ceil_div(int'(t.rp_h) + 2 * larger(int'(t.rcdrd), int'(t.rcdwr)), 6);
endfunction

// Host ACTs to bank 0 (SID 0, BA 0) of a PC from a log index
function automatic int bank0_host_acts(int channel, int pc, int reserved, int from_index);
  int count;
  count = 0;
  for (int k = from_index; k < decoders[channel].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[channel].log[k];
    if (e.kind == DEC_ACT && e.pc == pc && e.bank == 0 && int'(e.row) != reserved) count++;
  end
  return count;
endfunction

// Single-line reads of bank 0 on one port and ID, one after the other. Each
// must have its last beat within the bound of its AR handshake.
task automatic bank0_read_thread(int port, int id, int reserved, int bound);
  while (bank0_running && bank0_stalled == null) begin
    axi_burst b;
    longint   sent;
    b = read_line(port, dram_addr(port, 0, bank0_row(reserved), $urandom_range(15)), id);
    sent = cycle;
    while (!b.done && bank0_stalled == null &&
           (b.t_addr < 0 || cycle - b.t_addr <= bound) && cycle - sent <= bound + 100)
    @(posedge clk);
    if (!b.done) begin
      if (bank0_stalled == null) begin
        bank0_stalled = b;
        bank0_stalled_limit = bound;
        bank0_stalled_at = cycle;
      end
      break;
    end
    bank0_reads_done++;
    if (b.t_done - b.t_addr > bank0_worst) bank0_worst = int'(b.t_done - b.t_addr);
    if (b.t_done - b.t_addr > bound) begin
      bank0_stalled = b;
      bank0_stalled_limit = bound;
      bank0_stalled_at = cycle;
    end
  end
endtask

// One sweep of a port, polled in TRAIN_STATUS from its request, or from
// its first busy reading where it starts after DESKEW_INTERVAL. The poll
// can miss an interval shorter than about 8 cycles, which then joins two
// sweeps into one reading. Every window
// may take DESKEW_LENGTH, and the next one starts at most the larger of
// DESKEW_GAP and turn cycles after its release.
task automatic bank0_timed_sweep(int port, deskew_sweep_t sweep, group_eye_t eyes[DESKEW_GROUPS],
                                 int length, int gap, int turn, bit request, string what);
  int write_code[DESKEW_GROUPS];
  int read_code[DESKEW_GROUPS];
  deskew_result_t want;
  bit [31:0] value;
  bit seen;
  longint begin_cycle;
  int limit;
  read_deskew_codes(port, write_code, read_code);
  want = deskew_expected(eyes, write_code, read_code, sweep);
  limit = want.windows * (length + larger(gap, turn));
  begin_cycle = cycle;
  if (request) apb.write(REG_TRAIN_CTRL, 32'(1) << (TRAIN_DESKEW_REQ_SHIFT + port));
  seen = 0;
  forever begin
    apb.read(REG_TRAIN_STATUS, value);
    if (value[TRAIN_DESKEW_BUSY_SHIFT+port]) begin
      if (!seen && !request) begin_cycle = cycle;
      seen = 1;
    end else if (seen) begin
      break;
    end
    if (cycle - begin_cycle > limit || bank0_stalled != null) break;
    repeat (4) @(posedge clk);
  end

  if (bank0_stalled != null) return;
  $display("tb_hbmc: %s: sweep of %0d windows took %0d cycles, limit %0d", what, want.windows,
           cycle - begin_cycle, limit);
  if (!seen) begin
    tb_fail($sformatf("%s: port %0d never showed DESKEW_BUSY", what, port));
  end else if (value[TRAIN_DESKEW_BUSY_SHIFT+port]) begin
    tb_fail($sformatf(
            "%s: port %0d sweep still busy after %0d cycles, limit %0d",
            what,
            port,
            cycle - begin_cycle,
            limit
            ));
  end else begin
    if (value[TRAIN_DESKEW_FAIL_SHIFT+port])
      tb_fail($sformatf("%s: port %0d sweep failed on an eye that passes every code", what, port));
    check_deskew_codes(port, want, what);
  end
endtask

function automatic void bank0_report_stall(int reserved, int from_index, string what);
  train_window_t windows[$];
  int port;
  port = bank0_stalled.port;
  find_windows(port / 2, port % 2, reserved, from_index, windows);
  tb_fail($sformatf(
          "%s: %s (bank 0) AR at cycle %0d, no last beat by cycle %0d, bound %0d; %0d windows and %0d host ACTs to bank 0 of port %0d since the traffic started",
          what,
          bank0_stalled.describe(),
          bank0_stalled.t_addr,
          bank0_stalled_at,
          bank0_stalled_limit,
          windows.size(),
          bank0_host_acts(
              port / 2, port % 2, reserved, from_index
          ),
          port
          ));
  allow_open_at_end("a read of bank 0 was stopped over its bound");
endfunction

// Port 0 trains on row 6904 of bank 0 with eyes that pass every code, while
// two single-line reads to other rows of bank 0 are in flight at any time.
// Each read must end within the bound on a read burst, one window and the
// reopen of bank 0 after it.
// +GAP and +INTERVAL set DESKEW_GAP and DESKEW_INTERVAL, +PER_BANK the
// refresh mode and +CYCLES the length. Without +SWEEPS the sweep has its
// reset values and repeats. +SWEEPS=n instead runs n sweeps of 51 windows,
// requested one after another or, with an interval, repeating by
// themselves, and each must end within its own limit.
task automatic test_deskew_bank0();
  group_eye_t eyes[DESKEW_GROUPS];
  train_window_t windows[$];
  deskew_sweep_t sweep;
  timing_t t;
  bit [31:0] value;
  int gap;
  int interval;
  int per_bank;
  int sweeps;
  int run_cycles;
  int reserved;
  int length;
  int age_cap;
  int bound;
  int turn;
  int from_index;
  longint start;
  longint longest;
  longint shortest_gap;
  longint longest_span;

  gap = 4;
  interval = 30;
  per_bank = 0;
  sweeps = 0;
  run_cycles = 8000;
  reserved = 6904;
  length = 256;
  void'($value$plusargs("GAP=%d", gap));
  void'($value$plusargs("INTERVAL=%d", interval));
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("SWEEPS=%d", sweeps));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  if ($test$plusargs("CHECKERS_OFF")) $assertoff(0, u_dut);

  train_model_setup();
  reset_dut();
  init_zeroed(-1);
  apb.write(REG_REFRESH, refresh_value(per_bank, 4, 0, 0, 0));
  foreach (eyes[g]) eyes[g] = make_eye(0, 255, 0, 255);
  set_port_eyes(0, eyes);
  enable_train_row(0, reserved);
  if (sweeps > 0) sweep = '{low: 0, high: 96, step: 4, coarse: 16};
  else sweep = '{low: 0, high: 255, step: 1, coarse: 16};
  set_deskew_sweep(sweep, length, gap);
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);

  apb.read(REG_SCHED0, value);
  age_cap = int'(value[7:0]);
  t = channel_timing[0];
  bound = read_burst_bound(t, age_cap, 1) + length + bank0_reopen(t);
  turn = aged_line_bound(t, age_cap) + bank0_reopen(t) + 3;
  $display(
      "tb_hbmc: bank 0 beside deskew windows: DESKEW_GAP %0d, DESKEW_INTERVAL %0d, %s mode, read bound %0d cycles (the read burst bound with W_REFI %0d, one window of %0d and a reopen of %0d), longest gap %0d",
      gap, interval, per_bank ? "REFpb" : "REFab", bound, charged_wait_bound(t), length,
      bank0_reopen(t), larger(gap, turn));
  if (bound < length) tb_fail("the specification states no wait bound for this set");

  from_index = decoders[0].log.size();
  start = cycle;
  bank0_running = 1;
  bank0_stalled = null;
  bank0_worst = 0;
  bank0_reads_done = 0;
  apb.write(REG_DESKEW_INTERVAL, interval);
  if (sweeps == 0) apb.write(REG_TRAIN_CTRL, 32'(1) << TRAIN_DESKEW_REQ_SHIFT);

  fork
    bank0_read_thread(0, 1, reserved, bound);
    bank0_read_thread(0, 2, reserved, bound);
    begin
      if (sweeps == 0) begin
        while (cycle - start < run_cycles && bank0_stalled == null) @(posedge clk);
      end else begin
        for (int s = 0; s < sweeps && bank0_stalled == null; s++)
        bank0_timed_sweep(0, sweep, eyes, length, gap, turn, s == 0 || interval == 0, $sformatf(
                          "sweep %0d", s));
      end
      bank0_running = 0;
    end
  join
  apb.write(REG_DESKEW_INTERVAL, 0);

  if (bank0_stalled != null) begin
    bank0_report_stall(reserved, from_index, "bank 0 beside deskew windows");
    return;
  end

  // The windows themselves stay within their register limits
  find_windows(0, 0, reserved, from_index, windows);
  check_windows(0, windows, length, gap, "bank 0 beside deskew windows", longest, shortest_gap,
                longest_span);
  $display(
      "tb_hbmc: %0d reads of bank 0, worst %0d cycles from AR to the last beat, bound %0d; %0d windows, longest %0d cycles, shortest gap %0d, %0d host ACTs to bank 0",
      bank0_reads_done, bank0_worst, bound, windows.size(), longest, shortest_gap, bank0_host_acts(
      0, 0, reserved, from_index));
  if (windows.size() < 10)
    tb_fail($sformatf("only %0d windows ran beside the reads", windows.size()));
endtask

// Every port streams single-line row hits to bank 0 and starts a 4-line
// read of another row of bank 0 every 300 cycles, in REFpb mode at URGENT 1
// and tREFI 1,500 CK. Every 1,000 cycles DESKEW_GAP is drawn from 4 to 64
// and every port is asked for a sweep, and now and then a channel
// gets an MRS-only update. The sweep has its reset values, so a sweep once
// started runs through the whole test. +CYCLES sets the length.
//
// The read's bound follows the refresh progress rule for a tREFI at or
// below the round limit, one line in every two tREFI, with only the lines
// queued ahead of it counted. Each of those lines may also wait out one
// window and the reopen of bank 0 after it.
task automatic test_deskew_bank0_stream();
  group_eye_t eyes[DESKEW_GROUPS];
  deskew_sweep_t sweep;
  axi_burst conflicts[$];
  int limits[$];
  longint sent[$];
  int stream_row[NUM_PORTS];
  int mr5[NUM_CHANNELS];
  int refi;
  int run_cycles;
  int reserved;
  int length;
  int age_cap;
  int hit_bursts;
  int per_line;
  int worst;
  int worst_limit;
  int updates;
  int alarms;
  int from_index[NUM_CHANNELS];
  longint start;
  bit feeding;

  refi = 1500;
  run_cycles = 6000;
  reserved = 6904;
  length = 256;
  hit_bursts = 4;
  void'($value$plusargs("CYCLES=%d", run_cycles));
  if ($test$plusargs("CHECKERS_OFF")) $assertoff(0, u_dut);

  train_model_setup();
  sched_kind = "starve";
  sched_timing = standard_timing();
  sched_timing.refi = REFI_BITS'(refi);
  sched_refresh = refresh_value(1, 1, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_bring_up();
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  age_cap  = int'(sched_sched0[7:0]);
  per_line = ceil_div(2 * refi, 3) + length + bank0_reopen(sched_timing);

  foreach (eyes[g]) eyes[g] = make_eye(0, 255, 0, 255);
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_port_eyes(p, eyes);
    enable_train_row(p, reserved);
    stream_row[p] = bank0_row(reserved);
    sched_banks[p].delete();
    sched_banks[p].push_back(0);
  end
  foreach (mr5[c]) mr5[c] = 0;
  sweep = '{low: 0, high: 255, step: 1, coarse: 16};
  set_deskew_sweep(sweep, length, 4);
  foreach (from_index[c]) from_index[c] = decoders[c].log.size();
  start   = cycle;
  feeding = 1;
  updates = 0;

  fork
    // Row hits, never more than a few bursts open per port
    while (feeding) begin
      foreach (masters[p])
      if (masters[p].in_flight() < hit_bursts)
        masters[p].submit(sched_burst(
                          p, 0, 0, stream_row[p], $urandom_range(15), $urandom_range(3), 0));
      @(posedge clk);
    end

    // Conflicting reads; the lines ahead of one are the hits and the
    // conflicting lines still open on its port
    begin
      while (cycle - start < run_cycles) begin
        repeat (300) @(posedge clk);
        foreach (masters[p]) begin
          axi_burst b;
          int ahead;
          ahead = hit_bursts;
          foreach (conflicts[k]) if (conflicts[k].port == p && !conflicts[k].done) ahead += 4;
          b = sched_burst(p, 0, 0, bank0_row(reserved, stream_row[p]), $urandom_range(14), 9, 3);
          masters[p].submit(b);
          conflicts.push_back(b);
          limits.push_back(age_cap + (ahead + 4) * per_line + latency_limit(int'(sched_timing.rl)));
          sent.push_back(cycle);
        end
        foreach (conflicts[k])
        if (!conflicts[k].done && bank0_stalled == null && cycle - sent[k] > limits[k] + 100) begin
          bank0_stalled = conflicts[k];
          bank0_stalled_limit = limits[k];
          bank0_stalled_at = cycle;
        end
        if (bank0_stalled != null) break;
      end
      feeding = 0;
    end

    // Sweeps, gaps and MRS-only updates
    while (feeding) begin
      int c;
      repeat (1000) if (feeding) @(posedge clk);
      if (!feeding) break;
      apb.write(REG_DESKEW_GAP, $urandom_range(64, 4));
      apb.write(REG_TRAIN_CTRL, all_ports_mask() << TRAIN_DESKEW_REQ_SHIFT);
      if ($urandom_range(2) == 0) begin
        c = $urandom_range(NUM_CHANNELS - 1);
        mr5[c]++;
        apb.write(reg_mr(c, 5), 32'(mr5[c]));
        apb.write(REG_UPDATE, 32'(1) << c);
        updates++;
      end
    end
  join

  // The conflicting reads still open get their own limits
  while (bank0_stalled == null) begin
    bit open;
    open = 0;
    foreach (conflicts[k]) begin
      if (conflicts[k].done) continue;
      open = 1;
      if (cycle - sent[k] > limits[k] + 100) begin
        bank0_stalled = conflicts[k];
        bank0_stalled_limit = limits[k];
        bank0_stalled_at = cycle;
      end
    end
    if (!open) break;
    @(posedge clk);
  end
  if (bank0_stalled != null) begin
    bank0_report_stall(reserved, from_index[bank0_stalled.port/2], "bank 0 stream");
    return;
  end
  wait_status(all_channels_mask() << STATUS_UPDATE_BUSY_SHIFT, 0, 50_000, "updates");
  wait_idle(40_000, "row hits and conflicting reads");

  worst = 0;
  worst_limit = 0;
  foreach (conflicts[k]) begin
    int waited;
    waited = int'(conflicts[k].t_done - conflicts[k].t_addr);
    if (waited > worst) begin
      worst = waited;
      worst_limit = limits[k];
    end
    if (waited > limits[k])
      tb_fail($sformatf(
              "%s: AR at cycle %0d to last beat %0d cycles, limit %0d",
              conflicts[k].describe(),
              conflicts[k].t_addr,
              waited,
              limits[k]
              ));
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    train_window_t windows[$];
    find_windows(p / 2, p % 2, reserved, from_index[p/2], windows);
    $display("tb_hbmc: port %0d: %0d windows", p, windows.size());
    if (windows.size() == 0) tb_fail($sformatf("port %0d: no deskew window ran", p));
  end
  $display(
      "tb_hbmc: %0d conflicting 4-line reads of bank 0, worst %0d cycles from AR to the last beat (its limit %0d), %0d MRS-only updates",
      conflicts.size(), worst, worst_limit, updates);
  print_row_bus("bank 0 stream", start, cycle);
  err_count(EVT_REFRESH_ALARM, alarms);
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
endtask

// Next log entry of a PC's bank 0 from an index on, of one kind and, for an
// ACT, of the reserved row or any other. Returns the index after it, or -1.
function automatic int bank0_next_command(int channel, int pc, cmd_kind_e kind, int reserved,
                                          int from_index);
  for (int k = from_index; k < decoders[channel].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[channel].log[k];
    if (e.kind == kind && e.pc == pc && e.bank == 0 && (kind != DEC_ACT || int'(e.row) == reserved))
      return k + 1;
  end
  return -1;
endfunction

// Port 0 trains on row 6904 with the reset sweep at DESKEW_GAP 0, the least
// value the register takes. After each window's ACT one read of bank 0 goes
// out a number of cycles later that grows by one per window from 0 to 47,
// so some reads are inserted in the last cycles of a hold and some just
// after its release. Every eighth window an MRS-only update of the channel
// is requested right at its closing PREpb, and a read goes out with it.
// Each read must end within the bound of test_deskew_bank0, with 60 cycles
// added for every update requested during its wait, the command-bus stall
// that an MRS-only update may cause. +GAP, +UPDATE_EVERY and +CYCLES
// change the settings.
task automatic test_deskew_bank0_scan();
  group_eye_t eyes[DESKEW_GROUPS];
  deskew_sweep_t sweep;
  axi_burst reads[$];
  longint updates_at[$];
  timing_t t;
  bit [31:0] value;
  int gap;
  int update_every;
  int run_cycles;
  int reserved;
  int length;
  int age_cap;
  int bound;
  int index;
  int offset;
  int windows;
  int mr5;
  int worst;
  int over;
  longint start;

  gap = 0;
  update_every = 8;
  run_cycles = 8000;
  reserved = 6904;
  length = 256;
  void'($value$plusargs("GAP=%d", gap));
  void'($value$plusargs("UPDATE_EVERY=%d", update_every));
  void'($value$plusargs("CYCLES=%d", run_cycles));

  train_model_setup();
  reset_dut();
  init_zeroed(-1);
  apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  foreach (eyes[g]) eyes[g] = make_eye(0, 255, 0, 255);
  set_port_eyes(0, eyes);
  enable_train_row(0, reserved);
  sweep = '{low: 0, high: 255, step: 1, coarse: 16};
  set_deskew_sweep(sweep, length, gap);
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  apb.read(REG_SCHED0, value);
  age_cap = int'(value[7:0]);
  t = channel_timing[0];
  bound = read_burst_bound(t, age_cap, 1) + length + bank0_reopen(t);

  index = decoders[0].log.size();
  start = cycle;
  offset = 0;
  windows = 0;
  mr5 = 0;
  apb.write(REG_TRAIN_CTRL, 32'(1) << TRAIN_DESKEW_REQ_SHIFT);

  // One read per window, at a growing offset from its ACT
  while (cycle - start < run_cycles) begin
    int next;
    next = bank0_next_command(0, 0, DEC_ACT, reserved, index);
    if (next < 0) begin
      @(posedge clk);
      if (cycle - start > run_cycles / 2 && windows == 0) break;
      continue;
    end
    index = next;
    windows++;
    if (update_every > 0 && windows % update_every == 0) begin
      while (bank0_next_command(0, 0, DEC_PREPB, reserved, index) < 0) @(posedge clk);
      index = bank0_next_command(0, 0, DEC_PREPB, reserved, index);
      mr5++;
      reads.push_back(read_line(
                      0, dram_addr(0, 0, bank0_row(reserved), $urandom_range(15)), windows % 16));
      apb.write(reg_mr(0, 5), 32'(mr5));
      apb.write(REG_UPDATE, 32'(1));
      updates_at.push_back(cycle);
    end else begin
      repeat (offset) @(posedge clk);
      reads.push_back(read_line(
                      0, dram_addr(0, 0, bank0_row(reserved), $urandom_range(15)), windows % 16));
      offset = (offset + 1) % 48;
    end
  end
  apb.write(REG_DESKEW_INTERVAL, 0);
  wait_status(32'(1) << STATUS_UPDATE_BUSY_SHIFT, 0, 50_000, "updates", 0);

  // Each read against its bound, waiting no longer than the largest one
  worst = 0;
  over  = 0;
  foreach (reads[k]) begin
    int limit;
    int waited;
    while (!reads[k].done && (reads[k].t_addr < 0 || cycle - reads[k].t_addr <= bound +
                              60 * updates_at.size()))
    @(posedge clk);
    limit = bound;
    foreach (updates_at[u])
    if (reads[k].t_addr >= 0 && updates_at[u] >= reads[k].t_addr &&
        (!reads[k].done || updates_at[u] <= reads[k].t_done))
      limit += 60;
    waited = reads[k].done ? int'(reads[k].t_done - reads[k].t_addr) : int'(cycle - reads[k].t_addr);
    if (waited > worst) worst = waited;
    if (!reads[k].done || waited > limit) begin
      over++;
      if (over <= 5)
        tb_fail($sformatf(
                "%s (bank 0): AR at cycle %0d, %s %0d cycles later, limit %0d",
                reads[k].describe(),
                reads[k].t_addr,
                reads[k].done ? "last beat" : "still open",
                waited,
                limit
                ));
    end
  end
  if (over > 0) allow_open_at_end("a read of bank 0 was over its bound");
  if (channels[0].mr_value(5) != 8'(mr5))
    tb_fail($sformatf("MR5 of the channel model %0d, want %0d", channels[0].mr_value(5), mr5));
  $display(
      "tb_hbmc: bank 0 scan at DESKEW_GAP %0d: %0d windows, %0d reads, %0d MRS-only updates, worst %0d cycles from AR to the last beat, bound %0d, %0d over",
      gap, windows, reads.size(), updates_at.size(), worst, bound, over);
  if (windows < 40) tb_fail($sformatf("only %0d windows ran beside the reads", windows));
endtask
