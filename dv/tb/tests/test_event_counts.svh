// Exact event counts of the ECC and address map logs

// ---------------------------------------------------------------------------
// ECC events under streaming reads

localparam longint COUNT_MAX = 16'hFFFF;

function automatic bit [31:0] port_mask_all();
  return (32'(1) << NUM_PORTS) - 1;
endfunction

// Two pins whose flips make every burst uncorrectable. The code is linear and
// a flip adds the same error to every burst, so the zero codeword decides it.
function automatic void uncorrectable_pair(output int first, output int second);
  logic [BURST_UI*DQ_BITS-1:0] data;
  logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
  int position;
  ecc = '0;
  do begin
    first  = $urandom_range(DQ_BITS - 1);
    second = (first + 1 + $urandom_range(DQ_BITS - 2)) % DQ_BITS;
    data   = flip_pin(flip_pin('0, first), second);
  end while (rs_check::classify(
      data, ecc, position
  ) != rs_check::RS_UNCORRECTABLE);
endfunction

// Every port reads the same lines in bursts of 16 lines, all ports at once
// and at full rate. Ports in +SINGLE_PORTS have one failed pin on every
// burst, ports in +DOUBLE_PORTS two (masks in hex). Each burst read from the
// DRAM of a single-pin port is one ECC_CORR event and each burst of a
// double-pin port one ECC_UNCORR event, returned poisoned. The expected counts
// are the bursts that the channel models sent, which must also be two per line
// that the masters read, up to the counters' saturation at 0xFFFF. With +MIX
// every read burst is followed by a write burst of as many other lines.
task automatic test_ecc_count_stream();
  bit [31:0] single_ports;
  bit [31:0] double_ports;
  int lines;
  int rounds;
  bit mix;
  bit [AXI_ADDR_BITS-1:0] write_addr;
  int lines_read[NUM_PORTS];
  longint ui_start[NUM_PORTS];
  longint bursts_sent[NUM_PORTS];
  longint want_corrected;
  longint want_uncorrectable;
  int corrected;
  int uncorrectable;
  bit [31:0] last;
  longint checked_start;

  single_ports = 32'h1;
  double_ports = 32'h0;
  lines = 64;
  rounds = 2;
  void'($value$plusargs("SINGLE_PORTS=%h", single_ports));
  void'($value$plusargs("DOUBLE_PORTS=%h", double_ports));
  void'($value$plusargs("LINES=%d", lines));
  void'($value$plusargs("ROUNDS=%d", rounds));
  mix = $test$plusargs("MIX");
  single_ports &= port_mask_all();
  double_ports &= port_mask_all() & ~single_ports;

  reset_dut();
  init_zeroed(4096);
  write_random_lines(lines);
  check_error_log(EVT_ECC_CORR, 0, 0, "ECC_CORR before the failed pins");
  check_error_log(EVT_ECC_UNCORR, 0, 0, "ECC_UNCORR before the failed pins");

  // Failed pins, held for every burst
  foreach (masters[p]) begin
    if (single_ports[p]) begin
      int pin;
      pin = $urandom_range(RS_SYMBOLS - 1);
      channels[p/2].inject_read_pin(p % 2, pin, -1);
      $display("tb_hbmc: port %0d pin %0d failed", p, pin);
    end else if (double_ports[p]) begin
      int first;
      int second;
      uncorrectable_pair(first, second);
      channels[p/2].inject_read_pin(p % 2, first, -1);
      channels[p/2].inject_read_pin(p % 2, second, -1);
      $display("tb_hbmc: port %0d pins %0d and %0d failed", p, first, second);
    end
  end

  // Streaming reads
  foreach (masters[p]) begin
    lines_read[p] = 0;
    ui_start[p]   = read_ui_count[p];
  end
  checked_start = model.checked_bytes;
  for (int round = 0; round < rounds; round++) begin
    foreach (masters[p]) begin
      for (int n = 0; n < lines; n += 16) begin
        int count;
        count = (lines - n < 16) ? lines - n : 16;
        void'(read_line(
            p, AXI_ADDR_BITS'(longint'(n) << LINE_OFFSET_BITS), (n / 16 + round) % 16, count - 1
        ));
        lines_read[p] += count;
        if (double_ports[p]) model.expect_poison[p] += count;
        if (mix) begin
          write_addr = AXI_ADDR_BITS'(longint'(lines + n) << LINE_OFFSET_BITS);
          masters[p].submit(make_burst(p, 1, AXI_ID_BITS'(n / 16 % 16), write_addr, count - 1));
        end
      end
    end
  end
  wait_idle(40 * lines * rounds + 20_000, "streaming reads");
  repeat (64) @(posedge clk);

  // Expected counts from the bursts on the pins
  want_corrected = 0;
  want_uncorrectable = 0;
  foreach (masters[p]) begin
    bursts_sent[p] = (read_ui_count[p] - ui_start[p]) / BURST_UI;
    if (bursts_sent[p] != 2 * lines_read[p])
      tb_fail($sformatf(
              "port %0d: %0d bursts on the read pins for %0d lines read",
              p,
              bursts_sent[p],
              lines_read[p]
              ));
    if (single_ports[p]) want_corrected += bursts_sent[p];
    if (double_ports[p]) want_uncorrectable += bursts_sent[p];
    if (model.expect_poison[p] != 0)
      tb_fail($sformatf(
              "port %0d: %0d poisoned beats expected but not seen", p, model.expect_poison[p]));
  end
  if (want_corrected > COUNT_MAX) want_corrected = COUNT_MAX;
  if (want_uncorrectable > COUNT_MAX) want_uncorrectable = COUNT_MAX;

  err_count(EVT_ECC_CORR, corrected);
  err_count(EVT_ECC_UNCORR, uncorrectable);
  $display("tb_hbmc: ECC_CORR %0d of %0d bursts, ECC_UNCORR %0d of %0d bursts, %0d bytes compared",
           corrected, want_corrected, uncorrectable, want_uncorrectable,
           model.checked_bytes - checked_start);
  if (corrected != want_corrected)
    tb_fail($sformatf("ECC_CORR count %0d, expected %0d", corrected, want_corrected));
  if (uncorrectable != want_uncorrectable)
    tb_fail($sformatf("ECC_UNCORR count %0d, expected %0d", uncorrectable, want_uncorrectable));
  if (single_ports != 0 && model.checked_bytes == checked_start)
    tb_fail("no read data compared on the corrected ports");

  // LAST names a port of the class
  apb.read(reg_err_last(EVT_ECC_CORR), last);
  if (single_ports != 0 && (last[31] || !single_ports[last[30:28]]))
    tb_fail($sformatf("ERR_LAST0 %h names no port with one failed pin", last));
  apb.read(reg_err_last(EVT_ECC_UNCORR), last);
  if (double_ports != 0 && (last[31] || !double_ports[last[30:28]]))
    tb_fail($sformatf("ERR_LAST1 %h names no port with two failed pins", last));

  foreach (channels[c]) for (int pc = 0; pc < 2; pc++) channels[c].clear_injections(pc);
endtask

// ---------------------------------------------------------------------------
// Address map check of back-to-back requests

localparam int MAP_CHECK_CYCLES = 12;
localparam int MAP_DETAIL = 2;

// DRAM line-address bits 0 and 1 both select the line bit of bit 0
task automatic make_map_illegal(int port);
  bit [31:0] value;
  value = map_sel_reset(0);
  value[15:8] = value[7:0];
  apb.write(reg_port(port, PORT_MAP_SEL), value);
endtask

task automatic make_map_default(int port);
  apb.write(reg_port(port, PORT_MAP_SEL), map_sel_reset(0));
endtask

// Reads ERR_COUNT9 back to back from the return of the last request's write.
// The ports are checked one per cycle in turn, and a port takes one waiting
// request per visit, so the last of a run of requests is reported at most
// MAP_CHECK_CYCLES plus one round of visits per earlier request after that
// write's access cycle, and seen two cycles after that. Every read whose word
// is formed from then on must hold the full count, and a read 300 cycles
// later must hold the same.
task automatic check_map_reports(int base, int want_delta, int requests, bit [31:0] illegal_ports,
                                 string what);
  int deadline;
  longint write_cycle;
  int offset;
  int value;
  int done_offset;
  bit [31:0] raw;
  bit [31:0] last;
  bit late;
  deadline = MAP_CHECK_CYCLES + NUM_PORTS * (requests - 1) + 2;
  write_cycle = cycle;
  done_offset = -1;
  late = 0;
  do begin
    apb.read(reg_err_count(EVT_ILLEGAL_CFG), raw);
    value  = int'(raw[15:0]);

    // The read returns at the edge after its word was formed, before the
    // cycle counter takes that edge
    offset = int'(cycle - write_cycle);
    if (value == base + want_delta && done_offset < 0) done_offset = offset;
    if (!late && (value > base + want_delta ||
                  (offset >= deadline && value != base + want_delta))) begin
      late = 1;
      tb_fail($sformatf(
              "%s: ERR_COUNT9 rose by %0d at cycle %0d after the last request, expected %0d",
              what,
              value - base,
              offset,
              want_delta
              ));
    end
  end while (offset < deadline + 2 * MAP_CHECK_CYCLES);
  if (done_offset >= 0)
    $display(
        "tb_hbmc: %s: ERR_COUNT9 rose by %0d of %0d, complete at cycle %0d after the last request",
        what,
        value - base,
        want_delta,
        done_offset
    );
  else
    $display(
        "tb_hbmc: %s: ERR_COUNT9 rose by %0d of %0d, never complete in %0d cycles",
        what,
        value - base,
        want_delta,
        offset
    );

  repeat (300) @(posedge clk);
  err_count(EVT_ILLEGAL_CFG, value);
  if (value != base + want_delta)
    tb_fail(
        $sformatf(
        "%s: ERR_COUNT9 rose by %0d after 300 cycles, expected %0d", what, value - base, want_delta
        ));
  apb.read(reg_err_last(EVT_ILLEGAL_CFG), last);
  if (last[31] || last[27:0] != MAP_DETAIL || !illegal_ports[last[30:28]])
    tb_fail($sformatf(
            "%s: ERR_LAST9 %h, expected detail %0d and an illegal port", what, last, MAP_DETAIL));
endtask

task automatic wait_updates_done();
  for (int c = 0; c < NUM_CHANNELS; c++) finish_update(c, standard_timing());
endtask

// Every port's map illegal, then requests on consecutive APB accesses: INIT_REQ
// with an UPDATE, one UPDATE alone, two and three UPDATEs. Each illegal port is
// reported once per request. A last case leaves only the highest port illegal,
// so LAST must name it.
task automatic test_map_check_back_to_back();
  bit [31:0] all_channels;
  bit [31:0] status;
  int base;
  int ports;
  ports = NUM_PORTS;
  all_channels = (32'(1) << NUM_CHANNELS) - 1;
  reset_dut();
  foreach (channels[c]) channels[c].set_random_init(0, 1);
  for (int p = 0; p < NUM_PORTS; p++) make_map_illegal(p);
  repeat (MAP_CHECK_CYCLES + 2) @(posedge clk);
  apb.read(REG_MAP_STATUS, status);
  if (status != port_mask_all())
    tb_fail($sformatf("MAP_STATUS %h with every map illegal, expected %h", status, port_mask_all()
            ));
  check_error_log(EVT_ILLEGAL_CFG, 0, 0, "map writes alone");

  // INIT_REQ, then UPDATE
  err_count(EVT_ILLEGAL_CFG, base);
  apb.write(REG_CTRL, CTRL_INIT_REQ | CTRL_ECC_EN);
  apb.write(REG_UPDATE, all_channels);
  check_map_reports(base, 2 * ports, 2, port_mask_all(), "INIT_REQ and UPDATE");
  wait_status(STATUS_INIT_DONE, STATUS_INIT_DONE, 50_000, "initialization");
  wait_updates_done();

  // One UPDATE alone
  err_count(EVT_ILLEGAL_CFG, base);
  apb.write(REG_UPDATE, all_channels);
  check_map_reports(base, ports, 1, port_mask_all(), "one UPDATE");
  wait_updates_done();

  // Two UPDATEs
  err_count(EVT_ILLEGAL_CFG, base);
  apb.write(REG_UPDATE, all_channels);
  apb.write(REG_UPDATE, all_channels);
  check_map_reports(base, 2 * ports, 2, port_mask_all(), "two UPDATEs");
  wait_updates_done();

  // Three UPDATEs
  err_count(EVT_ILLEGAL_CFG, base);
  apb.write(REG_UPDATE, all_channels);
  apb.write(REG_UPDATE, all_channels);
  apb.write(REG_UPDATE, all_channels);
  check_map_reports(base, 3 * ports, 3, port_mask_all(), "three UPDATEs");
  wait_updates_done();

  // Only the highest port illegal
  for (int p = 0; p < NUM_PORTS - 1; p++) make_map_default(p);
  repeat (MAP_CHECK_CYCLES + 2) @(posedge clk);
  apb.read(REG_MAP_STATUS, status);
  if (status != 32'(1) << (NUM_PORTS - 1))
    tb_fail($sformatf("MAP_STATUS %h with port %0d illegal", status, NUM_PORTS - 1));
  err_count(EVT_ILLEGAL_CFG, base);
  apb.write(REG_UPDATE, all_channels);
  apb.write(REG_UPDATE, all_channels);
  check_map_reports(base, 2, 2, 32'(1) << (NUM_PORTS - 1), "two UPDATEs, one illegal port");
  wait_updates_done();
endtask
