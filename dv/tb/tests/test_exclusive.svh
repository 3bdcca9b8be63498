// Exclusive monitor

function automatic axi_burst exclusive(int port, bit is_write, int id, bit [AXI_ADDR_BITS-1:0] addr,
                                       int len = 0, int size = 6, bit [1:0] burst = AXI_BURST_INCR);
  axi_burst b;
  b = make_burst(port, is_write, AXI_ID_BITS'(id), addr, len, size, burst, 1);
  return b;
endfunction

task automatic expect_bresp(axi_burst b, bit [1:0] want, string what);
  if (b.bresp != want) tb_fail($sformatf("%s: BRESP %0d, want %0d", what, b.bresp, want));
endtask

task automatic expect_rresp(axi_burst b, bit [1:0] want, string what);
  foreach (b.rresp[k])
    if (b.rresp[k] != want)
      tb_fail($sformatf("%s: RRESP %0d on beat %0d, want %0d", what, b.rresp[k], k, want));
endtask

task automatic test_exclusive();
  string name;
  int p;
  reset_dut();
  init_zeroed(4096);
  p = NUM_PORTS - 1;
  if (!$value$plusargs("CASE=%s", name)) name = "basic";
  case (name)
    "basic": exclusive_basic(p);
    "fixed": exclusive_fixed(p);
    "wrap": exclusive_wrap(p);
    "narrow": exclusive_narrow(p);
    "length": exclusive_length(p);
    "partial": exclusive_partial(p);
    "failed": exclusive_failed(p);
    default: $fatal(1, "unknown exclusive case %s", name);
  endcase
endtask

task automatic exclusive_basic(int p);
  axi_burst er;
  axi_burst ew;
  axi_burst w;

  // Success
  er = exclusive(p, 0, 1, 32'h100);
  do_burst(er);
  expect_rresp(er, AXI_RESP_EXOKAY, "exclusive read");
  ew = exclusive(p, 1, 1, 32'h100);
  do_burst(ew);
  expect_bresp(ew, AXI_RESP_EXOKAY, "exclusive write after its read");
  do_burst(make_burst(p, 0, 9, 32'h100, 0));

  // A second exclusive write without a new read fails
  ew = exclusive(p, 1, 1, 32'h100);
  do_burst(ew);
  expect_bresp(ew, AXI_RESP_OKAY, "second exclusive write");

  // Failure after another master's write to the reserved bytes
  er = exclusive(p, 0, 2, 32'h200, 0, 4);
  do_burst(er);
  w = make_burst(p, 1, 3, 32'h200, 0);
  do_burst(w);
  ew = exclusive(p, 1, 2, 32'h200, 0, 4);
  do_burst(ew);
  expect_bresp(ew, AXI_RESP_OKAY, "exclusive write after a normal write");
  do_burst(make_burst(p, 0, 9, 32'h200, 0));

  // No reservation at all
  ew = exclusive(p, 1, 4, 32'h300);
  do_burst(ew);
  expect_bresp(ew, AXI_RESP_OKAY, "exclusive write without a read");

  // Over 128 B is a normal access
  er = exclusive(p, 0, 5, 32'h400, 3);
  do_burst(er);
  expect_rresp(er, AXI_RESP_OKAY, "256 B exclusive read");
  ew = exclusive(p, 1, 5, 32'h400, 3);
  do_burst(ew);
  expect_bresp(ew, AXI_RESP_OKAY, "256 B exclusive write");
  do_burst(make_burst(p, 0, 9, 32'h400, 3));

  // A long write over 0x1000-0x13FF accepted just before an exclusive read
  // of 0x13C0: if the exclusive write succeeds, the read must have seen the
  // long write's data, because the read was ordered after it
  for (int round = 0; round < 8; round++) begin
    bit [AXI_ADDR_BITS-1:0] base;
    base = 32'h1000 + 32'(round * 32'h800);
    w = make_burst(p, 1, 6, base, 15);
    masters[p].submit(w);
    repeat (round) @(posedge clk);
    er = exclusive(p, 0, 7, base + 32'h3C0);
    masters[p].submit(er);
    wait_burst(er);
    ew = exclusive(p, 1, 7, base + 32'h3C0);
    masters[p].submit(ew);
    wait_burst(ew);
    wait_burst(w);
    if (ew.bresp == AXI_RESP_EXOKAY && er.rdata.size() > 0 && er.rdata[0] != w.wdata[15])
      tb_fail($sformatf(
              "round %0d: exclusive write succeeded after a read that missed the write", round));
    $display("tb_hbmc: exclusive round %0d answered %0d", round, ew.bresp);
    do_burst(make_burst(p, 0, 9, base + 32'h3C0, 0));
  end

  // Nine reservations: the oldest one is dropped
  for (int id = 16; id < 25; id++) begin
    er = exclusive(p, 0, id, 32'h8000 + 32'(id * 64));
    do_burst(er);
  end
  ew = exclusive(p, 1, 16, 32'h8000 + 32'(16 * 64));
  do_burst(ew);
  expect_bresp(ew, AXI_RESP_OKAY, "exclusive write of a dropped reservation");
  for (int id = 17; id < 25; id++) begin
    ew = exclusive(p, 1, id, 32'h8000 + 32'(id * 64));
    do_burst(ew);
    expect_bresp(ew, AXI_RESP_EXOKAY, "exclusive write of one of the eight newest reservations");
  end
  for (int id = 16; id < 25; id++) do_burst(make_burst(p, 0, 9, 32'h8000 + 32'(id * 64), 0));
endtask

// ---------------------------------------------------------------------------
// Shapes and partial overlaps. The reference model predicts each response
// and checks the port against it, and each case checks that the model took
// the access as the interface document's rule says.

task automatic exclusive_read(axi_burst er, bit monitored, string what);
  do_burst(er);
  if (er.exclusive_eligible() != monitored)
    tb_fail($sformatf(
            "%s: the model takes %s as %s",
            what,
            er.describe(),
            monitored ? "a normal access" : "monitored"
            ));
endtask

// want: 1 passes, 0 fails, -2 is a normal write
task automatic exclusive_write(axi_burst ew, int want, string what);
  do_burst(ew);
  if (model.exclusive_prediction[ew.port] != want)
    tb_fail($sformatf(
            "%s: the model predicts %0d, the rule gives %0d",
            what,
            model.exclusive_prediction[ew.port],
            want
            ));
endtask

task automatic exclusive_read_back(int p, bit [AXI_ADDR_BITS-1:0] addr, int len = 0);
  do_burst(make_burst(p, 0, 9, addr, len));
endtask

task automatic exclusive_fixed(int p);
  axi_burst w;

  // Four 1 B beats at 0x3B4 reserve 0x3B4 to 0x3B7
  exclusive_read(exclusive(p, 0, 1, 32'h3B4, 3, 0, AXI_BURST_FIXED), 1, "FIXED read");
  exclusive_write(exclusive(p, 1, 1, 32'h3B4, 3, 0, AXI_BURST_FIXED), 1, "FIXED write");
  exclusive_read_back(p, 32'h380);

  // A write of 0x3B6, which the burst never reads, clears it
  exclusive_read(exclusive(p, 0, 1, 32'h3B4, 3, 0, AXI_BURST_FIXED), 1, "FIXED read");
  do_burst(make_burst(p, 1, 9, 32'h3B6, 0, 0));
  exclusive_write(exclusive(p, 1, 1, 32'h3B4, 3, 0, AXI_BURST_FIXED), 0,
                  "FIXED write after a write of 0x3B6");
  exclusive_read_back(p, 32'h380);

  // An INCR write of the same 4 B passes against it
  exclusive_read(exclusive(p, 0, 1, 32'h3B4, 3, 0, AXI_BURST_FIXED), 1, "FIXED read");
  exclusive_write(exclusive(p, 1, 1, 32'h3B4, 0, 2), 1, "INCR write after a FIXED read");
  exclusive_read_back(p, 32'h380);

  // Two 64 B beats at 0x380 reserve both lines, so a write of 0x3C0 clears it
  exclusive_read(exclusive(p, 0, 2, 32'h380, 1, 6, AXI_BURST_FIXED), 1, "128 B FIXED read");
  w = make_burst(p, 1, 9, 32'h3C0, 0);
  do_burst(w);
  exclusive_write(exclusive(p, 1, 2, 32'h380, 1, 6, AXI_BURST_FIXED), 0,
                  "128 B FIXED write after a write of 0x3C0");
  exclusive_read_back(p, 32'h380, 1);

  // Three 1 B beats are not monitored
  exclusive_read(exclusive(p, 0, 3, 32'h3A0, 2, 0, AXI_BURST_FIXED), 0, "3 B FIXED read");
  exclusive_write(exclusive(p, 1, 3, 32'h3A0, 2, 0, AXI_BURST_FIXED), -2, "3 B FIXED write");
  exclusive_read_back(p, 32'h380);
endtask

task automatic exclusive_wrap(int p);
  // From its wrap boundary, a WRAP burst is monitored like INCR
  exclusive_read(exclusive(p, 0, 1, 32'h100, 3, 4, AXI_BURST_WRAP), 1, "WRAP read at 0x100");
  exclusive_write(exclusive(p, 1, 1, 32'h100, 3, 4, AXI_BURST_WRAP), 1, "WRAP write at 0x100");
  exclusive_read_back(p, 32'h100);

  exclusive_read(exclusive(p, 0, 1, 32'h100, 3, 4, AXI_BURST_WRAP), 1, "WRAP read at 0x100");
  do_burst(make_burst(p, 1, 9, 32'h130, 0, 4));
  exclusive_write(exclusive(p, 1, 1, 32'h100, 3, 4, AXI_BURST_WRAP), 0,
                  "WRAP write after a write of 0x130");
  exclusive_read_back(p, 32'h100);

  // From inside its span it is a normal access, and the write is done
  exclusive_read(exclusive(p, 0, 2, 32'h120, 3, 4, AXI_BURST_WRAP), 0, "WRAP read at 0x120");
  exclusive_write(exclusive(p, 1, 2, 32'h120, 3, 4, AXI_BURST_WRAP), -2, "WRAP write at 0x120");
  exclusive_read_back(p, 32'h100);
endtask

task automatic exclusive_narrow(int p);
  // One 4 B beat
  exclusive_read(exclusive(p, 0, 1, 32'h104, 0, 2), 1, "4 B read");
  exclusive_write(exclusive(p, 1, 1, 32'h104, 0, 2), 1, "4 B write");
  exclusive_read_back(p, 32'h100);

  // Four 4 B beats reserve 0x110 to 0x11F
  exclusive_read(exclusive(p, 0, 2, 32'h110, 3, 2), 1, "16 B read of 4 B beats");
  do_burst(make_burst(p, 1, 9, 32'h11F, 0, 0));
  exclusive_write(exclusive(p, 1, 2, 32'h110, 3, 2), 0, "16 B write after a write of 0x11F");
  exclusive_read_back(p, 32'h100);

  // 4 B at 0x106 is misaligned
  exclusive_read(exclusive(p, 0, 3, 32'h106, 0, 2), 0, "misaligned 4 B read");
  exclusive_write(exclusive(p, 1, 3, 32'h106, 0, 2), -2, "misaligned 4 B write");
  exclusive_read_back(p, 32'h100);
endtask

task automatic exclusive_length(int p);
  // 32 B read, 16 B write: OKAY and nothing written
  exclusive_read(exclusive(p, 0, 1, 32'h200, 1, 4), 1, "32 B read");
  exclusive_write(exclusive(p, 1, 1, 32'h200, 0, 4), 0, "16 B write after a 32 B read");
  exclusive_read_back(p, 32'h200);

  // The same 16 B in two 8 B beats passes
  exclusive_read(exclusive(p, 0, 2, 32'h240, 0, 4), 1, "16 B read");
  exclusive_write(exclusive(p, 1, 2, 32'h240, 1, 3), 1, "two 8 B beats after a 16 B read");
  exclusive_read_back(p, 32'h240);

  // 48 B is not monitored, so the write is done
  exclusive_read(exclusive(p, 0, 3, 32'h280, 1, 4), 1, "32 B read");
  exclusive_write(exclusive(p, 1, 3, 32'h280, 2, 4), -2, "48 B write after a 32 B read");
  exclusive_read_back(p, 32'h280);
endtask

task automatic exclusive_partial(int p);
  axi_burst w;

  // 8 B at 0x308, then a write of 0x300 to 0x307 in the same 32 B burst
  exclusive_read(exclusive(p, 0, 1, 32'h308, 0, 3), 1, "8 B read");
  do_burst(make_burst(p, 1, 9, 32'h300, 0, 3));
  exclusive_write(exclusive(p, 1, 1, 32'h308, 0, 3), 1, "8 B write after a write beside it");
  exclusive_read_back(p, 32'h300);

  // A write of 0x30C to 0x313 meets half of the reserved bytes
  exclusive_read(exclusive(p, 0, 1, 32'h308, 0, 3), 1, "8 B read");
  do_burst(make_burst(p, 1, 9, 32'h30C, 1, 2));
  exclusive_write(exclusive(p, 1, 1, 32'h308, 0, 3), 0, "8 B write after a write over half");
  exclusive_read_back(p, 32'h300);

  // A whole-line write with the reserved strobes low
  exclusive_read(exclusive(p, 0, 1, 32'h308, 0, 3), 1, "8 B read");
  w = make_burst(p, 1, 9, 32'h300, 0);
  w.wstrb[0][15:8] = '0;
  do_burst(w);
  exclusive_write(exclusive(p, 1, 1, 32'h308, 0, 3), 1, "8 B write after a strobed-out write");
  exclusive_read_back(p, 32'h300);

  // One strobe on reserved byte 0x30B
  exclusive_read(exclusive(p, 0, 1, 32'h308, 0, 3), 1, "8 B read");
  w = make_burst(p, 1, 9, 32'h300, 0);
  w.wstrb[0] = '0;
  w.wstrb[0][11] = 1'b1;
  do_burst(w);
  exclusive_write(exclusive(p, 1, 1, 32'h308, 0, 3), 0, "8 B write after a write of one byte");
  exclusive_read_back(p, 32'h300);
endtask

task automatic exclusive_failed(int p);
  // ID 2 has no reservation, so its write of ID 1's bytes fails and leaves
  // ID 1's reservation
  exclusive_read(exclusive(p, 0, 1, 32'h400, 0, 6), 1, "64 B read of ID 1");
  exclusive_write(exclusive(p, 1, 2, 32'h400, 0, 6), 0, "64 B write of ID 2 without a read");
  exclusive_write(exclusive(p, 1, 1, 32'h400, 0, 6), 1, "64 B write of ID 1 after it");
  exclusive_read_back(p, 32'h400);

  // The same with ID 2's reservation on other bytes
  exclusive_read(exclusive(p, 0, 1, 32'h440, 0, 3), 1, "8 B read of ID 1");
  exclusive_read(exclusive(p, 0, 2, 32'h460, 0, 3), 1, "8 B read of ID 2");
  exclusive_write(exclusive(p, 1, 2, 32'h440, 0, 3), 0, "8 B write of ID 2 at another address");
  exclusive_write(exclusive(p, 1, 1, 32'h440, 0, 3), 1, "8 B write of ID 1 after it");
  exclusive_read_back(p, 32'h440);
endtask
