// Reads of one line against each other and against racing writes

// Each trial takes a row of its own so that its reads open it with an ACT
function automatic int line_order_row(int trial);
  return 9164 + trial;
endfunction

// Row hits to another row of the bank keep the line's requests queued
// together until the hits run out
task automatic line_order_block(int port, int bank, int row);
  for (int n = 0; n < 16; n++) void'(read_line(port, dram_addr(port, bank, row, n), 9));
endtask

task automatic line_order_setup();
  reset_dut();
  init_zeroed(-1);
endtask

// ---------------------------------------------------------------------------
// Two reads of one ID over a line, a narrow write racing them

// Reads and writes of a port over other rows of the same banks, so that the
// line's requests meet a busy queue and bank
task automatic line_order_background(int port, int count, int row);
  for (int n = 0; n < count; n++) begin
    bit [AXI_ADDR_BITS-1:0] addr;
    addr = dram_addr(port, $urandom_range(15), row + $urandom_range(1), $urandom_range(14));
    masters[port].submit(make_burst(port, $urandom_range(3) == 0, AXI_ID_BITS'($urandom_range(15)),
                                    addr, $urandom_range(3)));
  end
endtask

// On port 1: A is an INCR of six 64 B beats and B a WRAP of eight from the
// same address, so that beat 1 of both is the line at bank 7, column pair 12.
// The write is an INCR of three 32 B beats from byte 0x1d of the line before,
// so its last beat writes the first half of the line. Each trial draws the
// gap from A to B (0 to 12 cycles), from A to the write's AW (8 to 40), the
// lag of its W (0 to 8), RREADY and other traffic.
task automatic test_line_order_same_id();
  int trials;
  trials = 48;
  void'($value$plusargs("TRIALS=%d", trials));
  line_order_setup();
  for (int trial = 0; trial < trials; trial++) begin
    bit [AXI_ADDR_BITS-1:0] line;
    axi_burst first;
    axi_burst second;
    axi_burst write;
    int gap;
    int lag;
    gap = $urandom_range(12);
    lag = gap + $urandom_range(40 - gap, 8 > gap ? 8 - gap : 0);
    line = dram_addr(1, 7, line_order_row(trial), 12);
    first = make_burst(1, 0, 1, line - LINE_BYTES, 5);
    second = make_burst(1, 0, 1, line - LINE_BYTES, 7, 6, AXI_BURST_WRAP);
    write = make_burst(1, 1, 0, line - LINE_BYTES + 'h1d, 2, 5);
    masters[1].r_ready_pct = $urandom_range(1) ? 100 : 20 + $urandom_range(60);
    masters[1].w_lag_max = $urandom_range(8);
    if ($urandom_range(1)) line_order_background(0, 8 + $urandom_range(16), 2 * trial);
    if ($urandom_range(1)) line_order_background(1, 4 + $urandom_range(12), 2 * trial + 1000);
    if ($urandom_range(1)) line_order_block(1, 7, line_order_row(trial) + 4000);
    masters[1].submit(first);
    repeat (gap) @(posedge clk);
    masters[1].submit(second);
    repeat (lag - gap) @(posedge clk);
    masters[1].submit(write);
    wait_idle(10_000, "same-ID reads and a narrow write");
  end
endtask

// ---------------------------------------------------------------------------
// Reads of two IDs over a line, a FIXED write racing them

// An INCR read of ID 4 whose beat 1 is the line, a FIXED write of six 64 B
// beats to the line, then an INCR read of ID 2 from the line. The write
// follows the first read by 8 to 36 cycles and the second read follows the
// write by 0 to 12.
task automatic test_line_order_ids();
  int trial;
  line_order_setup();
  trial = 0;
  for (int lag = 8; lag <= 36; lag += 4) begin
    for (int gap = 0; gap <= 12; gap += 4) begin
      bit [AXI_ADDR_BITS-1:0] line;
      axi_burst first;
      axi_burst second;
      axi_burst write;
      line = dram_addr(1, 7, line_order_row(trial), 12);
      first = make_burst(1, 0, 4, line - LINE_BYTES, 5);
      write = make_burst(1, 1, 0, line, 5, 6, AXI_BURST_FIXED);
      second = make_burst(1, 0, 2, line, 3);
      masters[1].submit(first);
      repeat (lag) @(posedge clk);
      masters[1].submit(write);
      repeat (gap) @(posedge clk);
      masters[1].submit(second);
      wait_idle(5_000, "reads of two IDs and a FIXED write");
      trial++;
    end
  end
endtask

// ---------------------------------------------------------------------------
// A FIXED read of seven beats of one line, a write racing it

// Every beat is a read of the line of its own, in beat order. A whole-line
// write of another ID follows the read by 0 to 40 cycles on every port.
task automatic test_line_order_fixed_read();
  int trial;
  line_order_setup();
  trial = 0;
  for (int lag = 0; lag <= 40; lag += 2) begin
    foreach (masters[p]) begin
      bit [AXI_ADDR_BITS-1:0] line;
      line = dram_addr(p, 7, line_order_row(trial), 12);
      masters[p].submit(make_burst(p, 0, 3, line, 6, 6, AXI_BURST_FIXED));
    end
    repeat (lag) @(posedge clk);
    foreach (masters[p]) void'(write_line(p, dram_addr(p, 7, line_order_row(trial), 12), 5));
    wait_idle(5_000, "FIXED reads and a write");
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
