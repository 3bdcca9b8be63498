// Directed runs for cover points that the other tests leave unhit

// Reads and writes of single lines over a few rows of the first banks
task automatic points_traffic(int port, int bursts, int banks, int rows);
  bit [AXI_ADDR_BITS-1:0] addr;
  for (int n = 0; n < bursts; n++) begin
    addr = dram_addr(port, $urandom_range(banks - 1), 1 + $urandom_range(rows - 1), n % 4);
    masters[port].submit(make_burst(port, $urandom_range(1), n % 4, addr, 0));
  end
endtask

// MR0 to MR4 and MR6 changed while both ports are busy. The first update
// raises RL, WL and the auto-precharge values and turns DBI and DPAR on, and
// the second one goes back.
task automatic test_points_mrs();
  timing_t t;
  reset_dut();
  init_zeroed(4096);
  foreach (masters[p]) masters[p].set_backpressure(10, 90, 2, 0);

  foreach (masters[p]) points_traffic(p, 300, 8, 6);
  repeat (200) @(posedge clk);
  t = timing_with_latency(18, 10);
  t.ap_wr = 24;
  t.ap_ras = 49;
  t.ap_rtp = 9;
  update_channel(0, t, 8'h33);
  points_check_mr(0, 8'h33, t);

  foreach (masters[p]) points_traffic(p, 300, 8, 6);
  repeat (200) @(posedge clk);
  update_channel(0, standard_timing(), 8'h00);
  points_check_mr(0, 8'h00, standard_timing());
  wait_idle(100_000);
endtask

function automatic void points_check_mr(int c, bit [7:0] mr0, timing_t t);
  bit [7:0] want[7] = '{mr0, 8'(t.wl), 8'(t.rl), 8'(t.ap_wr), 8'(t.ap_ras), 0, 8'(t.ap_rtp)};
  foreach (want[n])
  if (n != 5 && channels[c].mr_value(n) != want[n])
    tb_fail(
        $sformatf(
        "channel %0d MR%0d is %h after the update, want %h", c, n, channels[c].mr_value(n), want[n]
        ));
endfunction

// Reads of the rows that open_rows wrote
task automatic points_read_back();
  foreach (masters[p])
    for (int bank = 0; bank < 4; bank++) void'(read_line(p, dram_addr(p, bank, 1, 0), bank));
  wait_idle(20_000, "reads after a wake");
endtask

// Updates that reach a channel in power-down and in self-refresh, so that
// each exit is followed by the update's PREab and MRS. The first update
// turns read DBI on, so that the SR_EXIT between them resets its state.
task automatic test_points_wake();
  longint from_half;
  reset_dut();
  init_zeroed(4096);
  power_watch_start();
  open_rows(4, 1);

  apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  wait_model_power(0, MODEL_POWER_DOWN, 3000, "power-down entry");
  from_half = HALVES_PER_CYCLE * cycle;
  update_channel(0, timing_with_latency(17, 8), 8'h01);
  if (decoders[0].find(DEC_PDX, -1, -1, from_half) < 0)
    tb_fail("update in power-down: no PDX on the frame");
  apb.write(REG_PWR_IDLE, 0);
  points_read_back();

  power_request(1, 0);
  wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
  repeat (100) @(posedge clk);
  power_request(0, 1);
  wait_model_power(0, MODEL_ACTIVE, 1000, "SR_EXIT");
  points_read_back();

  power_request(1, 0);
  wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
  from_half = HALVES_PER_CYCLE * cycle;
  update_channel(0, standard_timing(), 8'h00);
  if (decoders[0].find(DEC_SRX, -1, -1, from_half) < 0)
    tb_fail("update in self-refresh: no SRX on the frame");
  points_read_back();
endtask

// RFM under traffic on both PCs. PC0 alternates rows on four banks and PC1
// walks all banks, one read per port every 3 to 6 cycles, in both refresh
// modes. Every read takes an ACT, so RFMpb is frequent, and rows close after
// a short idle time, so PREpb of one PC can meet an RFMpb of the other in
// one CK.
task automatic test_points_rfm_pairs();
  foreach (channels[c]) begin
    channels[c].set_device_rfm(1, 0);
    for (int n = 0; n < 4; n++) channels[c].set_raa_level(n, 8, 24, 8);
  end
  reset_dut();
  for (int n = 0; n < 4; n++) apb.write(REG_RAA_LEVEL0 + 16'(4 * n), 32'h0008_1808);
  apb.write(REG_SCHED0, 32'h0001_0340);
  init_zeroed(4096);
  for (int pace = 3; pace <= 6; pace++) begin
    apb.write(REG_REFRESH, refresh_value(pace % 2, 4, 1, 0, 1));
    for (int n = 0; n < 400; n++) begin
      void'(read_line(0, dram_addr(0, n % 4, 1 + (n / 4) % 2, 0), n % 4));
      void'(read_line(1, dram_addr(1, n % 16, 1 + (n / 16) % 3, 0), n % 4));
      repeat (pace) @(posedge clk);
    end
    wait_idle(100_000);
  end
  for (int pc = 0; pc < 2; pc++)
    if (decoders[0].count(DEC_RFMPB, pc, 0, ALL_TIME) == 0)
      tb_fail($sformatf("no RFMpb on PC%0d although the device recognizes RFM", pc));
endtask

// Host writes of PC0 with group T1 off its write eye, so that the channel
// model inverts the group's pins and every write UI reaches the device with
// a DPAR error, which it answers with DERR. The controller logs one DERR
// event per cycle with DERR on the port. The device stores the inverted
// pins, so the same lines are written again with the eye restored and read
// back. The model counts these bursts instead of flagging them, and every
// one of them must have gone off the eye.
task automatic test_points_dpar_write();
  int derr_before;
  int derr_after;
  int writes;
  int off_eye_before;
  int off_eye;
  int derr_cycles;
  bit counting;
  bit [AXI_ADDR_BITS-1:0] addr[32];
  reset_dut();
  init_zeroed(4096);
  update_channel(0, standard_timing(), 8'h20);
  foreach (addr[n]) addr[n] = dram_addr(0, n % 8, 1 + n / 8, n % 4);

  err_count(EVT_DERR, derr_before);
  off_eye_before = channels[0].write_off_eye_count();
  channels[0].expect_write_off_eye(1);
  channels[0].set_write_eye(0, 1, 100, 200);
  writes = decoders[0].count(DEC_WR, 0, 0, ALL_TIME);
  derr_cycles = 0;
  counting = 1;
  fork
    while (counting) begin
      @(posedge clk);
      if (counting && phy_derr[0] != '0) derr_cycles++;
    end
  join_none
  foreach (addr[n]) void'(write_line(0, addr[n], n % 4));
  wait_idle(20_000, "writes off the eye");

  // B answers a posted write, so wait for every burst and its data on the pins
  for (int waited = 0; waited < 5_000; waited++) begin
    if (decoders[0].count(DEC_WR, 0, 0, ALL_TIME) >= writes + 2 * $size(addr)) break;
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  counting = 0;
  err_count(EVT_DERR, derr_after);
  $display("tb_hbmc: %0d DERR events logged with T1 off its write eye, %0d cycles with DERR",
           derr_after - derr_before, derr_cycles);
  if (derr_cycles == 0) tb_fail("the device answered no write with DERR");
  if (derr_after - derr_before != derr_cycles)
    tb_fail($sformatf(
            "%0d DERR events logged for %0d cycles with DERR", derr_after - derr_before, derr_cycles
            ));

  channels[0].set_write_eye(0, 1, 0, 255);
  channels[0].expect_write_off_eye(0);
  off_eye = channels[0].write_off_eye_count() - off_eye_before;
  if (off_eye != 2 * $size(addr))
    tb_fail($sformatf("%0d write bursts off the eye, expected %0d", off_eye, 2 * $size(addr)));
  foreach (addr[n]) void'(write_line(0, addr[n], n % 4));
  wait_idle(20_000, "writes on the eye");
  foreach (addr[n]) void'(read_line(0, addr[n], n % 4));
  wait_idle(20_000, "reads after the writes");
endtask

// A deskew sweep of port 0 with a power-down idle time much shorter than the
// gap between its windows, so that the channel enters power-down between two
// windows and the next window wakes it
task automatic test_points_deskew_wake();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  longint from_half;
  int exits;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  power_watch_start();
  enable_train_row(0, TRAIN_ROW);
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  sweep = '{low: 0, high: 63, step: 4, coarse: 16};
  apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  from_half = HALVES_PER_CYCLE * cycle;
  deskew_round(32'h1, sweep, eyes, 256, 200, 1, "deskew between power-down stays");
  exits = decoders[0].count(DEC_PDX, -1, from_half, ALL_TIME);
  $display("tb_hbmc: %0d power-down exits during the sweep", exits);
  if (exits == 0) tb_fail("the channel never left power-down for a deskew window");
  apb.write(REG_PWR_IDLE, 0);
endtask

// A controller reset while read and write DBI are on, so that RESET_n clears
// both DBIac states of the device. The lines written before the reset are
// read back after it with DBI on again, and new writes follow, whose DBI the
// channel model checks against its cleared write state.
task automatic test_points_dbi_reset();
  bit [AXI_ADDR_BITS-1:0] addr[16];
  reset_dut();
  init_zeroed(4096);
  foreach (addr[n]) addr[n] = dram_addr(n % 2, n % 8, 1 + n / 8, n % 4);
  update_channel(0, standard_timing(), 8'h03);
  foreach (addr[n]) void'(write_line(n % 2, addr[n], n % 4));
  foreach (addr[n]) void'(read_line(n % 2, addr[n], n % 4));
  wait_idle(20_000, "traffic before the reset");
  repeat (100) @(posedge clk);

  reset_dut();
  init_controller(0, 4096);
  update_channel(0, standard_timing(), 8'h03);
  foreach (addr[n]) void'(read_line(n % 2, addr[n], n % 4));
  wait_idle(20_000, "reads after the reset");
  foreach (addr[n]) void'(write_line(n % 2, addr[n], n % 4));
  foreach (addr[n]) void'(read_line(n % 2, addr[n], n % 4));
  wait_idle(20_000, "traffic after the reset");
endtask

// A deskew sweep with write DPAR on in which group T1 has a write eye of its
// own, so that some windows write T1 off its eye while the other groups are
// on theirs. The device then sees DPAR errors and raises DERR, which the
// controller must not log for frames sent on sweep codes. With every group
// on one eye, all pins of an off-eye write are received low together and
// their parity stays even, so the device would raise no DERR.
task automatic test_points_deskew_dpar();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  int derr_before;
  int derr_after;
  int derr_cycles;
  bit counting;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  update_channel(0, standard_timing(), 8'h30);
  enable_train_row(0, TRAIN_ROW);
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  eyes[0][1] = make_eye(20, 40, 24, 50);
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};

  err_count(EVT_DERR, derr_before);
  derr_cycles = 0;
  counting = 1;
  fork
    while (counting) begin
      @(posedge clk);
      if (counting && phy_derr[0] != '0) derr_cycles++;
    end
  join_none
  deskew_round(32'h1, sweep, eyes, 256, 16, 1, "T1 on its own write eye, DPAR on");
  counting = 0;
  err_count(EVT_DERR, derr_after);
  $display("tb_hbmc: %0d cycles with DERR during the sweep, %0d DERR events logged", derr_cycles,
           derr_after - derr_before);
  if (derr_cycles == 0) tb_fail("the device raised no DERR during the sweep");
  if (derr_after != derr_before)
    tb_fail($sformatf("%0d DERR events logged for frames on sweep codes", derr_after - derr_before
            ));
endtask
