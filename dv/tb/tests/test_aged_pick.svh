// Waits of aged requests under an even column cadence

// One line request of a port, matched to its column commands on the frame
class aged_line;
  axi_burst burst;
  bit is_write;
  int bank;
  int row;
  int col_pair;
  longint start;
  longint first_column;
  bit [1:0] halves_seen;
  longint passes[$];
  bit exempt;
endclass

// Lines waiting for their column commands, per port, in insertion order
aged_line aged_reads[NUM_PORTS][$];
aged_line aged_writes[NUM_PORTS][$];
aged_line aged_served[NUM_PORTS][$];
int aged_open_row[NUM_CHANNELS][2][64];
int aged_log_index[NUM_CHANNELS];
int aged_unmatched;

// Per port and cycle from the start of the traffic, whether a read or a
// write may be in the queue (from its handshake to its first column
// command), and the refresh commands of each PC
bit aged_read_busy[NUM_PORTS][$];
bit aged_write_busy[NUM_PORTS][$];
longint aged_refresh_at[NUM_PORTS][$];
longint aged_origin;

// The oldest aged wait is taken from the AR or W handshake, up to two
// cycles ahead of the insert, to the column command, which reaches the frame
// two cycles after G
localparam int AGED_OLDEST_FIXED = 4;

// The first timing set of the case: RL 63, tRCDRD 48, tCCDS = tCCDL = 6 CK
function automatic timing_t aged_timing_even();
  timing_t t;
  t = standard_timing();
  t.rl = 63;
  t.wl = 29;
  t.ras_h = 4;
  t.rp_h = 12;
  t.rtp_h = 31;
  t.wr_h = 10;
  t.rc = 6;
  t.rcdrd = 48;
  t.rcdwr = 15;
  t.rrd = 8;
  t.faw = 5;
  t.ccds = 6;
  t.ccdl = 6;
  t.ccdr = 3;
  t.wtrs = 1;
  t.wtrl = 20;
  t.rtw = 57;
  t.rrefd = 2;
  t.rfcab = 1000;
  t.rfcpb = 83;
  t.xs = 1010;
  t.refi = 7089;
  t.ap_rtp = 16;
  t.ap_wr = 5;
  t.ap_ras = 2;
  return t;
endfunction

// The second set: the standard one with tCCDS 6 CK and tCCDL 11 CK
function automatic timing_t aged_timing_long_ccd();
  timing_t t;
  t = standard_timing();
  t.ccds = 6;
  t.ccdl = 11;
  return t;
endfunction

// Insert to pick of a line: the age cap, a queue of older row hits in one
// bank group, and W_REFI. -1 where W_REFI is not defined.
function automatic int aged_line_bound(timing_t t, int age_cap);
  int wait_bound;
  wait_bound = charged_wait_bound(t);
  if (wait_bound < 0) return -1;
  return age_cap + ceil_div(2 * int'(t.ccdl) * QUEUE_DEPTH, 3) + wait_bound;
endfunction

function automatic void aged_reset_tracking();
  foreach (aged_reads[p]) begin
    aged_reads[p].delete();
    aged_writes[p].delete();
    aged_served[p].delete();
    aged_read_busy[p].delete();
    aged_write_busy[p].delete();
    aged_refresh_at[p].delete();
  end
  aged_origin = cycle;
  foreach (aged_open_row[c, pc, b]) aged_open_row[c][pc][b] = -1;
  foreach (aged_log_index[c]) aged_log_index[c] = decoders[c].log.size();
  aged_unmatched = 0;
endfunction

function automatic aged_line aged_track(axi_burst b, int bank, int row, int col_pair);
  aged_line line;
  line = new();
  line.burst = b;
  line.is_write = b.is_write;
  line.bank = bank;
  line.row = row;
  line.col_pair = col_pair;
  line.start = -1;
  line.first_column = -1;
  return line;
endfunction

// A younger line of the same row served ahead of a waiting line is noted
// in the waiting line, for the order check
function automatic void aged_note_pass(int port, aged_line taken);
  aged_line queued[$];
  queued = taken.is_write ? aged_writes[port] : aged_reads[port];
  foreach (queued[k]) begin
    aged_line older;
    older = queued[k];
    if (older == taken || older.start < 0 || older.start >= taken.start) continue;
    if (older.bank != taken.bank || older.row != taken.row || older.halves_seen != 0) continue;
    older.passes.push_back(taken.first_column);
  end
endfunction

// Reads the new commands of every channel: rows from ACT and PRE, and each
// RD or WR given to the oldest waiting line of its burst
function automatic void aged_follow_frame();
  foreach (decoders[c]) begin
    for (; aged_log_index[c] < decoders[c].log.size(); aged_log_index[c]++) begin
      cmd_entry_t e;
      int port;
      int row;
      longint at;
      bit found;
      e = decoders[c].log[aged_log_index[c]];
      port = 2 * c + e.pc;
      at = e.half / HALVES_PER_CYCLE;
      case (e.kind)
        DEC_ACT: aged_open_row[c][e.pc][e.bank] = int'(e.row);
        DEC_PREPB: aged_open_row[c][e.pc][e.bank] = -1;
        DEC_PREAB, DEC_SRE, DEC_PDE:
          foreach (aged_open_row[c][e.pc][b]) aged_open_row[c][e.pc][b] = -1;
        DEC_REFAB, DEC_RFMAB: begin
          foreach (aged_open_row[c][e.pc][b]) aged_open_row[c][e.pc][b] = -1;
          aged_refresh_at[port].push_back(at);
        end
        DEC_REFPB, DEC_RFMPB: aged_refresh_at[port].push_back(at);
        DEC_RD, DEC_WR: begin
          row = aged_open_row[c][e.pc][e.bank];
          found = 0;
          if (e.kind == DEC_RD) begin
            foreach (aged_reads[port][k]) begin
              aged_line line;
              line = aged_reads[port][k];
              if (line.start < 0 || line.bank != int'(e.bank) || line.row != row ||
                  line.col_pair != int'(e.col) / 2 || line.halves_seen[e.col%2])
                continue;
              line.halves_seen[e.col%2] = 1;
              if (line.first_column < 0) begin
                line.first_column = at;
                aged_note_pass(port, line);
              end
              found = 1;
              break;
            end
          end else begin
            // Writes merged into one entry share its WR. A write whose W came
            // at least five cycles before the WR may have merged into it.
            foreach (aged_writes[port][k]) begin
              aged_line line;
              line = aged_writes[port][k];
              if (line.start < 0 || line.start > at - 5 || line.bank != int'(e.bank) ||
                  line.row != row || line.col_pair != int'(e.col) / 2)
                continue;
              line.halves_seen[e.col%2] = 1;
              if (line.first_column < 0) begin
                line.first_column = at;
                aged_note_pass(port, line);
              end
              found = 1;
            end
          end
          if (!found && e.kind == DEC_RD) aged_unmatched++;
          if (e.auto_pre) aged_open_row[c][e.pc][e.bank] = -1;
        end
        default: ;
      endcase
    end
  end

  // Lines with both bursts on the frame are done
  foreach (aged_reads[p]) begin
    bit reads_busy;
    bit writes_busy;
    reads_busy = 0;
    writes_busy = 0;
    foreach (aged_reads[p][k])
      if (aged_reads[p][k].start >= 0 && aged_reads[p][k].first_column < 0) reads_busy = 1;
    foreach (aged_writes[p][k])
      if (aged_writes[p][k].start >= 0 && aged_writes[p][k].first_column < 0) writes_busy = 1;
    aged_read_busy[p].push_back(reads_busy);
    aged_write_busy[p].push_back(writes_busy);
    for (int k = aged_reads[p].size() - 1; k >= 0; k--)
      if (aged_reads[p][k].halves_seen == 2'b11) begin
        aged_served[p].push_back(aged_reads[p][k]);
        aged_reads[p].delete(k);
      end
    for (int k = aged_writes[p].size() - 1; k >= 0; k--)
      if (aged_writes[p][k].halves_seen == 2'b11) begin
        aged_served[p].push_back(aged_writes[p][k]);
        aged_writes[p].delete(k);
      end
  end
endfunction

// Start of each line's wait: the AR handshake of a read, the W handshake of
// a write
function automatic void aged_note_starts();
  foreach (aged_reads[p])
    foreach (aged_reads[p][k])
      if (aged_reads[p][k].start < 0 && aged_reads[p][k].burst.t_addr >= 0)
        aged_reads[p][k].start = aged_reads[p][k].burst.t_addr;
  foreach (aged_writes[p])
    foreach (aged_writes[p][k])
      if (aged_writes[p][k].start < 0 && aged_writes[p][k].burst.t_first_data >= 0 &&
          aged_writes[p][k].burst.t_addr >= 0)
        aged_writes[p][k].start = aged_writes[p][k].burst.t_first_data;
endfunction

// Lines of a port that the queue may still hold, from their handshake to
// their column commands
function automatic int aged_waiting(int port, bit is_write);
  return is_write ? aged_writes[port].size() : aged_reads[port].size();
endfunction

function automatic bit aged_any_waiting();
  foreach (aged_reads[p]) if (aged_reads[p].size() + aged_writes[p].size() != 0) return 1'b1;
  return 1'b0;
endfunction

function automatic aged_line aged_make(int port, bit is_write, int banks[$], int rows[$]);
  axi_burst b;
  aged_line line;
  int bank;
  int row;
  int col_pair;
  bank = banks[$urandom_range(banks.size() - 1)];
  row = rows[$urandom_range(rows.size() - 1)];
  col_pair = $urandom_range((1 << COL_PAIR_BITS) - 1);
  b = make_burst(port, is_write, AXI_ID_BITS'($urandom_range(15)),
                 dram_addr(port, bank, row, col_pair), 0);
  line = aged_track(b, bank, row, col_pair);
  masters[port].submit(b);
  if (is_write) aged_writes[port].push_back(line);
  else aged_reads[port].push_back(line);
  return line;
endfunction

// Commands to the bank of a stalled line since its wait began
function automatic void aged_print_bank(aged_line line);
  int c;
  int pc;
  c = line.burst.port / 2;
  pc = line.burst.port % 2;
  foreach (decoders[c].log[k]) begin
    cmd_entry_t e;
    e = decoders[c].log[k];
    if (e.pc != pc || e.half < HALVES_PER_CYCLE * line.start) continue;
    if (e.kind inside {DEC_RD, DEC_WR, DEC_ACT, DEC_PREPB} && int'(e.bank) != line.bank) continue;
    $display("tb_hbmc:   cycle %0d T%0d%s %s PC%0d bank %0d row %0d col %0d ap %0d",
             e.half / HALVES_PER_CYCLE, e.half / 2, (e.half % 2) ? ".5" : "", e.kind.name(),
             e.pc, e.bank, e.row, e.col, e.auto_pre);
  end
endfunction

// The wait of each line of one queue from the cycle it became the oldest
// aged one to its first column command, counted while the other queue is
// empty, against W, or W_REFI where the PC refreshed in the wait or in the
// tRFCab before it. A line of its own row served in that time passed it.
// Lines are taken in insertion order, and a line becomes the oldest aged
// once it is past the age cap and every older line has been served.
function automatic void aged_check_oldest(int port, bit is_write, timing_t t, int age_cap,
                                          ref int worst, ref int most_passes, ref int over);
  aged_line lines[$];
  longint older_served;
  lines = aged_served[port].find(x) with (x.is_write == is_write);
  lines.sort(x) with (x.start);
  older_served = -1;
  foreach (lines[k]) begin
    aged_line line;
    longint since;
    int counted;
    int bound;
    int passes;
    bit refreshed;
    line = lines[k];
    since = line.start + age_cap;
    if (older_served > since) since = older_served;
    if (line.first_column > older_served) older_served = line.first_column;
    if (line.exempt) continue;
    counted = 0;
    for (longint c = since; c < line.first_column; c++) begin
      int index;
      index = int'(c - aged_origin);
      if (index < 0 || index >= aged_read_busy[port].size()) continue;
      if (!(is_write ? aged_read_busy[port][index] : aged_write_busy[port][index])) counted++;
    end
    refreshed = 0;
    foreach (aged_refresh_at[port][r])
      if (aged_refresh_at[port][r] >= since - ceil_div(int'(t.rfcab), 3) &&
          aged_refresh_at[port][r] <= line.first_column)
        refreshed = 1;
    bound = (refreshed ? charged_wait_bound(t) : aged_wait_bound(t)) + AGED_OLDEST_FIXED;
    passes = 0;
    foreach (line.passes[n]) if (line.passes[n] > since) passes++;
    if (counted > worst) worst = counted;
    if (passes > most_passes) most_passes = passes;
    if (counted > bound) begin
      over++;
      if (over <= 5)
        tb_fail($sformatf("%s (bank %0d row %0d), %s at cycle %0d: the oldest aged %s from cycle %0d, first %s at cycle %0d, %0d cycles counted, bound %0d (%s), passed by %0d younger lines of its row",
                          line.burst.describe(), line.bank, line.row, is_write ? "W" : "AR",
                          line.start, is_write ? "write" : "read", since, is_write ? "WR" : "RD",
                          line.first_column, counted, bound, refreshed ? "W_REFI" : "W", passes));
    end
  end
endfunction

// Random single-line reads and writes on 3 rows of 3 banks per port (+BANKS
// and +ROWS). With one row of one bank every line takes 4 cycles at
// tCCDL 6 CK, so the window takes its picks at an even cadence. Reads
// are kept below the queue depth from their AR to their last RD, so the read
// queue stays nearly full but never refuses an insert, and the writes below
// their own limit. +KIND=read or +KIND=write sends one kind alone, so that
// the other queue is empty. +SET=even is the first set of the case from
// reset, +SET=long_ccd starts on the standard set and is updated to tCCDS
// 6 CK and tCCDL 11 CK in the traffic. +REFI, +URGENT, +CYCLES, +READS and
// +WRITES set the rest.
task automatic test_aged_pick();
  string set_name;
  string kind;
  timing_t t;
  int refi;
  int urgent;
  int run_cycles;
  int read_limit;
  int write_limit;
  int write_pct;
  int age_cap;
  int line_bound;
  int read_bound;
  int worst_read;
  int worst_write;
  int worst_passes;
  int worst_oldest_read;
  int worst_oldest_write;
  int over;
  int update_at;
  bit updating;
  longint update_end;
  longint traffic_start;
  aged_line stalled;
  int bank_count;
  int row_count;
  int banks[NUM_PORTS][$];
  int rows[NUM_PORTS][$];

  set_name = "even";
  kind = "mixed";
  refi = -1;
  urgent = 5;
  run_cycles = 20_000;
  read_limit = QUEUE_DEPTH - 2;
  write_limit = QUEUE_DEPTH - 2;
  write_pct = 40;
  bank_count = 3;
  row_count = 3;
  void'($value$plusargs("BANKS=%d", bank_count));
  void'($value$plusargs("ROWS=%d", row_count));
  void'($value$plusargs("SET=%s", set_name));
  void'($value$plusargs("KIND=%s", kind));
  void'($value$plusargs("REFI=%d", refi));
  void'($value$plusargs("URGENT=%d", urgent));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  void'($value$plusargs("READS=%d", read_limit));
  void'($value$plusargs("WRITES=%d", write_limit));
  void'($value$plusargs("WRITE_PCT=%d", write_pct));
  if (kind == "read") write_pct = 0;
  if (kind == "write") write_pct = 100;

  // The design's own checkers can be switched off, to show that this test
  // fails on its own
  if ($test$plusargs("CHECKERS_OFF")) $assertoff(0, u_dut);

  sched_kind = "aged";
  sched_timing = (set_name == "long_ccd") ? standard_timing() : aged_timing_even();
  if (refi > 0) sched_timing.refi = REFI_BITS'(refi);
  sched_refresh = refresh_value(0, urgent, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_bring_up();
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  age_cap = int'(sched_sched0[7:0]);
  foreach (masters[p]) begin
    while (banks[p].size() < bank_count) begin
      int bank;
      bank = $urandom_range(build_banks() - 1);
      if (!(bank inside {banks[p]})) banks[p].push_back(bank);
    end
    while (rows[p].size() < row_count) begin
      int row;
      row = $urandom_range(32767);
      if (!(row inside {rows[p]})) rows[p].push_back(row);
    end
  end

  update_at = (set_name == "long_ccd") ? run_cycles / 4 : -1;
  updating = 0;
  update_end = -1;
  t = channel_timing[0];
  aged_reset_tracking();
  traffic_start = cycle;
  stalled = null;
  worst_read = 0;
  worst_write = 0;
  worst_passes = 0;
  worst_oldest_read = 0;
  worst_oldest_write = 0;
  over = 0;

  fork
    // The update of the long_ccd set, with the traffic running
    if (update_at > 0) begin
      timing_t next;
      repeat (update_at) @(posedge clk);
      next = aged_timing_long_ccd();
      if (refi > 0) next.refi = REFI_BITS'(refi);
      updating = 1;
      write_timing_set(next);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        write_mr_shadows(c, next, 8'h00);
        channels[c].set_timing(looser_timing(channel_timing[c], next));
        apb.write(REG_UPDATE, 32'(1) << c);
        wait_busy_done(32'(1) << (STATUS_UPDATE_BUSY_SHIFT + c), 50_000, "update");
        hand_over_timing(c, next);
      end
      updating = 0;
      update_end = cycle;
    end

    // Traffic and the live check
    for (int n = 0; (n < run_cycles || any_port_busy() || aged_any_waiting()) && stalled == null;
         n++) begin
      @(posedge clk);
      aged_note_starts();
      aged_follow_frame();
      if (!updating) t = channel_timing[0];
      line_bound = aged_line_bound(t, age_cap);
      read_bound = read_burst_bound(t, age_cap, 1);

      foreach (masters[p]) begin
        bit is_write;
        if (n >= run_cycles) continue;
        is_write = $urandom_range(99) < write_pct;
        if (is_write && aged_waiting(p, 1) < write_limit) void'(aged_make(p, 1, banks[p], rows[p]));
        if (!is_write &&
            masters[p].rd_open.size() + masters[p].ar_q.size() + (masters[p].cur_ar != null) <
            read_limit)
          void'(aged_make(p, 0, banks[p], rows[p]));
      end

      // A line that waits through an update is not bound, because the
      // channel is quiesced. In a run of reads alone a read over the line
      // bound stops the run.
      foreach (aged_reads[p]) begin
        foreach (aged_reads[p][k]) begin
          aged_line line;
          line = aged_reads[p][k];
          if (updating || (update_end >= 0 && line.start >= 0 && line.start < update_end))
            line.exempt = 1;
          if (line.exempt || line.start < 0 || read_bound < 0 || kind != "read") continue;
          if (cycle - line.start > read_bound) stalled = line;
        end
        foreach (aged_writes[p][k]) begin
          aged_line line;
          line = aged_writes[p][k];
          if (updating || (update_end >= 0 && line.start >= 0 && line.start < update_end))
            line.exempt = 1;
        end
      end
    end
  join

  // Lines of the set before an update are not checked against the new one
  foreach (aged_served[p])
    foreach (aged_served[p][k])
      if (update_end >= 0 && aged_served[p][k].start < update_end) aged_served[p][k].exempt = 1;
  t = channel_timing[0];
  line_bound = aged_line_bound(t, age_cap);
  read_bound = read_burst_bound(t, age_cap, 1);
  $display("tb_hbmc: %s set, %s traffic, tREFI %0d CK, REFab URGENT %0d, AGE_CAP %0d: W %0d, R %0d, W_REFI %0d, line bound %0d cycles (read AR to last beat %0d)",
           set_name, kind, t.refi, urgent, age_cap, aged_wait_bound(t), charge_wait(t),
           charged_wait_bound(t), line_bound, read_bound);
  if (line_bound < 0) tb_fail("the specification states no wait bound for this set");

  if (stalled != null) begin
    tb_fail($sformatf("cycle %0d: %s (bank %0d row %0d column pair %0d) still waits %0d cycles after its AR at cycle %0d, bound %0d",
                      cycle, stalled.burst.describe(), stalled.bank, stalled.row,
                      stalled.col_pair, cycle - stalled.start,
                      stalled.start, read_bound));
    if (stalled.passes.size() > 0)
      $display("tb_hbmc: %0d younger lines of its row went ahead of it, the last at cycle %0d",
               stalled.passes.size(), stalled.passes[$]);
    aged_print_bank(stalled);
    allow_open_at_end("the run was stopped");
    return;
  end

  // The line bound is stated for reads while the write queue is empty, so
  // only a run of reads alone is held to it. Write lines and mixed queues
  // have no stated bound, and their waits are only printed.
  foreach (aged_served[p]) begin
    foreach (aged_served[p][k]) begin
      aged_line line;
      int waited;
      line = aged_served[p][k];
      if (line.exempt) continue;
      if (line.is_write) begin
        waited = int'(line.first_column - line.start);
        if (waited > worst_write) worst_write = waited;
      end else begin
        waited = int'(line.burst.t_done - line.start);
        if (waited > worst_read) worst_read = waited;
        if (kind == "read" && waited > read_bound) begin
          over++;
          if (over <= 5)
            tb_fail($sformatf("%s: %0d cycles from its AR at cycle %0d to its last beat, bound %0d",
                              line.burst.describe(), waited, line.start, read_bound));
        end
      end
    end
    aged_check_oldest(p, 0, t, age_cap, worst_oldest_read, worst_passes, over);
    aged_check_oldest(p, 1, t, age_cap, worst_oldest_write, worst_passes, over);
  end
  if (aged_unmatched != 0)
    tb_fail($sformatf("%0d RD matched no waiting read", aged_unmatched));
  foreach (aged_reads[p])
    if (aged_reads[p].size() + aged_writes[p].size() != 0)
      tb_fail($sformatf("port %0d: %0d reads and %0d writes never reached the frame", p,
                        aged_reads[p].size(), aged_writes[p].size()));
  $display("tb_hbmc: worst read %0d cycles from AR to the last beat, worst write %0d cycles from W to the first WR",
           worst_read, worst_write);
  $display("tb_hbmc: worst oldest aged wait %0d cycles (read) and %0d (write), %0d over a bound, at most %0d younger lines of its row served while a line was the oldest aged",
           worst_oldest_read, worst_oldest_write, over, worst_passes);
  print_row_bus("aged pick", traffic_start, cycle);
endtask
