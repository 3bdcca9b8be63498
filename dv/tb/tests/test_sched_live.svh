// Scheduling and other live registers written under random traffic

int live_bg_aware_changes;
int live_bg_aware_last;

// One write to a register that software may change while traffic runs.
// SCHED0 comes up in half of the writes, with BG_AWARE drawn each time.
task automatic write_live_register();
  int choice;
  int bg_aware;
  int age_cap;
  int idle_close;
  int wr_high;
  int wr_low;
  choice = $urandom_range(9);
  bg_aware = $urandom_range(1);
  age_cap = $urandom_range(255, 16);
  idle_close = $urandom_range(255);
  wr_high = $urandom_range(3 * QUEUE_DEPTH / 4, QUEUE_DEPTH / 2);
  wr_low = $urandom_range(QUEUE_DEPTH / 4, 1);

  if (choice < 5) begin
    if (bg_aware != live_bg_aware_last) live_bg_aware_changes++;
    live_bg_aware_last = bg_aware;
    apb.write(REG_SCHED0, (32'(bg_aware) << 16) | (32'(idle_close) << 8) | 32'(age_cap));
  end else if (choice == 5) begin
    apb.write(REG_SCHED1, (32'(wr_low) << 16) | 32'(wr_high));
  end else if (choice == 6) begin
    apb.write(REG_REFRESH, refresh_value($urandom_range(1), $urandom_range(8, 1), 0, 0, 0));
  end else if (choice == 7) begin
    apb.write(REG_DESKEW_LENGTH, $urandom_range(4095, 64));
  end else if (choice == 8) begin
    apb.write(REG_DESKEW_GAP, $urandom_range(65535));
  end else begin
    apb.write(REG_IRQ_ENABLE, $urandom());
  end
endtask

// Random single-line reads and writes on 3 rows of 3 banks per port from
// the reset values, while a random register of the live set is written
// every few cycles. +CYCLES sets the length of the traffic.
task automatic test_sched_live();
  int banks[NUM_PORTS][$];
  int rows[NUM_PORTS][$];
  int run_cycles;
  int writes;
  int alarms;
  longint start;
  bit feeding;

  run_cycles = 3000;
  void'($value$plusargs("CYCLES=%d", run_cycles));
  reset_dut();
  init_zeroed(-1);
  foreach (masters[p]) begin
    masters[p].set_backpressure(5, 85, 2, 0);
    while (banks[p].size() < 3) begin
      int bank;
      bank = $urandom_range(build_banks() - 1);
      if (!(bank inside {banks[p]})) banks[p].push_back(bank);
    end
    while (rows[p].size() < 3) begin
      int row;
      row = $urandom_range(32767);
      if (!(row inside {rows[p]})) rows[p].push_back(row);
    end
  end

  start = cycle;
  feeding = 1;
  writes = 0;
  live_bg_aware_changes = 0;
  live_bg_aware_last = 1;
  fork
    while (feeding) begin
      foreach (masters[p])
      if (masters[p].in_flight() < QUEUE_DEPTH) begin
        bit [AXI_ADDR_BITS-1:0] addr;
        addr = dram_addr(p, banks[p][$urandom_range(2)], rows[p][$urandom_range(2)],
                         $urandom_range(15));
        if ($urandom_range(99) < 40) void'(write_line(p, addr, $urandom_range(7)));
        else void'(read_line(p, addr, $urandom_range(7)));
      end
      @(posedge clk);
      if (cycle - start >= run_cycles) feeding = 0;
    end

    while (feeding) begin
      write_live_register();
      writes++;
      repeat ($urandom_range(8)) @(posedge clk);
    end
  join

  wait_idle(40_000, "random traffic under register writes");
  print_row_bus("live registers", start, cycle);
  $display("tb_hbmc: %0d register writes under traffic, BG_AWARE changed %0d times", writes,
           live_bg_aware_changes);
  if (live_bg_aware_changes < 10)
    tb_fail($sformatf("BG_AWARE changed only %0d times", live_bg_aware_changes));
  err_count(EVT_REFRESH_ALARM, alarms);
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
endtask
