// Poison per 32 B burst: a beat is poisoned only by the bursts its bytes
// come from

// Sends one burst, waits for it and checks every beat against one response
task automatic burst_poison_read(axi_burst b, bit want_poison, string what);
  do_burst(b);
  if (!b.done) return;
  foreach (b.rresp[k]) begin
    bit bad;
    bad = (b.rresp[k] == AXI_RESP_SLVERR) || b.ruser[k];
    if (bad != want_poison)
      tb_fail($sformatf("cycle %0d: %s, %s, beat %0d: RRESP %0d RUSER %0d, want %s", cycle,
                        b.describe(), what, k, b.rresp[k], b.ruser[k],
                        want_poison ? "SLVERR with RUSER 1" : "OKAY"));
  end
endtask

// Without the fill, on never-written lines of random power-up content, one
// half of each line is written whole by a 32 B beat and read back
task automatic test_burst_poison_nofill();
  int lines;
  int ports[$];
  int bad_other;
  int checked;
  lines = (NUM_CHANNELS > 1) ? 24 : 64;
  foreach (channels[c]) channels[c].set_random_init(1, 41 + c);
  reset_dut();
  init_controller(0, 256);
  ports.push_back(0);
  if (NUM_PORTS > 1) ports.push_back(NUM_PORTS - 1);
  foreach (ports[k]) preload_from_dram(ports[k], 0, lines);

  bad_other = 0;
  checked   = 0;
  foreach (ports[k]) begin
    int p;
    p = ports[k];
    for (int n = 0; n < lines; n++) begin
      bit [AXI_ADDR_BITS-1:0] line_addr;
      bit [AXI_ADDR_BITS-1:0] half_addr;
      bit [AXI_ADDR_BITS-1:0] other_addr;
      bit other_poisoned;
      int half;
      axi_burst b;
      half = (n + k) % 2;
      line_addr = AXI_ADDR_BITS'(n * LINE_BYTES);
      half_addr = line_addr + AXI_ADDR_BITS'(half * BURST_BYTES);
      other_addr = line_addr + AXI_ADDR_BITS'((1 - half) * BURST_BYTES);
      other_poisoned = model.half_state(p, longint'(other_addr) >> 5) == HALF_POISONED;
      if (other_poisoned) bad_other++;

      // Whole half written by one 32 B beat
      b = make_burst(p, 1, 1, half_addr, 0, 5);
      do_burst(b);
      if (b.done && b.bresp != AXI_RESP_OKAY)
        tb_fail($sformatf("cycle %0d: %s: BRESP %0d, want OKAY (whole 32 B burst written)", cycle,
                          b.describe(), b.bresp));

      // The written half at 32 B, 8 B, 1 B and a 16 B WRAP
      burst_poison_read(make_burst(p, 0, 2, half_addr, 0, 5), 0, "written half, 32 B");
      burst_poison_read(make_burst(p, 0, 3, half_addr + 8, 2, 3), 0, "written half, 8 B");
      burst_poison_read(make_burst(p, 0, 4, half_addr + 31, 0, 0), 0, "written half, 1 B");
      burst_poison_read(make_burst(p, 0, 5, half_addr + 16, 1, 4, AXI_BURST_WRAP), 0,
                        "written half, 16 B WRAP");

      // The other half alone, and the whole line
      burst_poison_read(make_burst(p, 0, 6, other_addr, 0, 5), other_poisoned,
                        "unwritten half, 32 B");
      burst_poison_read(make_burst(p, 0, 7, line_addr, 0, 6), other_poisoned, "whole line, 64 B");
      checked++;
    end
  end
  $display("tb_hbmc: %0d lines checked, %0d with the unwritten half uncorrectable", checked,
           bad_other);
  if (2 * bad_other < checked)
    tb_fail($sformatf("only %0d of %0d lines had an uncorrectable unwritten half", bad_other,
                      checked));
endtask

// Corrupts two pins of one stored half of a line once its write has reached
// the DRAM, and tells the reference model
task automatic burst_poison_corrupt(int p, bit [AXI_ADDR_BITS-1:0] line_addr, int half,
                                    axi_burst written);
  dram_line_t line;
  logic [BURST_UI*DQ_BITS-1:0] data;
  logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
  logic [BURST_UI*DQ_BITS-1:0] want;
  int position;
  int first_pin;
  int second_pin;
  line = model.maps[p].map_line(line_addr >> LINE_OFFSET_BITS);
  want = written.wdata[0][256*half+:256];

  // BRESP can come before the WR reaches the DRAM
  for (int n = 0; n < 2000; n++) begin
    channels[p/2].read_burst(p % 2, line.bank, line.row, 2 * line.col_pair + half, data, ecc);
    if (data == want) break;
    @(posedge clk);
  end
  if (data != want)
    tb_fail($sformatf("port %0d line %h: write never reached the DRAM", p, line_addr));

  // Two whole pins flipped, drawn again until the word is uncorrectable,
  // because two symbol errors can also decode as one
  for (int tries = 0; tries < 100; tries++) begin
    logic [BURST_UI*DQ_BITS-1:0] bad_data;
    logic [BURST_UI-1:0][ECC_BITS-1:0] bad_ecc;
    first_pin = $urandom_range(DQ_BITS - 1);
    second_pin = (first_pin + 1 + $urandom_range(RS_SYMBOLS - 2)) % RS_SYMBOLS;
    bad_data = flip_pin(data, first_pin);
    bad_ecc = ecc;
    if (second_pin < DQ_BITS) bad_data = flip_pin(bad_data, second_pin);
    else for (int u = 0; u < BURST_UI; u++) bad_ecc[u][second_pin-DQ_BITS] ^= 1'b1;
    if (rs_check::classify(bad_data, bad_ecc, position) == rs_check::RS_UNCORRECTABLE) begin
      data = bad_data;
      ecc = bad_ecc;
      break;
    end
  end
  if (rs_check::classify(data, ecc, position) != rs_check::RS_UNCORRECTABLE)
    tb_fail($sformatf("port %0d line %h: no two pins gave an uncorrectable burst", p, line_addr));
  channels[p/2].write_burst(p % 2, line.bank, line.row, 2 * line.col_pair + half, data, ecc);
  model.set_uncorrectable(p, line_addr + AXI_ADDR_BITS'(half * BURST_BYTES), 1);
endtask

// With the fill, a two-pin failure in one stored half poisons only the beats
// whose bytes come from that half
task automatic test_burst_poison_fill();
  int lines;
  int ports[$];
  axi_burst written[$];
  lines = 16;
  reset_dut();
  init_controller(1, 1024);
  ports.push_back(0);
  if (NUM_PORTS > 1) ports.push_back(NUM_PORTS - 1);

  foreach (ports[k]) begin
    int p;
    p = ports[k];

    // Line n has half n % 2 failed
    written.delete();
    for (int n = 0; n < lines; n++)
      written.push_back(write_line(p, AXI_ADDR_BITS'(n * LINE_BYTES), n % 4));
    wait_idle(20_000, "writes of the lines");
    for (int n = 0; n < lines; n++)
      burst_poison_corrupt(p, AXI_ADDR_BITS'(n * LINE_BYTES), n % 2, written[n]);

    for (int n = 0; n < lines; n += 2) begin
      bit [AXI_ADDR_BITS-1:0] a;
      a = AXI_ADDR_BITS'(n * LINE_BYTES);

      // Line n: half 0 failed, line n + 1: half 1 failed
      burst_poison_read(make_burst(p, 0, 1, a, 0, 6), 1, "64 B, half 0 failed");
      burst_poison_read(make_burst(p, 0, 1, a + 64, 0, 6), 1, "64 B, half 1 failed");
      burst_poison_read(make_burst(p, 0, 2, a, 0, 5), 1, "32 B of the failed half 0");
      burst_poison_read(make_burst(p, 0, 2, a + 32, 0, 5), 0, "32 B of the good half 1");
      burst_poison_read(make_burst(p, 0, 2, a + 64, 0, 5), 0, "32 B of the good half 0");
      burst_poison_read(make_burst(p, 0, 2, a + 96, 0, 5), 1, "32 B of the failed half 1");
      burst_poison_read(make_burst(p, 0, 3, a + 40, 2, 3), 0, "8 B beats in the good half 1");
      burst_poison_read(make_burst(p, 0, 3, a + 4, 2, 2), 1, "4 B beats in the failed half 0");
      burst_poison_read(make_burst(p, 0, 4, a + 100, 0, 0), 1, "1 B in the failed half 1");
      burst_poison_read(make_burst(p, 0, 4, a + 70, 0, 1), 0, "2 B in the good half 0");

      // Beats that cross from one half to the other, checked by the model
      masters[p].submit(make_burst(p, 0, 5, a + 16, 7, 4));
      masters[p].submit(make_burst(p, 0, 6, a, 3, 5));
      masters[p].submit(make_burst(p, 0, 7, a + 32, 1, 5, AXI_BURST_WRAP));
      masters[p].submit(make_burst(p, 0, 8, a + 96, 3, 5, AXI_BURST_WRAP));
      masters[p].submit(make_burst(p, 0, 9, a + 48, 3, 4, AXI_BURST_WRAP));
      masters[p].submit(make_burst(p, 0, 10, a + 8, 7, 3, AXI_BURST_WRAP));
      wait_idle(20_000, "INCR and WRAP reads");

      // FIXED bursts stay in one half
      burst_poison_read(make_burst(p, 0, 11, a + 32, 3, 5, AXI_BURST_FIXED), 0,
                        "32 B FIXED on the good half 1");
      burst_poison_read(make_burst(p, 0, 11, a, 3, 5, AXI_BURST_FIXED), 1,
                        "32 B FIXED on the failed half 0");
      burst_poison_read(make_burst(p, 0, 12, a + 72, 2, 3, AXI_BURST_FIXED), 0,
                        "8 B FIXED in the good half 0");
      burst_poison_read(make_burst(p, 0, 12, a + 120, 2, 3, AXI_BURST_FIXED), 1,
                        "8 B FIXED in the failed half 1");
      burst_poison_read(make_burst(p, 0, 13, a + 64, 1, 6, AXI_BURST_FIXED), 1,
                        "64 B FIXED, half 1 failed");
    end

    // Whole lines written again are good
    for (int n = 0; n < lines; n++) void'(write_line(p, AXI_ADDR_BITS'(n * LINE_BYTES), n % 4));
    wait_idle(20_000, "writes over the failed lines");
    for (int n = 0; n < lines; n += 8)
      burst_poison_read(make_burst(p, 0, 14, AXI_ADDR_BITS'(n * LINE_BYTES), 7, 6), 0,
                        "lines written again");
  end
endtask
