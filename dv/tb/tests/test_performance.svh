// Latency, acceptance runs and the MRS-only update under load

function automatic int latency_limit(int rl);
  return (rl + 2) / 3 + 12;
endfunction

// Row-bus figures of every channel between two cycles
function automatic void print_row_bus(string label, longint from_cycle, longint to_cycle);
  foreach (decoders[c]) begin
    row_bus_monitor monitor;
    monitor = new();
    monitor.collect(decoders[c], from_cycle * HALVES_PER_CYCLE, to_cycle * HALVES_PER_CYCLE);
    monitor.print(label, c, channel_timing[c].rrd, channel_timing[c].faw);
  end
endfunction

// Whether the PC of a port saw an ACT, a PRE or a refresh from a log index on
function automatic bit row_touched(int port, int from_index);
  for (int k = from_index; k < decoders[port/2].log.size(); k++)
    if (decoders[port/2].log[k].pc == port % 2 &&
        decoders[port/2].log[k].kind inside {DEC_ACT, DEC_PREPB, DEC_PREAB, DEC_REFAB, DEC_REFPB})
      return 1'b1;
  return 1'b0;
endfunction

// Idle page-hit read: AR handshake to first R beat at RL from +RL
task automatic test_latency();
  int rl;
  int wl;
  int worst;
  int samples;
  rl = 16;
  void'($value$plusargs("RL=%d", rl));
  wl = (rl < 8) ? rl : 8;
  reset_dut();
  init_controller();
  if (rl != 16) update_all_channels(timing_with_latency(rl, wl), 8'h00);
  worst   = 0;
  samples = 0;
  for (int s = 0; s < 8; s++) begin
    int p;
    axi_burst first;
    axi_burst hit;
    int from_index;
    p = s % 2;
    first = make_burst(p, 0, 1, dram_addr(p, 3, 40 + s, 1), 0);
    do_burst(first);
    repeat (60) @(posedge clk);
    from_index = decoders[0].log.size();
    hit = make_burst(p, 0, 2, dram_addr(p, 3, 40 + s, 1), 0);
    do_burst(hit);
    if (row_touched(p, from_index)) continue;
    samples++;
    if (hit.t_first_data - hit.t_addr > worst) worst = int'(hit.t_first_data - hit.t_addr);
  end
  print_row_bus("page hits", 0, cycle);
  $display("tb_hbmc: idle page-hit read latency at RL %0d: %0d cycles, limit %0d (%0d samples)",
           rl, worst, latency_limit(rl), samples);
  if (samples == 0) tb_fail("no sample found the row still open");
  if (worst > latency_limit(rl))
    tb_fail($sformatf(
            "page-hit latency %0d cycles at RL %0d, limit %0d", worst, rl, latency_limit(rl)));
endtask

// Queue probe of channel 0: the row candidate per PC, whether it was
// granted, and the queue and window occupancy, counted while row_monitor_on
// is set. These figures explain a result; they check nothing.
bit row_monitor_on;
longint row_monitor_cycles;
longint row_offered[2];
longint row_granted[2];
longint read_queue_sum[2];
longint window_sum[2];

// The netlist of a gate-level run has none of these signals, so the probe
// is left out there and its figures stay zero.
`ifndef CHW_GATE_LEVEL
for (genvar pc = 0; pc < 2; pc++) begin : g_row_monitor
  always @(posedge clk) begin
    if (row_monitor_on) begin
      if (pc == 0) row_monitor_cycles++;
      if (u_dut.g_channel[0].u_channel.g_pc[pc].u_txq.txq_pack_row_cand.valid) row_offered[pc]++;
      if (u_dut.g_channel[0].u_channel.g_pc[pc].u_txq.pack_txq_row_grant) row_granted[pc]++;
      read_queue_sum[pc] += u_dut.g_channel[0].u_channel.g_pc[pc].u_txq.u_rdq.count;
      window_sum[pc] += $countones(u_dut.g_channel[0].u_channel.g_pc[pc].u_txq.u_window.slot_valid_q);
    end
  end
end
`endif

// Row candidate and occupancy figures of channel 0's queues
function automatic void row_candidate_report();
  longint cycles;
  cycles = (row_monitor_cycles > 0) ? row_monitor_cycles : 1;
  for (int pc = 0; pc < 2; pc++) begin
    $display("tb_hbmc: row bus, PC %0d: candidate offered %0.1f%%, granted %0.1f%%, waiting %0.1f%% of cycles",
             pc, 100.0 * row_offered[pc] / cycles, 100.0 * row_granted[pc] / cycles,
             100.0 * (row_offered[pc] - row_granted[pc]) / cycles);
    $display("tb_hbmc: row bus, PC %0d: %0.1f reads queued and %0.2f requests in the window on average",
             pc, real'(read_queue_sum[pc]) / cycles, real'(window_sum[pc]) / cycles);
  end
endfunction

// Writes random data to every line a run may read, ahead of its warm-up, so
// that each read beat has an expected value and a wrong line or column shows
task automatic preload_read_lines(longint unsigned targets[NUM_PORTS][$]);
  int unclean;
  int debt;
  int waited;
  foreach (masters[p]) begin
    masters[p].set_backpressure(0, 100, 0, 0);
    for (int n = 0; n < targets[p].size(); n++)
      masters[p].submit(
          make_burst(p, 1, n % 16, AXI_ADDR_BITS'(targets[p][n] << LINE_OFFSET_BITS), 0));
  end
  wait_idle(200_000, "preload of the read lines");

  // The writes leave refresh postponed, which a start right after
  // initialization does not have. The idle controller pays it before the
  // warm-up, so that the window is charged no refresh of the preload.
  debt = worst_debt_now();
  waited = 0;
  while (worst_debt_now() > 0 && waited < 50_000) begin
    @(posedge clk);
    waited++;
  end
  if (worst_debt_now() > 0)
    tb_fail($sformatf("refresh debt %0d after the preload and %0d idle cycles", worst_debt_now(),
                      waited));

  unclean = 0;
  foreach (targets[p])
    for (int n = 0; n < targets[p].size(); n++)
      for (int h = 0; h < 2; h++)
        if (model.half_state(p, 2 * targets[p][n] + h) != HALF_CLEAN) unclean++;
  $display(
      "tb_hbmc: preload of %0d lines per port ended at cycle %0d, refresh debt %0d paid in %0d cycles, %0d bursts left unknown",
      targets[0].size(), cycle, debt, waited, unclean);
  if (unclean != 0)
    tb_fail($sformatf("%0d bursts unknown to the reference model after the preload", unclean));
endtask

// Every read beat of a run must be clean: OKAY and not poisoned. The
// reference model compares the data of each beat as it arrives.
function automatic void check_read_responses(string label, axi_burst reads[NUM_PORTS][$]);
  int beats;
  int bad;
  beats = 0;
  bad = 0;
  foreach (reads[p])
    for (int n = 0; n < reads[p].size(); n++)
      for (int i = 0; i < reads[p][n].rresp.size(); i++) begin
        beats++;
        if (reads[p][n].rresp[i] != AXI_RESP_OKAY || reads[p][n].ruser[i]) begin
          if (bad == 0)
            $display("tb_hbmc: %s: first bad beat %0d of %s, RRESP %0d RUSER %0d", label, i,
                     reads[p][n].describe(), reads[p][n].rresp[i], reads[p][n].ruser[i]);
          bad++;
        end
      end
  $display("tb_hbmc: %s: %0d read beats, %0d SLVERR or poisoned", label, beats, bad);
  if (beats == 0) tb_fail($sformatf("%s: no read beat returned", label));
  if (bad != 0) tb_fail($sformatf("%s: %0d read beats SLVERR or poisoned", label, bad));
endfunction

// Keeps every port's read queue full with 64 B reads from a generator. The
// lines are written first, and the count must stay above what the window
// can read.
task automatic measure_reads(bit sequential, int warmup, int window, int lines,
                             output real lines_per_ck[], output real bus_use[]);
  longint start_ui[NUM_PORTS];
  int start_beats[NUM_PORTS];
  longint window_start;
  longint capacity;
  longint unsigned targets[NUM_PORTS][$];
  axi_burst reads[NUM_PORTS][$];
  string label;
  label = sequential ? "sequential reads" : "random reads";
  capacity = longint'(1) << (23 + SID_BITS);
  lines_per_ck = new[NUM_PORTS];
  bus_use = new[NUM_PORTS];
  foreach (masters[p])
    for (int n = 0; n < lines; n++)
      targets[p].push_back(sequential ? longint'(n) : {$urandom(), $urandom()} % capacity);
  preload_read_lines(targets);

  foreach (masters[p]) begin
    for (int n = 0; n < targets[p].size(); n++) begin
      axi_burst b;
      b = make_burst(p, 0, n % 16, AXI_ADDR_BITS'(targets[p][n] << LINE_OFFSET_BITS), 0);
      reads[p].push_back(b);
      masters[p].submit(b);
    end
  end
  repeat (warmup) @(posedge clk);
  foreach (masters[p]) begin
    start_ui[p] = read_ui_count[p];
    start_beats[p] = masters[p].beats_read;
  end
  window_start = cycle;
  row_monitor_on = 1;
  repeat (window) @(posedge clk);
  row_monitor_on = 0;
  print_row_bus(label, window_start, cycle);
  row_candidate_report();
  foreach (masters[p]) begin
    lines_per_ck[p] = real'(masters[p].beats_read - start_beats[p]) / real'(CK_PER_CYCLE * window);
    bus_use[p] = real'(read_ui_count[p] - start_ui[p]) / real'(UI_PER_CYCLE * window);
  end
  foreach (masters[p]) begin
    masters[p].ar_q.delete();
  end
  wait_idle(50_000, "acceptance run");
  check_read_responses(label, reads);
endtask

// Sequential 64 B reads on both PCs of every channel with REFpb on
task automatic test_perf_sequential();
  real lines_per_ck[];
  real bus_use[];
  reset_dut();
  init_controller();
  apb.write(REG_REFRESH, 32'h40 | REFRESH_PER_BANK);
  // One line a cycle is above the data bus peak of 0.75
  measure_reads(1, 2000, 8000, 10_000, lines_per_ck, bus_use);
  foreach (bus_use[p]) begin
    $display("tb_hbmc: sequential reads, port %0d: data bus %0.1f%% of peak", p,
             100.0 * bus_use[p]);
    if (bus_use[p] < 0.90)
      tb_fail($sformatf("port %0d data bus use %0.1f%%, target 90%%", p, 100.0 * bus_use[p]));
  end
endtask

// Random 64 B reads to random rows against the activate-limited bound
task automatic test_perf_random();
  real lines_per_ck[];
  real bus_use[];
  real bound;
  timing_t t;
  t = standard_timing();
  reset_dut();
  init_controller();
  bound = hbmc_ref_model::act_bound_lines_per_ck(t.rrd, t.faw);
  // Row misses cannot beat the activate bound, so 1000 lines over it keep
  // the queues full
  measure_reads(0, 2000, 8000, int'(bound * CK_PER_CYCLE * 10_000) + 1000, lines_per_ck, bus_use);
  foreach (lines_per_ck[p]) begin
    $display("tb_hbmc: random reads, port %0d: %0.4f lines per CK, %0.1f%% of the bound %0.4f", p,
             lines_per_ck[p], 100.0 * lines_per_ck[p] / bound, bound);
    if (lines_per_ck[p] < 0.9 * bound)
      tb_fail($sformatf(
              "port %0d random reads at %0.1f%% of the activate bound, target 90%%",
              p,
              100.0 * lines_per_ck[p] / bound
              ));
  end
endtask

// An update that only rewrites mode registers, with every port saturated:
// the gap in txq commands around the MRS sequence is the stall
task automatic test_mrs_saturated();
  int start;
  int first_mrs;
  int last_mrs;
  longint last_before;
  longint first_after;
  longint stall;
  longint traffic_start;
  reset_dut();
  init_zeroed(2048);
  foreach (masters[p]) begin
    for (int n = 0; n < 3000; n++) begin
      axi_burst b;
      b = make_burst(p, $urandom_range(1), n % 16,
                     AXI_ADDR_BITS'($urandom_range(2048 - 1) * LINE_BYTES), 0);
      masters[p].submit(b);
    end
  end
  traffic_start = cycle;
  repeat (2000) @(posedge clk);
  start = decoders[0].log.size();

  // An MRS-only change: MR5 holds nothing the controller times by, so the
  // update writes one MR and commits an unchanged timing set
  apb.write(reg_mr(0, 5), 8'h01);
  update_channel(0, standard_timing(), 8'h00);
  repeat (300) @(posedge clk);

  first_mrs = decoders[0].find(DEC_MRS, -1, -1, 0, start);
  last_mrs  = first_mrs;
  for (int k = first_mrs; k >= 0 && k < decoders[0].log.size(); k++)
    if (decoders[0].log[k].kind == DEC_MRS) last_mrs = k;
  if (first_mrs < 0) begin
    tb_fail("no MRS on channel 0 after the update request");
  end else begin
    last_before = -1;
    first_after = -1;
    for (int k = first_mrs - 1; k >= 0; k--) begin
      if (decoders[0].log[k].kind inside {DEC_ACT, DEC_RD, DEC_WR, DEC_PREPB}) begin
        last_before = decoders[0].log[k].half;
        break;
      end
    end
    for (int k = last_mrs + 1; k < decoders[0].log.size(); k++) begin
      if (decoders[0].log[k].kind inside {DEC_ACT, DEC_RD, DEC_WR, DEC_PREPB}) begin
        first_after = decoders[0].log[k].half;
        break;
      end
    end
    stall = (first_after - last_before) / HALVES_PER_CYCLE;
    $display("tb_hbmc: MRS-only update under load: command bus stall %0d cycles", stall);
    if (last_before < 0 || first_after < 0)
      tb_fail("no traffic command on one side of the MRS sequence");
    else if (stall > 60) tb_fail($sformatf("command bus stall %0d cycles, limit 60", stall));
  end
  wait_idle(30_000, "saturated traffic");
  print_row_bus("saturated traffic", traffic_start, cycle);
endtask
