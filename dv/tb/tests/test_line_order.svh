// Reads of one line against each other and against racing writes

// A read's column offer can wait untaken while the issue window is full, with
// a second read of its line queued behind it. Each trial first sends four
// reads that fill the window and wait tRCDRD (48 CK): either reads of other
// lines of row R in bank 7, or, once row R of banks 3, 7, 11 and 15 is open,
// reads that miss in four other banks. The reads of the line (bank 7, column
// pair 12 of row R) and a write of it follow 0 to 20 cycles later. With
// WR_HIGH at 1 every write starts a batch, so the write can be picked while
// the reads wait.
function automatic int line_order_row(int trial);
  return 9164 + 2 * trial;
endfunction

task automatic line_order_setup();
  reset_dut();
  init_zeroed(-1);
endtask

task automatic line_order_window_setup();
  timing_t t;
  line_order_setup();
  t = standard_timing();
  t.rcdrd = 48;
  update_channel(0, t, 8'h00);
  apb.write(REG_SCHED1, 32'h0000_0001);
endtask

task automatic line_order_fill(int port, int row, bit same_bank);
  if (same_bank) begin
    for (int pair = 0; pair < 4; pair++)
      void'(read_line(port, dram_addr(port, 7, row, pair), 9 + pair));
  end else begin
    for (int bank = 3; bank < 16; bank += 4)
      void'(read_line(port, dram_addr(port, bank, row, 0), 9));
    wait_idle(10_000, "opening the rows");
    for (int bank = 0; bank < 3; bank++)
      void'(read_line(port, dram_addr(port, bank, row + 1, 0), 10 + bank));
    void'(read_line(port, dram_addr(port, 5, row + 1, 0), 13));
  end
endtask

// ---------------------------------------------------------------------------
// Two reads of one ID over a line, a narrow write racing them

// On port 1: A is an INCR of six 64 B beats and B a WRAP of eight from the
// same address, so that beat 1 of both is the line. The write is an INCR of
// three 32 B beats from byte 0x1d of the line before, so its last beat
// writes the first half of the line. B follows A by 0 to 8 cycles and the
// write follows B by 0 to 8.
task automatic test_line_order_same_id();
  int trial;
  line_order_window_setup();
  trial = 0;
  for (int fill = 0; fill < 12; fill++) begin
    int lead;
    lead = 4 * (fill % 6);
    for (int gap = 0; gap <= 8; gap += 4) begin
      for (int lag = 0; lag <= 8; lag += 4) begin
        bit [AXI_ADDR_BITS-1:0] line;
        line = dram_addr(1, 7, line_order_row(trial), 12);
        line_order_fill(1, line_order_row(trial), fill < 6);
        repeat (lead) @(posedge clk);
        masters[1].submit(make_burst(1, 0, 1, line - LINE_BYTES, 5));
        repeat (gap) @(posedge clk);
        masters[1].submit(make_burst(1, 0, 1, line - LINE_BYTES, 7, 6, AXI_BURST_WRAP));
        repeat (lag) @(posedge clk);
        masters[1].submit(make_burst(1, 1, 0, line - LINE_BYTES + 'h1d, 2, 5));
        wait_idle(10_000, "same-ID reads and a narrow write");
        trial++;
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// Reads of two IDs over a line, a FIXED write racing them

// On port 1: an INCR read of ID 4 of six 64 B beats whose beat 1 is the line,
// 0 to 8 cycles later an INCR read of ID 2 of four beats from the same
// address, and 0 to 8 cycles after that a FIXED write of six 64 B beats to
// the line.
task automatic test_line_order_ids();
  int trial;
  line_order_window_setup();
  trial = 0;
  for (int fill = 0; fill < 12; fill++) begin
    int lead;
    lead = 4 * (fill % 6);
    for (int gap = 0; gap <= 8; gap += 4) begin
      for (int lag = 0; lag <= 8; lag += 4) begin
        bit [AXI_ADDR_BITS-1:0] line;
        line = dram_addr(1, 7, line_order_row(trial), 12);
        line_order_fill(1, line_order_row(trial), fill < 6);
        repeat (lead) @(posedge clk);
        masters[1].submit(make_burst(1, 0, 4, line - LINE_BYTES, 5));
        repeat (gap) @(posedge clk);
        masters[1].submit(make_burst(1, 0, 2, line - LINE_BYTES, 3));
        repeat (lag) @(posedge clk);
        masters[1].submit(make_burst(1, 1, 0, line, 5, 6, AXI_BURST_FIXED));
        wait_idle(10_000, "reads of two IDs and a FIXED write");
        trial++;
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// A FIXED read of seven beats of one line, a write racing it

// Every beat is a read of the line of its own, in beat order. On every port a
// whole-line write of another ID follows the read by 0 to 20 cycles, after
// each of the two fills.
task automatic test_line_order_fixed_read();
  int trial;
  line_order_window_setup();
  trial = 0;
  for (int lag = 0; lag <= 43; lag += 2) begin
    int row;
    row = line_order_row(trial);
    foreach (masters[p]) line_order_fill(p, row, lag < 22);
    foreach (masters[p])
      masters[p].submit(make_burst(p, 0, 3, dram_addr(p, 7, row, 12), 6, 6, AXI_BURST_FIXED));
    repeat (lag % 22) @(posedge clk);
    foreach (masters[p]) void'(write_line(p, dram_addr(p, 7, row, 12), 5));
    wait_idle(10_000, "FIXED reads and a write");
    trial++;
  end
endtask

// ---------------------------------------------------------------------------
// A whole-line write between the two bursts of an older read

// RL 8, WL 8 and tRTW 3, with tCCDL from 7 to 10, tRCDRD from 36 to 48 and
// tRCDWR 15, so that a write's WR can come between a read's RD pair while the
// data of the two still lie a CK apart on the bus. On port 0 a 64 B read of a
// line in a row not open, then a whole-line write of the line 0 to 23 cycles
// later.
task automatic test_line_order_split();
  int trial;
  line_order_setup();
  trial = 0;
  for (int ccdl = 7; ccdl <= 10; ccdl += 3) begin
    for (int rcdrd = 36; rcdrd <= 48; rcdrd += 12) begin
      timing_t t;
      t = standard_timing();
      t.rl = 8;
      t.wl = 8;
      t.rtw = 3;
      t.ccdl = 8'(ccdl);
      t.rcdrd = 8'(rcdrd);
      t.rcdwr = 15;
      update_channel(0, t, 8'h00);
      for (int lag = 0; lag <= 23; lag++) begin
        bit [AXI_ADDR_BITS-1:0] line;
        line = dram_addr(0, trial % 16, 100 + trial, 0);
        void'(read_line(0, line, 1));
        repeat (lag) @(posedge clk);
        void'(write_line(0, line, 2));
        wait_idle(5_000, "a read and a whole-line write");
        trial++;
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// Many reads of a few lines with racing writes

// Random reads of every ID, size and burst type over four lines of every
// port, with narrow and whole-line writes among them and backpressure on
// every channel. +BURSTS sets the bursts per port (600 by default),
// +READY_PCT the share of cycles with RREADY and BREADY high (40) and
// +WRITE_PCT the share of writes (30).
function automatic axi_burst line_order_burst(int port, bit is_write);
  axi_burst b;
  longint unsigned low;
  longint unsigned high;
  do begin
    b = random_burst(port, is_write, 0, 4 * LINE_BYTES, 16, 4);
    b.range(low, high);
  end while (high >= 4 * LINE_BYTES);
  return b;
endfunction

task automatic test_line_order_random();
  int bursts;
  int ready_pct;
  int write_pct;
  bursts = 600;
  ready_pct = 40;
  write_pct = 30;
  void'($value$plusargs("BURSTS=%d", bursts));
  void'($value$plusargs("READY_PCT=%d", ready_pct));
  void'($value$plusargs("WRITE_PCT=%d", write_pct));
  line_order_setup();
  foreach (masters[p]) begin
    masters[p].set_backpressure(10, ready_pct, 8, p % 2);
    masters[p].w_idle_pct = 20;
  end
  for (int n = 0; n < bursts; n++)
  foreach (masters[p]) masters[p].submit(line_order_burst(p, $urandom_range(99) < write_pct));
  wait_idle(200 * bursts + 20_000, "reads of a few lines");
endtask
