// Host ECC switched on and off by an update

function automatic bit [3:0] every_channel();
  return 4'((1 << NUM_CHANNELS) - 1);
endfunction

task automatic ecc_update(bit [3:0] mask);
  apb.write(REG_UPDATE, 32'(mask));
  foreach (channels[c]) if (mask[c]) finish_update(c, channel_timing[c]);
endtask

task automatic read_back_all(int capacity);
  foreach (masters[p])
    for (int a = 0; a < capacity * LINE_BYTES; a += 4096)
      masters[p].submit(make_burst(p, 0, AXI_ID_BITS'(a / 4096), a, 63));
  wait_idle(100_000, "read back");
endtask

task automatic expect_no_ecc_events(string when);
  int corrected;
  int uncorrectable;
  err_count(EVT_ECC_CORR, corrected);
  err_count(EVT_ECC_UNCORR, uncorrectable);
  if (corrected != 0 || uncorrectable != 0)
    tb_fail($sformatf(
            "%s: ECC_CORR %0d and ECC_UNCORR %0d, want none", when, corrected, uncorrectable));
endtask

// Counts the ECC pin checks of each channel model since a mark. A channel in
// set_code must have had write bursts checked against the code, the others
// against zero. The model itself flags every burst in the wrong mode.
function automatic void expect_ecc_checks(int code_mark[], int zero_mark[], bit [3:0] set_code,
                                          string when);
  foreach (channels[c]) begin
    int code;
    int zero;
    channels[c].ecc_checks(code, zero);
    $display("tb_hbmc: channel %0d %s: %0d write bursts checked against the code, %0d against zero",
             c, when, code - code_mark[c], zero - zero_mark[c]);
    if (set_code[c] && code == code_mark[c])
      tb_fail($sformatf("channel %0d %s: no write checked against the code", c, when));
    if (!set_code[c] && zero == zero_mark[c])
      tb_fail($sformatf("channel %0d %s: no write checked against zero", c, when));
  end
endfunction

function automatic void ecc_marks(ref int code_mark[], ref int zero_mark[]);
  int code;
  int zero;
  code_mark = new[NUM_CHANNELS];
  zero_mark = new[NUM_CHANNELS];
  foreach (channels[c]) begin
    channels[c].ecc_checks(code, zero);
    code_mark[c] = code;
    zero_mark[c] = zero;
  end
endfunction

// ECC on to off by an update of every channel under random traffic
task automatic test_ecc_update_off();
  int capacity;
  int code_mark[];
  int zero_mark[];
  capacity = 1024;
  reset_dut();
  init_zeroed(capacity);
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 3, 0);
  ecc_marks(code_mark, zero_mark);

  random_traffic(120, 0, capacity * LINE_BYTES, 50, 8, 16);
  repeat (1500) @(posedge clk);
  if (!any_port_busy()) tb_fail("traffic had ended before the update request");
  apb.write(REG_CTRL, 32'h0);
  ecc_update(every_channel());
  if (!any_port_busy()) tb_fail("traffic had ended before the commit");
  tb_cover_pkg::hit("ecc_update_off_traffic");
  expect_ecc_checks(code_mark, zero_mark, every_channel(), "before the update");

  ecc_marks(code_mark, zero_mark);
  random_traffic(120, 0, capacity * LINE_BYTES, 50, 8, 16);
  wait_idle(200_000);
  read_back_all(capacity);
  expect_ecc_checks(code_mark, zero_mark, '0, "after the update");
  expect_no_ecc_events("host ECC turned off");
endtask

// ECC off to on by an update, a rewrite of every line in use, reads, and one
// failed pin on the reads
task automatic test_ecc_update_on();
  int capacity;
  int code_mark[];
  int zero_mark[];
  int corrected;
  int uncorrectable;
  capacity = 1024;
  reset_dut();
  init_zeroed(capacity, 0);
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 3, 0);
  ecc_marks(code_mark, zero_mark);

  random_traffic(120, 0, capacity * LINE_BYTES, 50, 8, 16);
  wait_idle(200_000);
  expect_ecc_checks(code_mark, zero_mark, '0, "before the update");

  // Whole-line writes only while the update runs, because a partial write
  // reads its old line, which may not yet be rewritten
  foreach (masters[p]) begin
    for (int n = 0; n < 48; n++) begin
      bit [AXI_ADDR_BITS-1:0] addr;
      addr = AXI_ADDR_BITS'($urandom_range(capacity - 1) * LINE_BYTES);
      masters[p].submit(make_burst(p, 1, AXI_ID_BITS'(n % 8), addr, 0));
    end
  end
  repeat (100) @(posedge clk);
  apb.write(REG_CTRL, CTRL_ECC_EN);
  ecc_update(every_channel());
  tb_cover_pkg::hit("ecc_update_on_rewrite");
  wait_idle(50_000, "writes across the update");

  ecc_marks(code_mark, zero_mark);
  foreach (masters[p])
    for (int a = 0; a < capacity * LINE_BYTES; a += 4096)
      masters[p].submit(make_burst(p, 1, AXI_ID_BITS'(a / 4096), a, 63));
  wait_idle(100_000, "rewrite");
  expect_ecc_checks(code_mark, zero_mark, every_channel(), "in the rewrite");

  read_back_all(capacity);
  expect_no_ecc_events("reads after the rewrite");

  // One failed pin per port on every read burst
  foreach (masters[p]) channels[p/2].inject_read_pin(p % 2, $urandom_range(RS_SYMBOLS - 1), -1);
  read_back_all(capacity);
  foreach (masters[p]) channels[p/2].clear_injections(p % 2);
  err_count(EVT_ECC_CORR, corrected);
  err_count(EVT_ECC_UNCORR, uncorrectable);
  $display("tb_hbmc: one failed pin per port: ECC_CORR %0d, ECC_UNCORR %0d", corrected,
           uncorrectable);
  if (corrected == 0) tb_fail("ECC_CORR stayed 0 with a failed pin on every read");
  if (uncorrectable != 0) tb_fail($sformatf("ECC_UNCORR %0d with one failed pin", uncorrectable));
endtask

// ECC_EN written while UPDATE_BUSY is set waits for the next update
task automatic test_ecc_update_busy();
  int capacity;
  int code_mark[];
  int zero_mark[];
  bit [31:0] status;
  capacity = 1024;
  reset_dut();
  init_zeroed(capacity);
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 3, 0);

  random_traffic(60, 0, capacity * LINE_BYTES, 50, 8, 16);
  repeat (500) @(posedge clk);
  apb.write(REG_UPDATE, 32'(every_channel()));
  apb.write(REG_CTRL, 32'h0);
  apb.read(REG_STATUS, status);
  if ((status[STATUS_UPDATE_BUSY_SHIFT+:4] & every_channel()) != every_channel()) begin
    tb_fail($sformatf("STATUS %h: the update had ended before ECC_EN was written", status));
    return;
  end
  tb_cover_pkg::hit("ecc_write_update_busy");
  foreach (channels[c]) finish_update(c, channel_timing[c]);
  wait_idle(200_000);

  ecc_marks(code_mark, zero_mark);
  random_traffic(60, 0, capacity * LINE_BYTES, 50, 8, 16);
  wait_idle(200_000);
  expect_ecc_checks(code_mark, zero_mark, every_channel(), "after the first update");

  ecc_marks(code_mark, zero_mark);
  ecc_update(every_channel());
  random_traffic(60, 0, capacity * LINE_BYTES, 50, 8, 16);
  wait_idle(200_000);
  read_back_all(capacity);
  expect_ecc_checks(code_mark, zero_mark, '0, "after the second update");
  expect_no_ecc_events("ECC_EN written during an update");
endtask

// An update of channel 1 turns ECC off there while the other channels keep
// it on, and a later write of ECC_EN alone changes no channel
task automatic test_ecc_update_channel();
  int capacity;
  int code_mark[];
  int zero_mark[];
  bit [3:0] keep_code;
  capacity = 1024;
  if (NUM_CHANNELS < 2) begin
    tb_fail("needs a build with at least two channels");
    return;
  end
  reset_dut();
  init_zeroed(capacity);
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 3, 0);

  random_traffic(80, 0, capacity * LINE_BYTES, 50, 8, 16);
  repeat (300) @(posedge clk);
  if (!any_port_busy()) tb_fail("traffic had ended before the update request");
  apb.write(REG_CTRL, 32'h0);
  ecc_update(4'b0010);
  apb.write(REG_CTRL, CTRL_ECC_EN);
  tb_cover_pkg::hit("ecc_update_one_channel");
  wait_idle(200_000);

  ecc_marks(code_mark, zero_mark);
  random_traffic(40, 0, capacity * LINE_BYTES, 50, 8, 16);
  wait_idle(200_000);
  read_back_all(capacity);
  keep_code = every_channel() & ~4'b0010;
  expect_ecc_checks(code_mark, zero_mark, keep_code, "after the update of channel 1");
  expect_no_ecc_events("channels in different ECC modes");
endtask
