// Device error outputs in the error logs

task automatic check_error_log(int event_class, int want_count, bit [31:0] want_last, string what);
  int count;
  bit [31:0] last;
  err_count(event_class, count);
  apb.read(reg_err_last(event_class), last);
  if (count != want_count)
    tb_fail($sformatf("%s: class %0d count %0d, expected %0d", what, event_class, count, want_count
            ));
  if (last != want_last)
    tb_fail($sformatf("%s: class %0d LAST %h, expected %h", what, event_class, last, want_last));
endtask

// SEV codes 1 to 3 on one burst of a line read on each port, and AERR
// patterns on the channel with CA parity on. Each SEV line counts once and
// LAST holds the port, the code and the DRAM line address under the default
// map. Each cycle with AERR counts once and LAST holds the channel and the
// AERR bits per CK.
task automatic test_error_log();
  int sev_count;
  int aerr_count;
  bit [31:0] status;
  bit [2:0] patterns[] = '{3'b001, 3'b010, 3'b100, 3'b101, 3'b111};
  reset_dut();
  init_zeroed(4096);
  update_all_channels(standard_timing(), 8'h40);
  foreach (masters[p])
    for (int n = 0; n < 8; n++) do_burst(make_burst(p, 1, AXI_ID_BITS'(n), 32'(n * 64), 0));
  check_error_log(EVT_SEV, 0, 0, "before injection");

  // SEV on the first burst read after each injection
  sev_count = 0;
  foreach (masters[p]) begin
    for (int n = 0; n < 6; n++) begin
      longint unsigned addr;
      int code;
      dram_line_t line;
      addr = 64 * (3 * n + p) % 512;
      code = 1 + n % 3;
      line = model.maps[p].map_line(addr >> LINE_OFFSET_BITS);
      channels[p/2].inject_sev(p % 2, code, 1);
      do_burst(make_burst(p, 0, AXI_ID_BITS'(n), AXI_ADDR_BITS'(addr), 0));
      repeat (4) @(posedge clk);
      sev_count++;
      check_error_log(EVT_SEV, sev_count, {1'b0, 3'(p), 1'b0, 2'(code), 25'(line)}, $sformatf(
                      "SEV code %0d on port %0d line %h", code, p, addr));

      // A clean read leaves the log alone
      do_burst(make_burst(p, 0, AXI_ID_BITS'(n), AXI_ADDR_BITS'(addr + 64), 0));
      repeat (4) @(posedge clk);
      check_error_log(EVT_SEV, sev_count, {1'b0, 3'(p), 1'b0, 2'(code), 25'(line)},
                      "clean read after SEV");
    end
  end

  // AERR of one cycle at a time, with reads and writes running
  aerr_count = 0;
  check_error_log(EVT_AERR, 0, 0, "before AERR injection");
  foreach (patterns[k]) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      foreach (masters[p]) begin
        void'(read_line(p, 32'(64 * k), 1));
        void'(write_line(p, 32'(64 * (k + 8)), 2));
      end
      @(negedge clk);
      channels[c].inject_aerr(patterns[k]);
      repeat (10) @(posedge clk);
      aerr_count++;
      check_error_log(EVT_AERR, aerr_count, {1'b0, 3'(c), 25'd0, patterns[k]}, $sformatf(
                      "AERR %b on channel %0d", patterns[k], c));
    end
  end
  wait_idle(20_000);

  apb.read(REG_IRQ_STATUS, status);
  if (!status[EVT_SEV] || !status[EVT_AERR])
    tb_fail($sformatf("IRQ_STATUS %h lacks the SEV or AERR bit", status));
endtask
