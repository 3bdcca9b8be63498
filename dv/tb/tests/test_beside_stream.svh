// Aged requests beside a steady stream of the other kind

// Insert to pick of a line beside requests of the other queue: Q lines of
// each queue ahead of it, with a turnaround between every two, and W_REFI.
// -1 where W_REFI is not defined.
function automatic int beside_line_bound(timing_t t, int age_cap);
  int wait_bound;
  int turnaround;
  wait_bound = charged_wait_bound(t);
  if (wait_bound < 0) return -1;
  turnaround = larger(int'(t.rtw), int'(t.wl) + 2 + int'(t.wtrl));
  return age_cap + ceil_div(2 * QUEUE_DEPTH * (int'(t.ccdl) + turnaround), 3) + wait_bound;
endfunction

// AR handshake to the last beat of a one-line read
function automatic int beside_read_bound(timing_t t, int age_cap);
  int line_bound;
  line_bound = beside_line_bound(t, age_cap);
  if (line_bound < 0) return -1;
  return line_bound + ceil_div(2 * int'(t.ccdl), 3) + latency_limit(int'(t.rl));
endfunction

// First column or row command of a kind to a bank and row of a PC at or
// after a cycle, in cycles, or -1. The row of a RD or WR is the one its bank
// last opened.
function automatic longint beside_first(int port, cmd_kind_e kind, int bank, int row,
                                        longint from_cycle);
  cmd_decoder decoder;
  int open_row;
  decoder  = decoders[port/2];
  open_row = -1;
  foreach (decoder.log[k]) begin
    cmd_entry_t e;
    e = decoder.log[k];
    if (e.pc != port % 2) continue;
    if (e.kind inside {DEC_PREAB, DEC_REFAB, DEC_RFMAB, DEC_PDE, DEC_SRE}) open_row = -1;
    if (int'(e.bank) != bank) continue;
    if (e.kind == DEC_ACT) open_row = int'(e.row);
    if (e.kind == DEC_PREPB) open_row = -1;
    if (e.kind == kind && e.half >= from_cycle * HALVES_PER_CYCLE &&
        (kind == DEC_ACT ? int'(e.row) : open_row) == row)
      return e.half / HALVES_PER_CYCLE;
    if (e.kind inside {DEC_RD, DEC_WR} && e.auto_pre) open_row = -1;
  end
  return -1;
endfunction

// The standard set at reset values in REFpb mode, with every master
// presenting a burst in every cycle and taking every response
task automatic beside_bring_up();
  sched_kind = "beside";
  sched_timing = standard_timing();
  sched_refresh = refresh_value(1, 4, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_bring_up();
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
endtask

// Distinct random rows, none of them in the list to avoid
function automatic void beside_rows(int count, int avoid[$], ref int rows[$]);
  while (rows.size() < count) begin
    int row;
    row = $urandom_range(32767);
    if (!(row inside {rows, avoid})) rows.push_back(row);
  end
endfunction

// One port writes a 64 B line in every cycle it takes one, and one or more
// 64 B reads follow from +READ_AT cycles on, +READ_GAP apart. Each read must
// end within the line bound beside the other queue, its second burst and
// the port latency, from its AR to its last beat. The stream stops once every read has ended or passed that
// bound, or after +CYCLES.
//
// The writes go to random column pairs of one random row in each of banks
// 8, 10 and 15, which stay open, or with +SPREAD to random rows of every
// bank but the reads'. The reads go to +READ_BANK, which no write touches,
// from row +READ_ROW on. +KIND=conflict reads those rows of bank 15 instead,
// or with +SPREAD of +READ_BANK, which the writes then share, and
// +KIND=banks reads row +READ_ROW of the banks from +READ_BANK on.
task automatic test_read_beside_writes();
  int port;
  int read_bank;
  int read_row;
  int read_at;
  int read_count;
  int read_gap;
  int run_cycles;
  bit spread;
  string read_kind;
  int age_cap;
  int bound;
  int write_banks[$];
  int write_rows[$];
  int read_banks[$];
  int read_rows[$];
  axi_burst reads[$];
  int writes_before[$];
  int writes_after[$];
  longint stream_start;
  longint stream_end;
  int writes_at_start;
  int next_id;
  timing_t t;

  port = 1;
  read_bank = 1;
  read_row = 14987;
  read_at = 932;
  read_count = 1;
  read_gap = 150;
  run_cycles = 4000;
  void'($value$plusargs("PORT=%d", port));
  void'($value$plusargs("READ_BANK=%d", read_bank));
  void'($value$plusargs("READ_ROW=%d", read_row));
  void'($value$plusargs("READ_AT=%d", read_at));
  void'($value$plusargs("READS=%d", read_count));
  void'($value$plusargs("READ_GAP=%d", read_gap));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  spread = $test$plusargs("SPREAD");
  read_kind = "closed";
  void'($value$plusargs("KIND=%s", read_kind));
  if (port >= NUM_PORTS) $fatal(1, "port %0d is not in this build", port);

  beside_bring_up();
  t = channel_timing[port/2];
  age_cap = int'(sched_sched0[7:0]);
  bound = beside_read_bound(t, age_cap);
  if (bound < 0) tb_fail("the specification states no wait bound for this set");

  // Reads
  for (int k = 0; k < read_count; k++) begin
    case (read_kind)
      "conflict": read_banks.push_back(spread ? read_bank : 15);
      "banks": read_banks.push_back((read_bank + k) % build_banks());
      default: read_banks.push_back(read_bank);
    endcase
    read_rows.push_back((read_kind == "banks") ? read_row : read_row + k);
  end

  // Write banks and rows
  if (spread) begin
    for (int b = 0; b < build_banks(); b++)
    if (read_kind == "conflict" || !(b inside {read_banks})) write_banks.push_back(b);
  end else begin
    write_banks = '{8, 10, 15};
    beside_rows(3, read_rows, write_rows);
  end
  $display(
      "tb_hbmc: port %0d writes to %s, reads of %0d lines from cycle %0d, bound %0d cycles (W_REFI %0d)",
      port, spread ? "random rows of every bank but the reads' rows" : $sformatf
      ("banks 8, 10 and 15 rows %0d, %0d and %0d", write_rows[0], write_rows[1], write_rows[2]),
      read_count, read_at, bound, charged_wait_bound(t));

  // Stream
  stream_start = cycle;
  writes_at_start = masters[port].writes_done;
  next_id = 0;
  for (int n = 0; n < run_cycles; n++) begin
    bit all_done;
    while (masters[port].aw_q.size() < 2) begin
      int index;
      int row;
      int col_pair;
      index = $urandom_range(write_banks.size() - 1);
      do begin
        row = spread ? $urandom_range(32767) : write_rows[index];
      end while (write_banks[index] inside {read_banks} && row inside {read_rows});
      col_pair = $urandom_range(15);
      void'(write_line(port, dram_addr(port, write_banks[index], row, col_pair), next_id % 16));
      next_id++;
    end
    if (reads.size() < read_count && n == read_at + reads.size() * read_gap) begin
      int k;
      k = reads.size();
      reads.push_back(read_line(port, dram_addr(port, read_banks[k], read_rows[k], 0), k % 16));
      writes_before.push_back(-1);
      writes_after.push_back(-1);
    end
    @(posedge clk);
    foreach (reads[k]) begin
      if (writes_before[k] < 0 && reads[k].t_addr >= 0)
        writes_before[k] = masters[port].writes_done;
      if (writes_after[k] < 0 && reads[k].done) writes_after[k] = masters[port].writes_done;
    end
    all_done = reads.size() == read_count;
    foreach (reads[k])
    if (!reads[k].done && !(reads[k].t_addr >= 0 && cycle > reads[k].t_addr + bound)) all_done = 0;
    if (all_done) break;
  end
  stream_end = cycle;
  foreach (reads[k]) begin
    wait_burst(reads[k], 40_000);
    if (writes_after[k] < 0) writes_after[k] = masters[port].writes_done;
  end
  $display("tb_hbmc: stream of %0d cycles, %0d writes answered", stream_end - stream_start,
           masters[port].writes_done - writes_at_start);

  // Each read's wait
  foreach (reads[k]) begin
    longint act_at;
    longint rd_at;
    int waited;
    if (!reads[k].done) continue;
    waited = int'(reads[k].t_done - reads[k].t_addr);
    act_at = beside_first(port, DEC_ACT, read_banks[k], read_rows[k], reads[k].t_addr);
    rd_at  = beside_first(port, DEC_RD, read_banks[k], read_rows[k], reads[k].t_addr);
    $display(
        "tb_hbmc: read %0d of bank %0d row %0d: AR at cycle %0d, ACT at %0d, first RD at %0d, last beat %0d cycles after AR%s with %0d writes answered meanwhile, bound %0d",
        k, read_banks[k], read_rows[k], reads[k].t_addr, act_at, rd_at, waited,
        (reads[k].t_done <= stream_end) ? " while the writes ran" : " after the writes stopped",
        writes_after[k] - writes_before[k], bound);
    if (waited > bound)
      tb_fail($sformatf(
              "%s (bank %0d row %0d) waited %0d cycles from its AR at cycle %0d to its last beat, bound %0d",
              reads[k].describe(),
              read_banks[k],
              read_rows[k],
              waited,
              reads[k].t_addr,
              bound
              ));
  end
endtask

// The converse: one port reads a 64 B line in every cycle it takes one, to
// random column pairs of one random row in each of banks 8, 10 and 15. In cycle
// +WRITE_AT one 64 B write goes to +WRITE_BANK row +WRITE_ROW, and its
// first WR must reach the frame within the line bound beside the other
// queue, plus 4 cycles for the insert and for G to the frame. The stream
// stops once that WR is seen or the bound has passed, or after +CYCLES, and
// the line is read back. Row hits of three banks are served faster than the reset AGE_CAP, so a
// run that wants them aged sets +AGE_CAP lower.
task automatic test_write_beside_reads();
  int port;
  int write_bank;
  int write_row;
  int write_at;
  int run_cycles;
  int age_cap;
  int bound;
  int read_banks[$];
  int read_rows[$];
  axi_burst write;
  longint wr_at;
  longint act_at;
  longint stream_start;
  int reads_at_start;
  int next_id;
  int waited;
  timing_t t;

  port = 1;
  write_bank = 1;
  write_row = 14987;
  write_at = 932;
  run_cycles = 4000;
  void'($value$plusargs("PORT=%d", port));
  void'($value$plusargs("WRITE_BANK=%d", write_bank));
  void'($value$plusargs("WRITE_ROW=%d", write_row));
  void'($value$plusargs("WRITE_AT=%d", write_at));
  void'($value$plusargs("CYCLES=%d", run_cycles));
  if (port >= NUM_PORTS) $fatal(1, "port %0d is not in this build", port);

  beside_bring_up();
  t = channel_timing[port/2];
  age_cap = int'(sched_sched0[7:0]);
  bound = beside_line_bound(t, age_cap);
  if (bound < 0) tb_fail("the specification states no wait bound for this set");
  bound += AGED_OLDEST_FIXED;
  read_banks = '{8, 10, 15};
  beside_rows(3, '{write_row}, read_rows);
  $display(
      "tb_hbmc: port %0d reads banks 8, 10 and 15 rows %0d, %0d and %0d, AGE_CAP %0d, one write of bank %0d row %0d at cycle %0d, bound %0d cycles (W_REFI %0d)",
      port, read_rows[0], read_rows[1], read_rows[2], age_cap, write_bank, write_row, write_at,
      bound, charged_wait_bound(t));

  // Stream
  stream_start = cycle;
  reads_at_start = masters[port].reads_done;
  next_id = 0;
  write = null;
  wr_at = -1;
  for (int n = 0; n < run_cycles && wr_at < 0; n++) begin
    if (write != null && write.t_first_data >= 0 && cycle > write.t_first_data + bound) break;
    while (masters[port].ar_q.size() < 2) begin
      int index;
      index = $urandom_range(read_banks.size() - 1);
      void'(read_line(
          port,
          dram_addr(
              port, read_banks[index], read_rows[index], $urandom_range(15)
          ),
          next_id % 16
      ));
      next_id++;
    end
    if (n == write_at) write = write_line(port, dram_addr(port, write_bank, write_row, 0), 0);
    @(posedge clk);
    if (write != null && write.t_first_data >= 0 && n % 8 == 0)
      wr_at = beside_first(port, DEC_WR, write_bank, write_row, write.t_first_data);
  end
  if (write == null) begin
    tb_fail($sformatf("the stream ended before cycle %0d of the write", write_at));
    return;
  end
  $display("tb_hbmc: stream of %0d cycles, %0d reads answered", cycle - stream_start,
           masters[port].reads_done - reads_at_start);
  wait_idle(40_000, "reads after the stream");
  if (wr_at < 0) wr_at = beside_first(port, DEC_WR, write_bank, write_row, write.t_first_data);
  act_at = beside_first(port, DEC_ACT, write_bank, write_row, write.t_first_data);
  if (wr_at < 0) begin
    tb_fail($sformatf(
            "%s: no WR of bank %0d row %0d on the frame", write.describe(), write_bank, write_row));
  end else begin
    waited = int'(wr_at - write.t_first_data);
    $display(
        "tb_hbmc: write of bank %0d row %0d: W at cycle %0d, ACT at %0d, first WR %0d cycles after W, bound %0d",
        write_bank, write_row, write.t_first_data, act_at, waited, bound);
    if (waited > bound)
      tb_fail($sformatf(
              "%s (bank %0d row %0d) waited %0d cycles from its W at cycle %0d to its first WR, bound %0d",
              write.describe(),
              write_bank,
              write_row,
              waited,
              write.t_first_data,
              bound
              ));
  end

  // Written line back
  do_burst(make_burst(port, 0, 1, dram_addr(port, write_bank, write_row, 0), 0));
endtask
