// Review cases of the ARFM change, the read DBI mirror and the power-up wait

// ---------------------------------------------------------------------------
// A second ARFM request while a change runs

// Each phase requests level A, then level B a swept number of cycles later,
// so that B arrives in the drain, between the MR8 writes of the channels, or
// after the commit. Every channel must write MR8 with A and then with B. The
// sweep starts 20 cycles before the first MR8 of a change made alone.
localparam int ARFM_RETARGET_PHASES = 40;
localparam int ARFM_RETARGET_STEP = 3;
localparam int ARFM_RETARGET_LEAD = 20;

// RAA left on one bank of the last channel, so the drain has work
task automatic arfm_retarget_hammer(int phase);
  int target;
  target = NUM_PORTS - 1;
  for (int n = 0; n < 2; n++)
    do_burst(make_burst(target, 0, 1, dram_addr(target, 7, (phase + n) % 4, 0), 0));
endtask

// Cycle of the first MR8 on any channel from the log indexes given, or -1
function automatic longint first_mr8_cycle(int start[NUM_CHANNELS]);
  longint first;
  first = -1;
  foreach (channels[c])
  for (int k = start[c]; k < decoders[c].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[c].log[k];
    if (e.kind != DEC_MRS || e.mr_addr != 8) continue;
    if (first < 0 || e.half / HALVES_PER_CYCLE < first) first = e.half / HALVES_PER_CYCLE;
  end
  return first;
endfunction

function automatic string level_list(int levels[$]);
  string text;
  text = "";
  foreach (levels[n]) text = {text, (n == 0) ? "" : " ", $sformatf("%0d", levels[n])};
  return text;
endfunction

task automatic test_arfm_retarget();
  int first_level[3] = '{2, 1, 3};
  int second_level[3] = '{3, 2, 1};
  int before_mr8;
  int after_mr8;
  int calibration_start[NUM_CHANNELS];
  longint request_cycle;
  int to_mr8;
  int gap_base;
  foreach (channels[c]) begin
    channels[c].set_device_rfm(1, 1);
    for (int n = 0; n < 4; n++) channels[c].set_raa_level(n, 8, 24, 8);
  end
  reset_dut();
  for (int n = 0; n < 4; n++) apb.write(REG_RAA_LEVEL0 + 16'(4 * n), 32'h0008_1808);
  apb.write(REG_REFRESH, refresh_value(0, 4, 1, 1, 1));
  init_zeroed(4096);
  before_mr8 = 0;
  after_mr8 = 0;

  // One change alone, to level 3
  arfm_retarget_hammer(0);
  foreach (channels[c]) calibration_start[c] = decoders[c].log.size();
  apb.write(REG_ARFM, 32'h103);
  request_cycle = cycle;
  wait_busy_done(STATUS_ARFM_BUSY, 100_000, "ARFM change alone");
  to_mr8 = int'(first_mr8_cycle(calibration_start) - request_cycle);
  $display("tb_hbmc: a change alone writes its first MR8 %0d cycles after the request and ends within %0d",
           to_mr8, cycle - request_cycle);
  if (to_mr8 < 0) tb_fail("no MR8 in the change made alone");
  gap_base = (to_mr8 > ARFM_RETARGET_LEAD) ? to_mr8 - ARFM_RETARGET_LEAD : 0;

  for (int phase = 0; phase < ARFM_RETARGET_PHASES; phase++) begin
    int level_a;
    int level_b;
    int gap;
    int start[NUM_CHANNELS];
    longint second_cycle;
    longint first_mr8;
    level_a = first_level[phase%3];
    level_b = second_level[phase%3];
    gap = gap_base + ARFM_RETARGET_STEP * phase;
    arfm_retarget_hammer(phase + 1);

    foreach (channels[c]) start[c] = decoders[c].log.size();
    apb.write(REG_ARFM, 32'h100 | 32'(level_a));
    repeat (gap) @(posedge clk);
    apb.write(REG_ARFM, 32'h100 | 32'(level_b));
    second_cycle = cycle;
    wait_busy_done(STATUS_ARFM_BUSY, 100_000, "ARFM change");

    first_mr8 = first_mr8_cycle(start);
    foreach (channels[c]) begin
      int levels[$];
      for (int k = start[c]; k < decoders[c].log.size(); k++) begin
        cmd_entry_t e;
        e = decoders[c].log[k];
        if (e.kind == DEC_MRS && e.mr_addr == 8) levels.push_back((e.mr_op >> 4) & 3);
      end
      if (levels.size() != 2 || levels[0] != level_a || levels[1] != level_b)
        tb_fail($sformatf(
                "phase %0d, B %0d cycles after A: channel %0d wrote MR8 levels (%s), want (%0d %0d)",
                phase,
                gap,
                c,
                level_list(levels),
                level_a,
                level_b
                ));
      if (channels[c].mr_value(8) [5:4] != 2'(level_b))
        tb_fail($sformatf("phase %0d: channel %0d ends at level %0d, want %0d", phase, c,
                          channels[c].mr_value(8) [5:4], level_b));
    end
    if (first_mr8 >= 0 && second_cycle > first_mr8) after_mr8++;
    else before_mr8++;
  end
  $display("tb_hbmc: %0d phases, second request before the first MR8 in %0d, after it in %0d",
           ARFM_RETARGET_PHASES, before_mr8, after_mr8);
  if (before_mr8 == 0 || after_mr8 == 0)
    tb_fail("the sweep did not place the second request on both sides of the first MR8");
  wait_idle(20_000);
endtask

// ---------------------------------------------------------------------------
// Read DBI mirror

// DBI events and ECC corrections logged since the counts given
task automatic check_dbi_quiet(int dbi_before, int corrected_before, string what);
  int dbi_after;
  int corrected_after;
  bit [31:0] status;
  err_count(EVT_DBI, dbi_after);
  err_count(EVT_ECC_CORR, corrected_after);
  apb.read(REG_IRQ_STATUS, status);
  $display("tb_hbmc: %s: %0d DBI events, %0d ECC corrections", what, dbi_after - dbi_before,
           corrected_after - corrected_before);
  if (dbi_after != dbi_before)
    tb_fail($sformatf("%s: %0d DBI events logged", what, dbi_after - dbi_before));
  if (status[EVT_DBI]) tb_fail($sformatf("%s: IRQ_STATUS %h has the DBI bit", what, status));
  if (corrected_after != corrected_before)
    tb_fail($sformatf("%s: %0d ECC corrections", what, corrected_after - corrected_before));
endtask

// Read and write DBI on. Four lines per port are written and read, every
// channel enters self-refresh through SR_IDLE, and the same lines are read
// again, which wakes the channels. The device starts the first read after
// SRX from a cleared DBIac state.
task automatic test_dbi_srx();
  bit [AXI_ADDR_BITS-1:0] addr[4];
  int dbi_before;
  int corrected_before;
  reset_dut();
  init_zeroed(4096);
  update_all_channels(standard_timing(), MR0_READ_DBI | MR0_WRITE_DBI);
  // AR and AW are not ordered against each other, so the reads wait for the
  // writes' responses and return the written lines
  foreach (masters[p]) begin
    foreach (addr[n]) addr[n] = dram_addr(p, 2 * n + 1, n, n);
    foreach (addr[n]) void'(write_line(p, addr[n], n));
  end
  wait_idle(20_000, "writes before self-refresh");
  foreach (masters[p]) begin
    foreach (addr[n]) addr[n] = dram_addr(p, 2 * n + 1, n, n);
    foreach (addr[n]) void'(read_line(p, addr[n], n));
  end
  wait_idle(20_000, "reads before self-refresh");
  err_count(EVT_DBI, dbi_before);
  err_count(EVT_ECC_CORR, corrected_before);

  apb.write(REG_PWR_IDLE, pwr_idle_value(30, 1));
  wait_all_power(MODEL_SELF_REFRESH, 6000, "self-refresh after SR_IDLE");
  apb.write(REG_PWR_IDLE, 0);
  foreach (masters[p]) begin
    foreach (addr[n]) addr[n] = dram_addr(p, 2 * n + 1, n, n);
    foreach (addr[n]) void'(read_line(p, addr[n], n));
  end
  wait_idle(20_000, "reads after self-refresh");
  foreach (channels[c])
    if (decoders[c].find(DEC_SRX, -1, -1, 0) < 0) tb_fail($sformatf("channel %0d: no SRX", c));
  check_dbi_quiet(dbi_before, corrected_before, "reads after SRX");
endtask

// Read and write DBI on. Four lines per port are written with random data
// and read on codes 20 and 37, which lie in the eyes. The codes go back to 0,
// and a deskew sweep over codes 0 to 63 against read eyes of 24 to 50 ends on
// reads sampled off the eye, then loads 20 and 37 again. The four lines are
// read back with no write between.
task automatic test_dbi_train();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  int on_eye_write[DESKEW_GROUPS];
  int on_eye_read[DESKEW_GROUPS];
  int zero[DESKEW_GROUPS];
  int dbi_before;
  int corrected_before;
  int start[NUM_CHANNELS];
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  deskew_write_dbi = 1;
  deskew_read_dbi = 1;
  foreach (channels[c]) channels[c].set_read_eye_stuck(1);
  update_all_channels(standard_timing(), MR0_READ_DBI | MR0_WRITE_DBI);
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  foreach (on_eye_write[g]) begin
    on_eye_write[g] = 20;
    on_eye_read[g] = 37;
    zero[g] = 0;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_port_eyes(p, eyes[p]);
    write_deskew_codes(p, on_eye_write, on_eye_read);
  end
  // A write is answered before it reaches the device, and a read after it
  // need not wait for it either, so we wait for the eight WR bursts of each
  // PC on the pins before the codes go back to 0
  foreach (channels[c]) start[c] = decoders[c].log.size();
  foreach (masters[p])
  for (int n = 0; n < 4; n++) void'(write_line(p, dram_addr(p, 2 + n, 2, n), n));
  wait_idle(20_000, "writes before the sweep");
  wait_write_bursts(start, 8, "writes before the sweep");
  foreach (masters[p])
  for (int n = 0; n < 4; n++) void'(read_line(p, dram_addr(p, 2 + n, 2, n), n));
  wait_idle(20_000, "reads before the sweep");
  for (int p = 0; p < NUM_PORTS; p++) begin
    write_deskew_codes(p, zero, zero);
    enable_train_row(p, TRAIN_ROW);
  end
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  deskew_round(all_ports_mask(), sweep, eyes, 256, 16, 1, "sweep with DBI on");
  err_count(EVT_DBI, dbi_before);
  err_count(EVT_ECC_CORR, corrected_before);

  foreach (masters[p])
  for (int n = 0; n < 4; n++) void'(read_line(p, dram_addr(p, 2 + n, 2, n), n));
  wait_idle(20_000, "reads after the sweep");
  check_dbi_quiet(dbi_before, corrected_before, "host reads after the sweep");
endtask

// ---------------------------------------------------------------------------
// Power-up wait

// T_POWER_UP set to 1500 cycles before INIT_REQ: the first MRS of every
// channel comes at least that long after its RESET_n release, and not much
// later
localparam int POWER_UP_PROGRAMMED = 1500;
localparam int POWER_UP_SLACK = 24;

task automatic test_pwr_up_wait();
  longint release_cycle[NUM_CHANNELS];
  bit [31:0] value;
  bit released;
  reset_dut();
  apb.read(REG_T_POWER_UP, value);
  if (value != 200) tb_fail($sformatf("T_POWER_UP resets to %0d, want 200", value));
  apb.write(REG_T_POWER_UP, POWER_UP_PROGRAMMED);
  apb.read(REG_T_POWER_UP, value);
  if (value != POWER_UP_PROGRAMMED)
    tb_fail($sformatf("T_POWER_UP reads %0d after a write of %0d", value, POWER_UP_PROGRAMMED));

  foreach (release_cycle[c]) release_cycle[c] = -1;
  fork
    begin
      released = 0;
      while (!released) begin
        @(posedge clk);
        released = 1;
        foreach (release_cycle[c]) begin
          if (phy_reset_n[c] && release_cycle[c] < 0) release_cycle[c] = cycle;
          if (release_cycle[c] < 0) released = 0;
        end
      end
    end
  join_none
  init_zeroed(4096);

  foreach (channels[c]) begin
    int k;
    longint mrs_cycle;
    k = decoders[c].find(DEC_MRS, -1, -1, 0);
    if (k < 0 || release_cycle[c] < 0) begin
      tb_fail($sformatf("channel %0d: no RESET_n release or no MRS", c));
      continue;
    end
    mrs_cycle = decoders[c].log[k].half / HALVES_PER_CYCLE;
    $display("tb_hbmc: channel %0d: RESET_n released in cycle %0d, first MRS in cycle %0d", c,
             release_cycle[c], mrs_cycle);
    if (mrs_cycle - release_cycle[c] < POWER_UP_PROGRAMMED ||
        mrs_cycle - release_cycle[c] > POWER_UP_PROGRAMMED + POWER_UP_SLACK)
      tb_fail($sformatf("channel %0d: first MRS %0d cycles after the release, want %0d to %0d", c,
                        mrs_cycle - release_cycle[c], POWER_UP_PROGRAMMED,
                        POWER_UP_PROGRAMMED + POWER_UP_SLACK));
  end

  // Traffic after the longer power-up
  do_burst(make_burst(0, 1, 1, dram_addr(0, 3, 40, 0), 0));
  do_burst(make_burst(0, 0, 1, dram_addr(0, 3, 40, 0), 0));
endtask
