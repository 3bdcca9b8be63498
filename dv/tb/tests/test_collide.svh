// Review cases of line collisions: dense same-line traffic with exclusive
// accesses, partial writes and narrow beats, alone and across power,
// reconfiguration and ARFM events

// ---------------------------------------------------------------------------
// Dense collisions on a few lines

// Random bursts of both ports over +LINES lines (16 by default), so that
// nearly every write merges, waits behind an older entry of its line or
// needs an RMW fill, and reads meet writes in flight. FIXED write bursts
// are cut to one beat unless +FIXED=1 is given. +MAX_LEN sets the longest
// INCR burst (4 beats by default), and +READY_PCT the share of cycles with
// RREADY and BREADY high (60 by default). +PER_BANK=1 selects REFpb,
// +REFI sets tREFI in CK and +DESKEW=1 runs periodic deskew windows.
task automatic collide_submit(int count, int lines, int ids, int lock_pct, bit keep_fixed,
                              int max_len = 4);
  for (int n = 0; n < count; n++) begin
    foreach (masters[p]) begin
      axi_burst b;
      b = random_burst(p, $urandom_range(99) < 50, 0, lines * LINE_BYTES, ids, max_len);
      if (b.burst == AXI_BURST_FIXED && !keep_fixed) begin
        b.len = 0;
        while (b.wdata.size() > 1) begin
          void'(b.wdata.pop_back());
          void'(b.wstrb.pop_back());
        end
      end
      if ($urandom_range(99) < lock_pct) begin
        b.lock = 1;
        if (b.is_write) b.fill_random(1);
      end
      masters[p].submit(b);
    end
  end
endtask

// Periodic deskew windows on row 3, outside the lines of the traffic, with
// every eye wide enough for the codes in use
task automatic collide_deskew_start();
  group_eye_t eyes[DESKEW_GROUPS];
  deskew_sweep_t sweep;
  train_model_setup();
  foreach (eyes[g]) eyes[g] = make_eye(0, 40, 0, 45);
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_port_eyes(p, eyes);
    enable_train_row(p, 3);
  end
  sweep = '{low: 0, high: 60, step: 4, coarse: 16};
  set_deskew_sweep(sweep, 128, 64);
  apb.write(REG_DESKEW_INTERVAL, 1500);
  apb.write(REG_TRAIN_CTRL, all_ports_mask() << TRAIN_DESKEW_REQ_SHIFT);
endtask

task automatic collide_setup();
  int ready_pct;
  int refi_ck;
  ready_pct = 60;
  void'($value$plusargs("READY_PCT=%d", ready_pct));
  reset_dut();
  init_zeroed(4096);
  if ($test$plusargs("PER_BANK=1")) apb.write(REG_REFRESH, 1);
  if ($value$plusargs("REFI=%d", refi_ck)) refi_commit(refi_ck);
  if ($test$plusargs("DESKEW=1")) collide_deskew_start();
  foreach (masters[p]) begin
    masters[p].set_backpressure(10, ready_pct, 12, p % 2);
    masters[p].w_idle_pct = 30;
  end
endtask

task automatic test_review_collide();
  int bursts;
  int lines;
  int lock_pct;
  int max_len;
  bit keep_fixed;
  bursts = 400;
  max_len = 4;
  lines = 16;
  lock_pct = 40;
  keep_fixed = $test$plusargs("FIXED=1");
  void'($value$plusargs("BURSTS=%d", bursts));
  void'($value$plusargs("LINES=%d", lines));
  void'($value$plusargs("LOCK_PCT=%d", lock_pct));
  void'($value$plusargs("MAX_LEN=%d", max_len));
  collide_setup();
  collide_submit(bursts, lines, 6, lock_pct, keep_fixed, max_len);
  wait_idle(200 * bursts + 20_000, "collisions");
  if ($test$plusargs("DESKEW=1")) begin
    apb.write(REG_DESKEW_INTERVAL, 0);
    wait_train_idle(200_000, "last deskew sweep");
  end
endtask

// ---------------------------------------------------------------------------
// Collisions across power, reconfiguration and ARFM events

// Rounds of collisions over 32 lines, each followed by an update of channel
// 0, a self-refresh request, an ARFM change or nothing, with power-down
// after 24 idle cycles. +WL_GAP sets RL - WL in the updates (8 by default,
// as in the standard set), and with it tRTW.
task automatic test_review_collide_events();
  int rounds;
  int wl_gap;
  rounds = 12;
  wl_gap = 8;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("WL_GAP=%d", wl_gap));
  collide_setup();
  apb.write(REG_PWR_IDLE, pwr_idle_value(24, 0));
  for (int r = 0; r < rounds; r++) begin
    int action;
    int rl;
    collide_submit(20 + $urandom_range(40), 32, 6, 30, 0);
    repeat ($urandom_range(200)) @(posedge clk);
    action = $urandom_range(3);
    $display("tb_hbmc: collisions round %0d, event %0d at cycle %0d", r, action, cycle);
    case (action)
      0: begin
        rl = 16 + $urandom_range(2);
        update_channel(0, timing_with_latency(rl, rl - wl_gap), 8'h00);
      end
      1: begin
        power_request(all_channels(), 0);
        repeat ($urandom_range(300)) @(posedge clk);
        power_request(0, all_channels());
      end
      2: apb.write(REG_ARFM, 32'h100);
      default: ;
    endcase
    if ($urandom_range(1)) wait_idle(100_000, "collisions round");
  end
  wait_idle(200_000, "collisions");
endtask
