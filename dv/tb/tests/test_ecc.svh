// Partial writes, RMW fills and host ECC

function automatic axi_burst partial_write(int port, bit [AXI_ADDR_BITS-1:0] line_addr, int first,
                                           int count, int id);
  axi_burst b;
  b = make_burst(port, 1, AXI_ID_BITS'(id), line_addr, 0);
  b.wstrb[0] = '0;
  for (int k = first; k < first + count; k++) b.wstrb[0][k] = 1'b1;
  masters[port].submit(b);
  return b;
endfunction

// Narrow and partial writes over random DRAM content that the fill zeroed
task automatic test_rmw_fill();
  int capacity;
  capacity = 1024;
  foreach (channels[c]) channels[c].set_random_init(1, 11 + c);
  reset_dut();
  init_controller(1, capacity);
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 3, 0);

  // Two writes that complete one burst between them
  foreach (masters[p]) begin
    for (int n = 0; n < 32; n++) begin
      void'(partial_write(p, 32'(n * 64), 0, 16, 1));
      void'(partial_write(p, 32'(n * 64), 16, 16, 2));
      void'(partial_write(p, 32'(n * 64), 40, 3, 3));
    end
  end
  wait_idle(40_000);

  // Random narrow bursts with random strobes
  for (int n = 0; n < 200; n++) begin
    foreach (masters[p]) begin
      axi_burst b;
      b = random_burst(p, $urandom_range(2) != 0, 0, capacity * LINE_BYTES, 8, 8);
      if (b.is_write) b.fill_random(0);
      masters[p].submit(b);
    end
  end
  wait_idle(200_000);
  foreach (masters[p])
    for (int a = 0; a < capacity * LINE_BYTES; a += 4096)
      masters[p].submit(make_burst(p, 0, 0, a, 63));
  wait_idle(100_000, "read back");
endtask

// Partial writes to never-written DRAM without the fill: the old bursts are
// mostly uncorrectable random values, so those writes answer SLVERR
task automatic test_rmw_nofill();
  int capacity;
  int rmw_errors;
  int slverr_seen;
  axi_burst b;
  capacity = 256;
  foreach (channels[c]) channels[c].set_random_init(1, 21 + c);
  reset_dut();
  init_controller(0, capacity);
  foreach (masters[p]) preload_from_dram(p, 0, capacity);

  // One partial write at a time over both halves, so each outcome is decided
  // by the old bursts alone
  slverr_seen = 0;
  for (int n = 0; n < 64; n++) begin
    foreach (masters[p]) begin
      b = partial_write(p, 32'(n * 64), 4, 52, n % 4);
      wait_burst(b);
      if (b.bresp == AXI_RESP_SLVERR) slverr_seen++;
    end
  end

  // Two writes that complete a burst between them may merge before the fill
  foreach (masters[p]) begin
    for (int n = 64; n < 128; n++) begin
      void'(partial_write(p, 32'(n * 64), 32, 16, 1));
      void'(partial_write(p, 32'(n * 64), 48, 16, 2));
    end
  end
  wait_idle(40_000);

  // Full bursts make fresh codewords
  foreach (masters[p])
    for (int n = 128; n < 160; n++) void'(partial_write(p, 32'(n * 64), 0, 32, 3));
  wait_idle(40_000);

  foreach (masters[p])
    for (int a = 0; a < 160 * LINE_BYTES; a += 4096) masters[p].submit(make_burst(p, 0, 0, a, 63));
  wait_idle(40_000, "read back");
  err_count(EVT_RMW_UNCORR, rmw_errors);
  $display("tb_hbmc: %0d partial writes answered SLVERR, RMW_UNCORR count %0d", slverr_seen,
           rmw_errors);
  if (slverr_seen > 0 && rmw_errors == 0) tb_fail("RMW_UNCORR count stayed 0");
endtask

function automatic logic [BURST_UI*DQ_BITS-1:0] flip_pin(logic [BURST_UI*DQ_BITS-1:0] data,
                                                         int pin);
  for (int u = 0; u < BURST_UI; u++) data[DQ_BITS*u+pin] ^= 1'b1;
  return data;
endfunction

// An uncorrectable burst, a partial write to it, then one failed pin on the
// read: the write must leave the old codeword alone
task automatic test_poison_partial();
  int capacity;
  int ports[$];
  capacity = 1024;
  reset_dut();
  init_zeroed(capacity);
  ports.push_back(0);
  if (NUM_PORTS > 1) ports.push_back(NUM_PORTS - 1);
  foreach (ports[k]) begin
    int p;
    dram_line_t line;
    logic [BURST_UI*DQ_BITS-1:0] data;
    logic [BURST_UI*DQ_BITS-1:0] after;
    logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
    logic [BURST_UI-1:0][ECC_BITS-1:0] ecc_after;
    bit [AXI_ADDR_BITS-1:0] addr;
    axi_burst b;
    int position;
    int pin;
    int rmw_errors;
    p = ports[k];
    addr = 32'h2000 + 32'(64 * k);
    b = make_burst(p, 1, 1, addr, 0);
    do_burst(b);

    // BRESP may come before the WR reaches the DRAM, so wait until the
    // stored burst holds the new data before corrupting it
    line = model.maps[p].map_line(addr >> LINE_OFFSET_BITS);
    for (int n = 0; n < 2000; n++) begin
      channels[p/2].read_burst(p % 2, line.bank, line.row, 2 * line.col_pair, data, ecc);
      if (data == b.wdata[0][255:0]) break;
      @(posedge clk);
    end
    if (data != b.wdata[0][255:0]) tb_fail("full write never reached the DRAM");
    data = flip_pin(flip_pin(data, 3), 17);
    channels[p/2].write_burst(p % 2, line.bank, line.row, 2 * line.col_pair, data, ecc);
    model.set_uncorrectable(p, addr, 1);

    b = partial_write(p, addr, 0, 8, 2);
    wait_burst(b);
    channels[p/2].read_burst(p % 2, line.bank, line.row, 2 * line.col_pair, after, ecc_after);
    if (after != data || ecc_after != ecc)
      tb_fail($sformatf("port %0d: SLVERR partial write changed the stored burst", p));
    err_count(EVT_RMW_UNCORR, rmw_errors);
    if (rmw_errors == 0) tb_fail("RMW_UNCORR count stayed 0");

    // A third pin on the read path that keeps the burst uncorrectable
    pin = 0;
    while (rs_check::classify(
        flip_pin(data, pin), ecc, position
    ) != rs_check::RS_UNCORRECTABLE || pin == 3 || pin == 17)
    pin++;
    channels[p/2].inject_read_pin(p % 2, pin, 2);
    do_burst(make_burst(p, 0, 3, addr, 0));
    channels[p/2].clear_injections(p % 2);

    // A full write makes the line good again
    do_burst(make_burst(p, 1, 4, addr, 0));
    do_burst(make_burst(p, 0, 5, addr, 0));
  end
endtask

// Every single failed pin is corrected; two failed pins are poisoned
task automatic test_ecc_pins();
  int ports[$];
  int corrected;
  int uncorrectable;
  reset_dut();
  init_zeroed(1024);
  ports.push_back(0);
  if (NUM_PORTS > 1) ports.push_back(NUM_PORTS - 1);
  foreach (ports[k]) begin
    int p;
    bit [AXI_ADDR_BITS-1:0] addr;
    p = ports[k];
    addr = 32'h3000;
    do_burst(make_burst(p, 1, 1, addr, 0));
    for (int pin = 0; pin < RS_SYMBOLS; pin++) begin
      channels[p/2].inject_read_pin(p % 2, pin, 2);
      do_burst(make_burst(p, 0, 2, addr, 0));
      channels[p/2].clear_injections(p % 2);
    end
    for (int n = 0; n < 16; n++) begin
      int a;
      int b;
      a = $urandom_range(RS_SYMBOLS - 1);
      b = (a + 1 + $urandom_range(RS_SYMBOLS - 2)) % RS_SYMBOLS;
      channels[p/2].inject_read_pin(p % 2, a, 2);
      channels[p/2].inject_read_pin(p % 2, b, 2);
      model.expect_poison[p] = 1;
      do_burst(make_burst(p, 0, 3, addr, 0));
      channels[p/2].clear_injections(p % 2);
    end
    do_burst(make_burst(p, 0, 4, addr, 0));
  end
  err_count(EVT_ECC_CORR, corrected);
  err_count(EVT_ECC_UNCORR, uncorrectable);
  $display("tb_hbmc: ECC_CORR count %0d, ECC_UNCORR count %0d", corrected, uncorrectable);
  if (corrected < RS_SYMBOLS * ports.size())
    tb_fail($sformatf("ECC_CORR count %0d below %0d", corrected, RS_SYMBOLS * ports.size()));
  if (uncorrectable < 16 * ports.size())
    tb_fail($sformatf("ECC_UNCORR count %0d below %0d", uncorrectable, 16 * ports.size()));
endtask

// Host ECC off: the channel models check that every write drives its ECC
// pins low, and reads return the stored data without correction
task automatic test_ecc_off();
  int capacity;
  capacity = 1024;
  reset_dut();
  init_zeroed(capacity, 0);
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 3, 0);

  random_traffic(150, 0, capacity * LINE_BYTES, 50, 8, 16);
  wait_idle(40_000);

  foreach (masters[p]) begin
    masters[p].set_backpressure(0, 100, 0, 0);
    for (int a = 0; a < capacity * LINE_BYTES; a += 4096)
    masters[p].submit(make_burst(p, 0, AXI_ID_BITS'(a / 4096), a, 63));
  end
  wait_idle(40_000, "read back");
endtask
