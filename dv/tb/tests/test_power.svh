// Power-down and self-refresh at the top level

localparam int PWR_SR_EXIT_SHIFT = 8;
localparam int PWR_SR_IDLE_SHIFT = 16;
localparam bit [31:0] PWR_MIN_RESET = 32'h0010_0004;
localparam bit [31:0] PWR_MIN_FIELDS = 32'hFFFF_00FF;

// Channel model power states
localparam int MODEL_ACTIVE = 0;
localparam int MODEL_POWER_DOWN = 1;
localparam int MODEL_SELF_REFRESH = 2;

// Short tREFI for the refresh runs, 500 cycles
localparam int SHORT_REFI = 1500;

// Largest delay from the end of the idle time to PDE or SRE on the frame:
// the last write's tWR, a PREab, tRP and the command pipeline
localparam int ENTRY_SLACK = 48;

int power_pd_min = 4;
int power_sr_min = 16;
int power_scan[NUM_CHANNELS];
longint power_entry_half[NUM_CHANNELS];
bit power_watching;

function automatic bit [15:0] reg_pwr_count(int channel);
  return 16'(REG_PWR_COUNT + 4 * channel);
endfunction

function automatic bit [31:0] pwr_idle_value(int pd_cycles, int sr_units);
  return 32'(pd_cycles) | (32'(sr_units) << PWR_SR_IDLE_SHIFT);
endfunction

function automatic bit [31:0] all_channels();
  return (32'(1) << NUM_CHANNELS) - 1;
endfunction

task automatic power_request(bit [31:0] enter, bit [31:0] leave);
  apb.write(REG_PWR_CTRL, enter | (leave << PWR_SR_EXIT_SHIFT));
endtask

task automatic set_power_min(int pd_min, int sr_min);
  apb.write(REG_PWR_MIN, 32'(pd_min) | (32'(sr_min) << 16));
  power_pd_min = pd_min;
  power_sr_min = sr_min;
endtask

// ---------------------------------------------------------------------------
// Entry and exit checks on the frame

function automatic int banks_per_pc();
  return BANKS_PER_SID << SID_BITS;
endfunction

function automatic void check_power_command(int c, cmd_entry_t e);
  int stay;
  int least;
  case (e.kind)
    DEC_PDE, DEC_SRE: begin
      for (int pc = 0; pc < 2; pc++)
      for (int bank = 0; bank < banks_per_pc(); bank++)
      if (channels[c].bank_open(pc, bank))
        tb_fail($sformatf(
                "channel %0d: %s at T%0d with PC%0d bank %0d open",
                c,
                e.kind.name(),
                e.half / 2,
                pc,
                bank
                ));
      power_entry_half[c] = e.half;
    end
    DEC_PDX, DEC_SRX: begin
      stay  = int'(e.half / HALVES_PER_CYCLE - power_entry_half[c] / HALVES_PER_CYCLE);
      least = (e.kind == DEC_PDX) ? power_pd_min : power_sr_min;
      if (stay < least)
        tb_fail($sformatf(
                "channel %0d: %s at T%0d after %0d cycles, shortest stay %0d",
                c,
                e.kind.name(),
                e.half / 2,
                stay,
                least
                ));
    end
    default: ;
  endcase
endfunction

task automatic watch_power_commands();
  forever begin
    @(negedge clk);
    foreach (decoders[c]) begin
      if (power_scan[c] > decoders[c].log.size()) power_scan[c] = decoders[c].log.size();
      while (power_scan[c] < decoders[c].log.size()) begin
        check_power_command(c, decoders[c].log[power_scan[c]]);
        power_scan[c]++;
      end
    end
  end
endtask

task automatic power_watch_start();
  foreach (decoders[c]) begin
    power_scan[c] = decoders[c].log.size();
    power_entry_half[c] = 0;
  end
  if (!power_watching) begin
    power_watching = 1;
    fork
      watch_power_commands();
    join_none
  end
endtask

// ---------------------------------------------------------------------------
// Log helpers

function automatic bit is_work(cmd_kind_e kind);
  return kind inside {DEC_ACT, DEC_RD, DEC_WR, DEC_REFPB, DEC_REFAB, DEC_RFMPB, DEC_RFMAB, DEC_MRS};
endfunction

function automatic bit is_refresh(cmd_kind_e kind);
  return kind inside {DEC_REFPB, DEC_REFAB, DEC_RFMPB, DEC_RFMAB};
endfunction

// Index of the last command of a kind before a half, or -1
function automatic int find_last(int c, cmd_kind_e kind, longint before_half);
  for (int k = decoders[c].log.size() - 1; k >= 0; k--)
  if (decoders[c].log[k].kind == kind && decoders[c].log[k].half < before_half) return k;
  return -1;
endfunction

// Last command that keeps a channel busy, before a half
function automatic int last_work_index(int c, longint before_half);
  for (int k = decoders[c].log.size() - 1; k >= 0; k--)
  if (is_work(decoders[c].log[k].kind) && decoders[c].log[k].half < before_half) return k;
  return 0;
endfunction

function automatic longint last_work_cycle(int c, longint before_half);
  return decoders[c].log[last_work_index(c, before_half)].half / HALVES_PER_CYCLE;
endfunction

function automatic longint last_traffic_cycle(int c, longint before_half);
  for (int k = decoders[c].log.size() - 1; k >= 0; k--)
  if (decoders[c].log[k].kind inside {DEC_ACT, DEC_RD, DEC_WR, DEC_MRS} &&
      decoders[c].log[k].half < before_half)
    return decoders[c].log[k].half / HALVES_PER_CYCLE;
  return 0;
endfunction

function automatic longint last_exit_half(int c);
  int k;
  k = find_last(c, DEC_SRX, ALL_TIME);
  return (k < 0) ? 0 : decoders[c].log[k].half;
endfunction

function automatic longint port_activity(int c);
  longint last;
  last = masters[2*c].last_progress;
  if (masters[2*c+1].last_progress > last) last = masters[2*c+1].last_progress;
  return last;
endfunction

function automatic int count_kind(int c, cmd_kind_e kind, int pc, longint from_half,
                                  longint to_half);
  return decoders[c].count(kind, pc, from_half, to_half);
endfunction

function automatic int count_rfm(int c, int pc, longint from_half, longint to_half);
  return count_kind(c, DEC_RFMPB, pc, from_half, to_half) +
      count_kind(c, DEC_RFMAB, pc, from_half, to_half);
endfunction

// An entry is preceded by the idle time it was programmed with. The idle
// time starts after the last AXI handshake of the channel's ports and after
// the grant of its last queue or MRS command, which is on the frame two
// cycles later. A refresh delays the entry but does not restart the idle time.
function automatic void check_entry_time(int c, int k, int idle_cycles, string what);
  longint entry;
  longint work;
  longint traffic;
  longint axi;
  longint earliest;
  longint latest;
  entry = decoders[c].log[k].half / HALVES_PER_CYCLE;
  work = last_work_cycle(c, decoders[c].log[k].half);
  traffic = last_traffic_cycle(c, decoders[c].log[k].half);
  axi = port_activity(c);
  earliest = ((traffic - 2 > axi) ? traffic - 2 : axi) + idle_cycles;
  latest = ((work > axi) ? work : axi) + idle_cycles + ENTRY_SLACK;

  // The specification leaves open whether an entry waits for tRFC
  if (is_refresh(decoders[c].log[last_work_index(c, decoders[c].log[k].half)].kind))
    latest += channel_timing[c].rfcab / CK_PER_CYCLE + 1;
  if (entry < earliest || entry > latest)
    tb_fail($sformatf(
            "channel %0d: %s at cycle %0d, last traffic at %0d, last command at %0d, last handshake at %0d, idle time %0d",
            c,
            what,
            entry,
            traffic,
            work,
            axi,
            idle_cycles
            ));
endfunction

// On a channel without traffic every exit leads to a refresh, or to SRE
function automatic void check_quiet_exits(int c, longint from_half);
  for (int k = 0; k + 1 < decoders[c].log.size(); k++) begin
    cmd_entry_t e;
    cmd_kind_e  next;
    e = decoders[c].log[k];
    if (e.half < from_half || !(e.kind inside {DEC_PDX, DEC_SRX})) continue;
    next = decoders[c].log[k+1].kind;
    if (!is_refresh(next) && next != DEC_SRE)
      tb_fail($sformatf(
              "channel %0d: %s at T%0d without traffic, followed by %s",
              c,
              e.kind.name(),
              e.half / 2,
              next.name()
              ));
  end
endfunction

// ---------------------------------------------------------------------------
// Waits and status

task automatic wait_model_power(int c, int state, int max_cycles, string what);
  int waited;
  waited = 0;
  while (channels[c].power_state() != state && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (channels[c].power_state() != state)
    tb_fail($sformatf(
            "%s: channel %0d in power state %0d after %0d cycles, want %0d",
            what,
            c,
            channels[c].power_state(),
            max_cycles,
            state
            ));
endtask

task automatic wait_all_power(int state, int max_cycles, string what);
  foreach (channels[c]) wait_model_power(c, state, max_cycles, what);
endtask

// PWR_STATUS against the channel models, for channels whose state holds
// still around the read. The controller may show EXITING while the device
// is already active again.
task automatic check_power_status(string what);
  int held[NUM_CHANNELS];
  bit [31:0] value;
  foreach (channels[c]) held[c] = channels[c].power_state();
  apb.read(REG_PWR_STATUS, value);
  repeat (4) @(posedge clk);
  foreach (channels[c]) begin
    bit [1:0] field;
    if (channels[c].power_state() != held[c]) continue;
    field = value[2*c+:2];
    if (held[c] == MODEL_ACTIVE && field inside {PSTATE_ACTIVE, PSTATE_EXITING}) continue;
    if (field != 2'(held[c]))
      tb_fail($sformatf(
              "%s: PWR_STATUS %h gives channel %0d state %0d, channel model in %0d",
              what,
              value,
              c,
              field,
              held[c]
              ));
  end
  if ((value >> (2 * NUM_CHANNELS)) != 0)
    tb_fail($sformatf("%s: PWR_STATUS %h has bits above the build", what, value));
endtask

// PWR_COUNT of a channel against the entries on its frame between a clear
// and a read; an entry within a few cycles of either access may fall on
// either side of it
task automatic check_power_count(int c, longint cleared, string what);
  bit [31:0] value;
  longint read_at;
  int pd[2];
  int sr[2];
  apb.read(reg_pwr_count(c), value);
  read_at = cycle;
  foreach (pd[n]) begin
    longint margin;
    margin = (n == 0) ? 6 : -6;
    pd[n] = count_kind(c, DEC_PDE, -1, HALVES_PER_CYCLE * (cleared + margin),
                       HALVES_PER_CYCLE * (read_at - margin));
    sr[n] = count_kind(c, DEC_SRE, -1, HALVES_PER_CYCLE * (cleared + margin),
                       HALVES_PER_CYCLE * (read_at - margin));
  end
  if (int'(value[15:0]) < pd[0] || int'(value[15:0]) > pd[1] || int'(value[31:16]) < sr[0] ||
      int'(value[31:16]) > sr[1])
    tb_fail($sformatf(
            "%s: PWR_COUNT of channel %0d is %h, frame shows %0d to %0d PDE and %0d to %0d SRE",
            what,
            c,
            value,
            pd[0],
            pd[1],
            sr[0],
            sr[1]
            ));
endtask

task automatic clear_power_count(int c, output longint cleared);
  apb.write(reg_pwr_count(c), 0);
  cleared = cycle;
endtask

// ---------------------------------------------------------------------------
// Traffic helpers

function automatic timing_t refresh_timing(int refi_ck);
  timing_t t;
  t = standard_timing();
  t.refi = REFI_BITS'(refi_ck);
  return t;
endfunction

task automatic set_all_timing(timing_t t, bit [7:0] mr0);
  for (int c = 0; c < NUM_CHANNELS; c++) update_channel(c, t, mr0);
endtask

// One full line on every port in each of the first banks, leaving rows open
task automatic open_rows(int banks, int row);
  foreach (masters[p])
    for (int bank = 0; bank < banks; bank++) void'(write_line(p, dram_addr(p, bank, row, 0), bank));
  wait_idle(20_000, "writes that open rows");
endtask

// Reads alternating between rows 1 and 2 of one bank, one at a time, so
// that each takes an ACT
int hammer_count;

function automatic axi_burst hammer_read(int port, int bank);
  axi_burst b;
  b = make_burst(port, 0, 3, dram_addr(port, bank, 1 + hammer_count % 2, 0), 0);
  hammer_count++;
  return b;
endfunction

task automatic hammer(int port, int bank, int reads);
  for (int n = 0; n < reads; n++) do_burst(hammer_read(port, bank));
endtask

// Random data in the two lines that hammer reads. Refresh then takes the two
// ACT of the writes off the bank's RAA before the test counts it.
task automatic write_hammer_lines(int port, int bank);
  int waited;
  write_random_at(port, '{dram_addr(port, bank, 1, 0), dram_addr(port, bank, 2, 0)});
  waited = 0;
  while (channels[port/2].raa_count(port % 2, bank) != 0 && waited < 20_000) begin
    @(posedge clk);
    waited++;
  end
  if (channels[port/2].raa_count(port % 2, bank) != 0)
    tb_fail($sformatf("RAA of bank %0d still %0d after %0d cycles", bank,
                      channels[port/2].raa_count(port % 2, bank), waited));
endtask

function automatic int read_latency_of(axi_burst b);
  return int'(b.t_first_data - b.t_addr);
endfunction

// ---------------------------------------------------------------------------
// Tests

// Power registers: reset values, access types, status and counters
task automatic test_pwr_regs();
  bit [31:0] value;
  bit [31:0] want;
  bit error;
  reset_dut();
  apb.check(REG_PWR_IDLE, 0, '1, "PWR_IDLE");
  apb.check(REG_PWR_CTRL, 0, '1, "PWR_CTRL");
  apb.check(REG_PWR_MIN, PWR_MIN_RESET, '1, "PWR_MIN");
  apb.check(REG_PWR_STATUS, 0, '1, "PWR_STATUS");
  foreach (channels[c]) apb.check(reg_pwr_count(c), 0, '1, "PWR_COUNT");

  // Counters of channels the build lacks
  for (int c = NUM_CHANNELS; c < MAX_CHANNELS; c++) begin
    apb.read(reg_pwr_count(c), value, 1);
    apb.write(reg_pwr_count(c), 0, 1);
  end

  // Read-write fields and strobes
  apb.write(REG_PWR_IDLE, 32'hA5A5_5A5A);
  apb.check(REG_PWR_IDLE, 32'hA5A5_5A5A, '1, "PWR_IDLE after a write");
  apb.write(REG_PWR_IDLE, 0);
  apb.write(REG_PWR_MIN, 32'hFFFF_FFFF);
  apb.check(REG_PWR_MIN, PWR_MIN_FIELDS, '1, "PWR_MIN after writing ones");
  apb.transfer(1, REG_PWR_MIN, 32'h1234_5611, 4'b0001, value, error);
  apb.check(REG_PWR_MIN, 32'hFFFF_0011, '1, "PWR_MIN after a byte-0 write");
  apb.transfer(1, REG_PWR_MIN, 32'h0000_0000, 4'b0000, value, error);
  apb.check(REG_PWR_MIN, 32'hFFFF_0011, '1, "PWR_MIN after a write without strobes");
  apb.write(REG_PWR_MIN, PWR_MIN_RESET);
  apb.write(REG_PWR_STATUS, 32'hFFFF_FFFF);
  apb.check(REG_PWR_STATUS, 0, '1, "PWR_STATUS after a write");
  foreach (channels[c]) begin
    apb.write(reg_pwr_count(c), 32'hFFFF_FFFF);
    apb.check(reg_pwr_count(c), 0, '1, "PWR_COUNT after a write");
  end

  // Power-down on every channel, then self-refresh by request
  init_zeroed(1024);
  power_watch_start();
  apb.write(REG_PWR_IDLE, pwr_idle_value(16, 0));
  wait_all_power(MODEL_POWER_DOWN, 2000, "power-down");
  check_power_status("PWR_STATUS in power-down");
  power_request(all_channels(), 0);
  apb.check(REG_PWR_CTRL, 0, '1, "PWR_CTRL after a request");
  wait_all_power(MODEL_SELF_REFRESH, 2000, "self-refresh");
  want = 0;
  foreach (channels[c]) want |= 32'(PSTATE_SELF_REFRESH) << (2 * c);
  apb.check(REG_PWR_STATUS, want, '1, "PWR_STATUS in self-refresh");

  // Each counter cleared a half at a time through PSTRB
  foreach (channels[c]) begin
    int pd;
    int sr;
    bit [15:0] addr;
    addr = reg_pwr_count(c);
    pd   = count_kind(c, DEC_PDE, -1, 0, ALL_TIME);
    sr   = count_kind(c, DEC_SRE, -1, 0, ALL_TIME);
    if (pd == 0 || sr != 1)
      tb_fail($sformatf(
              "channel %0d: %0d PDE and %0d SRE on the frame, want some and one", c, pd, sr));
    apb.check(addr, {16'(sr), 16'(pd)}, '1, "PWR_COUNT after the entries");
    apb.transfer(1, addr, 32'hFFFF_FFFF, 4'b0000, value, error);
    apb.check(addr, {16'(sr), 16'(pd)}, '1, "PWR_COUNT after a write without strobes");
    apb.transfer(1, addr, 32'h0000_0000, 4'b1100, value, error);
    apb.check(addr, {16'd0, 16'(pd)}, '1, "PWR_COUNT after clearing SR_ENTRIES");
    apb.transfer(1, addr, 32'h0000_0000, 4'b0011, value, error);
    apb.check(addr, 0, '1, "PWR_COUNT after clearing PD_ENTRIES");
  end

  // Enter and exit in one write passes on only the exit
  apb.write(REG_PWR_IDLE, 0);
  power_request(all_channels(), all_channels());
  apb.check(REG_PWR_CTRL, 0, '1, "PWR_CTRL after an exit request");
  wait_all_power(MODEL_ACTIVE, 1000, "SR_EXIT");
  repeat (200) @(posedge clk);
  foreach (channels[c])
    if (channels[c].power_state() != MODEL_ACTIVE)
      tb_fail($sformatf("channel %0d entered a power state with PWR_IDLE 0", c));
endtask

// Power-down after the idle time with rows open, exit on a read and on a
// write, optionally with CA parity checked by the device
task automatic test_pwr_down();
  int parity;
  int pd_idle;
  longint start_half;
  longint entry_half;
  int k;
  int aerr;
  axi_burst b;
  parity  = 0;
  pd_idle = 40;
  void'($value$plusargs("PARITY=%d", parity));
  reset_dut();
  init_zeroed(4096);
  if (parity) set_all_timing(standard_timing(), 8'h40);
  power_watch_start();
  start_half = HALVES_PER_CYCLE * cycle;
  apb.write(REG_PWR_IDLE, pwr_idle_value(pd_idle, 0));
  open_rows(4, 2);

  // Entry on every channel, after closing the rows
  wait_all_power(MODEL_POWER_DOWN, 2000, "power-down entry");
  foreach (channels[c]) begin
    k = find_last(c, DEC_PDE, ALL_TIME);
    if (k < 0) continue;
    check_entry_time(c, k, pd_idle, "PDE");
    for (int pc = 0; pc < 2; pc++)
    if (count_kind(
            c, DEC_PREAB, pc, start_half, decoders[c].log[k].half
        ) + count_kind(
            c, DEC_PREPB, pc, start_half, decoders[c].log[k].half
        ) == 0)
      tb_fail($sformatf("channel %0d: no precharge of PC%0d before the PDE", c, pc));
  end
  start_half = HALVES_PER_CYCLE * cycle;
  repeat (100) @(posedge clk);
  check_power_status("in power-down");

  // A read arriving in power-down
  entry_half = power_entry_half[0];
  b = read_line(0, dram_addr(0, 1, 2, 0), 5);
  wait_burst(b);
  k = decoders[0].find(DEC_PDX, -1, -1, entry_half);
  if (k < 0) tb_fail("no PDX on channel 0 for the read");
  else
    $display(
        "tb_hbmc: read arriving in power-down, AR handshake to first R beat %0d cycles, PDX at cycle %0d, AR at %0d",
        read_latency_of(
            b
        ),
        decoders[0].log[k].half / HALVES_PER_CYCLE,
        b.t_addr
    );

  // A write arriving in power-down, then its read arriving in power-down
  wait_model_power(0, MODEL_POWER_DOWN, 2000, "power-down after the read");
  entry_half = power_entry_half[0];
  b = write_line(1, dram_addr(1, 6, 3, 1), 6);
  wait_burst(b);
  if (decoders[0].find(DEC_PDX, -1, -1, entry_half) < 0)
    tb_fail("no PDX on channel 0 for the write");
  wait_model_power(0, MODEL_POWER_DOWN, 2000, "power-down after the write");
  b = read_line(1, dram_addr(1, 6, 3, 1), 7);
  wait_burst(b);
  $display("tb_hbmc: second read arriving in power-down, %0d cycles", read_latency_of(b));

  for (int c = 1; c < NUM_CHANNELS; c++) check_quiet_exits(c, start_half);
  err_count(EVT_AERR, aerr);
  if (aerr != 0) tb_fail($sformatf("AERR count %0d", aerr));
  $display("tb_hbmc: CA parity %s, %0d PDE and %0d PDX on channel 0, MR0 %h",
           parity ? "on" : "off", count_kind(0, DEC_PDE, -1, start_half, ALL_TIME), count_kind(
           0, DEC_PDX, -1, start_half, ALL_TIME), channels[0].mr_value(0));
endtask

// A long idle time in power-down with refresh falling due every tREFI,
// in REFab mode or with +PER_BANK=1 in REFpb mode. Four SIDs of REFpb need
// 128 tRREFD per tREFI, so the REFpb runs take +REFI=3000.
task automatic test_pwr_down_refresh();
  longint start_half;
  longint cleared[NUM_CHANNELS];
  int worst;
  int alarms;
  int refi_cycles;
  int windows;
  int per_bank;
  int refi;
  per_bank = 0;
  refi = SHORT_REFI;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("REFI=%d", refi));
  reset_dut();
  if (per_bank) apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  init_zeroed(4096);
  set_all_timing(refresh_timing(refi), 8'h00);
  refi_cycles = refi / CK_PER_CYCLE;
  windows = 12;
  power_watch_start();
  apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  open_rows(2, 3);
  wait_all_power(MODEL_POWER_DOWN, 2000, "power-down entry");
  foreach (channels[c]) clear_power_count(c, cleared[c]);
  start_half = HALVES_PER_CYCLE * cycle;

  run_and_watch_debt(windows / 2 * refi_cycles, worst);
  check_power_status("halfway through the idle time");
  run_and_watch_debt(windows / 2 * refi_cycles, worst);
  foreach (channels[c]) check_power_count(c, cleared[c], "after the idle time");

  foreach (channels[c]) begin
    int refreshes;
    int exits;
    longint down;
    longint entered;
    bit in_pd;
    refreshes = count_kind(c, DEC_REFAB, 0, start_half, ALL_TIME) +
        count_kind(c, DEC_REFPB, 0, start_half, ALL_TIME) / banks_per_pc();
    exits = count_kind(c, DEC_PDX, -1, start_half, ALL_TIME);
    check_quiet_exits(c, start_half);
    // At most eight postponed, and one more for the phase of the two timers
    if (refreshes < windows - 9)
      tb_fail($sformatf(
              "channel %0d: %0d REFab equivalents on PC0 in %0d tREFI", c, refreshes, windows));
    if (exits < 2)
      tb_fail($sformatf("channel %0d: %0d exits from power-down in %0d tREFI", c, exits, windows));

    // Share of the time spent in power-down
    down = 0;
    in_pd = 1;
    entered = start_half;
    foreach (decoders[c].log[k]) begin
      cmd_entry_t e;
      e = decoders[c].log[k];
      if (e.half < start_half) continue;
      if (e.kind == DEC_PDX && in_pd) begin
        down += e.half - entered;
        in_pd = 0;
      end else if (e.kind == DEC_PDE) begin
        entered = e.half;
        in_pd   = 1;
      end
    end
    if (in_pd) down += HALVES_PER_CYCLE * cycle - entered;
    $display(
        "tb_hbmc: channel %0d: %0d REFab equivalents on PC0, %0d exits, %0d%% of %0d cycles in power-down",
        c, refreshes, exits, 100 * down / (HALVES_PER_CYCLE * cycle - start_half),
        cycle - start_half / HALVES_PER_CYCLE);
  end
  err_count(EVT_REFRESH_ALARM, alarms);
  $display("tb_hbmc: largest refresh debt %0d", worst);
  if (worst > 8) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));

  // The lines written before the idle time, read after its last PDX
  foreach (masters[p])
    for (int bank = 0; bank < 2; bank++) void'(read_line(p, dram_addr(p, bank, 3, 0), bank));
  wait_idle(20_000, "reads after power-down");
endtask

// A device with RFM and tRAASRF of 1024 CK, RAA levels IMT 12, MMT 12 and
// DEC 1 on both sides, and RAASRF 1 in the controller
task automatic init_raasrf();
  foreach (channels[c]) begin
    channels[c].set_device_rfm(1, 0);
    channels[c].set_raasrf(1024);
    for (int n = 0; n < 4; n++) channels[c].set_raa_level(n, 12, 12, 1);
  end
  reset_dut();
  for (int n = 0; n < 4; n++) apb.write(REG_RAA_LEVEL0 + 16'(4 * n), 32'h0001_0C0C);
  apb.write(REG_REFRESH, refresh_value(0, 4, 1, 0, 1));
  apb.write(REG_RAASRF, 1);
  init_zeroed(4096);
endtask

// Self-refresh by request, a stay shorter and one longer than tRAASRF, RAA
// and refresh debt across both, exit by SR_EXIT and by a read
task automatic test_pwr_self_refresh();
  int raa_before;
  int raa_after;
  int debt_at_entry;
  int refreshes;
  int rfm_after;
  int stay_ck;
  int tries;
  longint exit_half;
  longint start_half;
  axi_burst b;
  init_raasrf();
  set_all_timing(refresh_timing(SHORT_REFI), 8'h00);
  write_hammer_lines(0, 5);
  power_watch_start();

  // Short stay, left by SR_EXIT. RAA is read in self-refresh, because a
  // refresh may still go out between the request and SRE.
  hammer(0, 5, 8);
  power_request(1, 0);
  wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
  raa_before = channels[0].raa_count(0, 5);
  if (raa_before == 0 || raa_before >= 12)
    tb_fail($sformatf("RAA of the hammered bank is %0d in self-refresh", raa_before));
  repeat (100) @(posedge clk);
  check_power_status("short self-refresh");
  power_request(0, 1);
  wait_model_power(0, MODEL_ACTIVE, 1000, "SR_EXIT");
  raa_after = channels[0].raa_count(0, 5);
  exit_half = last_exit_half(0);
  stay_ck   = int'((exit_half - power_entry_half[0]) / 2);
  $display("tb_hbmc: short self-refresh of %0d CK, RAA %0d before and %0d after", stay_ck,
           raa_before, raa_after);
  if (stay_ck >= 1024) tb_fail($sformatf("short self-refresh lasted %0d CK", stay_ck));
  if (raa_after != raa_before) tb_fail("RAA changed across a stay shorter than tRAASRF");

  // The controller keeps its own count too, so reaching RAAMMT on the
  // device needs an RFM first
  start_half = exit_half;
  hammer(0, 5, 8);
  $display("tb_hbmc: %0d RFM on PC0 after the short stay, RAA now %0d", count_rfm(
           0, 0, start_half, ALL_TIME), channels[0].raa_count(0, 5));

  // Long stay, left by a read
  tries = 0;
  while (channels[0].raa_count(0, 5) < 6 && tries++ < 20) hammer(0, 5, 1);
  power_request(1, 0);
  wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
  raa_before = channels[0].raa_count(0, 5);
  if (raa_before < 4 || raa_before >= 12)
    tb_fail($sformatf("RAA of the hammered bank is %0d in the long stay", raa_before));
  debt_at_entry = channels[0].refresh_debt(0, 0);
  repeat (2000) @(posedge clk);
  check_power_status("long self-refresh");
  if (decoders[0].find(DEC_SRX, -1, -1, power_entry_half[0]) >= 0)
    tb_fail("self-refresh left before any request");
  b = hammer_read(0, 5);
  masters[0].submit(b);
  wait_model_power(0, MODEL_ACTIVE, 1000, "exit by a read");
  raa_after = channels[0].raa_count(0, 5);
  wait_burst(b);
  exit_half = last_exit_half(0);
  stay_ck   = int'((exit_half - power_entry_half[0]) / 2);
  $display(
      "tb_hbmc: read arriving in self-refresh, AR handshake to first R beat %0d cycles, stay %0d CK",
      read_latency_of(b), stay_ck);
  $display(
      "tb_hbmc: long self-refresh, RAA %0d before and %0d after, debt %0d at entry and %0d at exit",
      raa_before, raa_after, debt_at_entry, channels[0].refresh_debt(0, 0));
  if (stay_ck < 1024) tb_fail($sformatf("long self-refresh lasted only %0d CK", stay_ck));
  if (raa_after != 0) tb_fail("RAA not cleared by a stay longer than tRAASRF");

  // Eleven ACT stay below RAAIMT only if the controller cleared its own count
  hammer(0, 5, 10);
  rfm_after = count_rfm(0, 0, exit_half, ALL_TIME);
  if (rfm_after != 0)
    tb_fail(
        $sformatf(
        "%0d RFM on PC0 after the long stay, device RAA %0d", rfm_after, channels[0].raa_count(0, 5)
        ));

  // Debt frozen across the stay: two tREFI after the exit add at most two
  // REFab to what was owed, plus one for the phase of the two timers. The
  // controller may run ahead of the device, so a negative debt counts as 0.
  while (cycle < exit_half / HALVES_PER_CYCLE + 2 * SHORT_REFI / CK_PER_CYCLE) @(posedge clk);
  refreshes = count_kind(0, DEC_REFAB, 0, exit_half, exit_half + 4 * SHORT_REFI);
  $display("tb_hbmc: %0d REFab on PC0 in two tREFI after the exit, %0d owed at entry", refreshes,
           debt_at_entry);
  if (debt_at_entry < 0) debt_at_entry = 0;
  if (refreshes > debt_at_entry + 3)
    tb_fail($sformatf(
            "%0d REFab in two tREFI after a self-refresh of %0d CK, %0d owed at entry",
            refreshes,
            stay_ck,
            debt_at_entry
            ));
  check_power_count(0, 0, "after two stays");
endtask

// Self-refresh after SR_IDLE, by way of power-down; refresh falling due in
// self-refresh does not wake it. +PARITY=1 has the device check CA parity.
task automatic test_pwr_sr_idle();
  longint start_half;
  longint stay_start;
  int k;
  int parity;
  int aerr;
  axi_burst reads[$];
  parity = 0;
  void'($value$plusargs("PARITY=%d", parity));
  reset_dut();
  init_zeroed(4096);
  if (parity) set_all_timing(standard_timing(), 8'h40);
  power_watch_start();
  start_half = HALVES_PER_CYCLE * cycle;
  apb.write(REG_PWR_IDLE, pwr_idle_value(30, 1));
  open_rows(2, 1);
  wait_all_power(MODEL_SELF_REFRESH, 6000, "self-refresh after SR_IDLE");
  foreach (channels[c]) begin
    k = decoders[c].find(DEC_SRE, -1, -1, start_half);
    if (k < 0) continue;
    if (k == 0 || decoders[c].log[k-1].kind != DEC_PDX)
      tb_fail($sformatf("channel %0d: SRE not preceded by PDX", c));
    check_entry_time(c, k, 1024, "SRE");
  end
  check_power_status("self-refresh after SR_IDLE");

  // Longer than tREFI
  stay_start = HALVES_PER_CYCLE * cycle;
  repeat (2000) @(posedge clk);
  foreach (channels[c]) begin
    if (decoders[c].find(DEC_SRX, -1, -1, stay_start) >= 0)
      tb_fail($sformatf("channel %0d left self-refresh without a request", c));
    check_power_count(c, 0, "in self-refresh");
  end

  reads.push_back(read_line(0, dram_addr(0, 1, 1, 0), 1));
  reads.push_back(read_line(NUM_PORTS - 1, dram_addr(NUM_PORTS - 1, 0, 1, 0), 1));
  foreach (reads[n]) wait_burst(reads[n]);
  foreach (reads[n])
    $display(
        "tb_hbmc: read arriving in self-refresh on port %0d, AR handshake to first R beat %0d cycles",
        reads[n].port,
        read_latency_of(
            reads[n]
        )
    );
  for (int c = 1; c < NUM_CHANNELS - 1; c++) check_quiet_exits(c, start_half);
  err_count(EVT_AERR, aerr);
  if (aerr != 0) tb_fail($sformatf("AERR count %0d", aerr));
endtask

// Reads column COL of bank 3 row 1 and marks its last handshake, which
// starts the power-down idle time. For self-refresh it then requests the
// entry and marks the request instead.
task automatic race_mark(int state, int col, output longint mark);
  axi_burst b;
  b = read_line(0, dram_addr(0, 3, 1, col), 1);
  wait_burst(b);
  mark = b.t_done;
  if (state) begin
    power_request(1, 0);
    mark = cycle;
  end
endtask

// A read arriving around the PDE or SRE grant (+STATE=0 power-down, 1
// self-refresh), swept over ten cycles of arrival
task automatic test_pwr_race();
  int state;
  int target;
  cmd_kind_e entry_kind;
  longint mark;
  longint distance;
  int entered;
  int cancelled;
  int late;
  axi_burst b;
  state = 0;
  void'($value$plusargs("STATE=%d", state));
  target = state ? MODEL_SELF_REFRESH : MODEL_POWER_DOWN;
  entry_kind = state ? DEC_SRE : DEC_PDE;
  reset_dut();
  init_zeroed(4096);
  write_random_at(0, '{dram_addr(0, 3, 1, 0), dram_addr(0, 3, 1, 1), dram_addr(0, 3, 2, 2)});
  power_watch_start();
  if (!state) apb.write(REG_PWR_IDLE, pwr_idle_value(24, 0));

  // A write can still be queued after its B response and would stretch the
  // calibration, so we first wait for power-down. The calibration read then
  // wakes the channel, as the read of every sweep step does.
  if (!state) wait_model_power(0, target, 3000, "entry after the writes");

  // Distance from the last handshake (power-down) or the request
  // (self-refresh) to the entry on the frame
  race_mark(state, 0, mark);
  wait_model_power(0, target, 3000, "calibration entry");
  distance = power_entry_half[0] / HALVES_PER_CYCLE - mark;
  $display("tb_hbmc: %s on the frame %0d cycles after the %s", entry_kind.name(), distance,
           state ? "request" : "last handshake");
  if (state) begin
    power_request(0, 1);
    wait_model_power(0, MODEL_ACTIVE, 1000, "SR_EXIT");
  end

  entered = 0;
  cancelled = 0;
  late = 0;
  for (int offset = -7; offset <= 2; offset++) begin
    longint from_half;
    longint arrival;
    int k;
    race_mark(state, 1, mark);
    from_half = HALVES_PER_CYCLE * (mark - 1);

    // A request submitted at a negedge is on AR from the next cycle
    while (cycle < mark + distance + offset - 1) @(negedge clk);
    b = read_line(0, dram_addr(0, 3, 2, 2), 2);
    arrival = cycle + 1;
    wait_burst(b);
    k = decoders[0].find(entry_kind, -1, -1, from_half);
    if (k >= 0 && decoders[0].log[k].half < HALVES_PER_CYCLE * b.t_first_data) begin
      entered++;
      $display("tb_hbmc: AR from cycle %0d, %s at %0d: entered, first R beat after %0d cycles",
               arrival, entry_kind.name(), decoders[0].log[k].half / HALVES_PER_CYCLE,
               read_latency_of(b));
    end else begin
      cancelled++;
      $display("tb_hbmc: AR from cycle %0d, %0d before the expected %s: cancelled, %0d cycles",
               arrival, mark + distance - arrival, entry_kind.name(), read_latency_of(b));
    end

    // A cancelled request may still be served once the read is done
    repeat (60) @(posedge clk);
    if (state && channels[0].power_state() != MODEL_ACTIVE) begin
      late++;
      power_request(0, 1);
      wait_model_power(0, MODEL_ACTIVE, 1000, "SR_EXIT");
    end
  end
  $display("tb_hbmc: %0d entries, %0d cancelled, %0d entered after the read", entered, cancelled,
           late);
  if (entered == 0 || cancelled == 0) tb_fail("the sweep did not straddle the entry grant");
endtask

// An update and an ARFM change while channel 0 is in self-refresh
task automatic test_pwr_sr_update();
  timing_t t;
  longint from_half;
  int srx;
  int mrs;
  reset_with_raa_levels(1, 1);
  init_zeroed(4096);
  power_watch_start();
  open_rows(4, 1);

  // Update: RL 18 on channel 0
  power_request(1, 0);
  wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
  t = timing_with_latency(18, 8);
  write_timing_set(t);
  apb.write(reg_mr(0, 1), t.wl);
  apb.write(reg_mr(0, 2), t.rl);
  hand_over_timing(0, t);
  from_half = HALVES_PER_CYCLE * cycle;
  apb.write(REG_UPDATE, 1);
  wait_busy_done(32'(1) << STATUS_UPDATE_BUSY_SHIFT, 50_000, "update in self-refresh");
  srx = decoders[0].find(DEC_SRX, -1, -1, from_half);
  mrs = decoders[0].find(DEC_MRS, -1, -1, from_half);
  if (srx < 0 || mrs < 0 || mrs < srx)
    tb_fail($sformatf("update in self-refresh: SRX at index %0d, first MRS at %0d", srx, mrs));
  if (channels[0].mr_value(2) != 8'd18)
    tb_fail($sformatf("MR2 of channel 0 is %0d after the update", channels[0].mr_value(2)));
  foreach (masters[p])
    for (int bank = 0; bank < 4; bank++) void'(read_line(p, dram_addr(p, bank, 1, 0), bank));
  wait_idle(20_000, "reads after the update");
  write_timing_set(standard_timing());

  // ARFM change to level A with traffic on the other channels
  power_request(1, 0);
  wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
  for (int p = 2; p < NUM_PORTS; p++)
    for (int n = 0; n < 40; n++)
      masters[p].submit(make_burst(p, n % 2, n % 4, dram_addr(p, n % 8, 1 + n % 3, n % 4), 0));
  from_half = HALVES_PER_CYCLE * cycle;
  apb.write(REG_ARFM, 32'h101);
  wait_model_power(0, MODEL_ACTIVE, 5000, "ARFM change in self-refresh");
  for (int p = 0; p < 2; p++)
    for (int n = 0; n < 20; n++)
      masters[p].submit(make_burst(p, n % 2, n % 4, dram_addr(p, n % 8, 1 + n % 3, n % 4), 0));
  wait_busy_done(STATUS_ARFM_BUSY, 100_000, "ARFM change");
  foreach (channels[c])
    if (channels[c].mr_value(8) [5:4] != 2'd1)
      tb_fail($sformatf(
              "channel %0d MR8 ARFM level %0d after the change", c, channels[c].mr_value(8) [5:4]));
  srx = decoders[0].find(DEC_SRX, -1, -1, from_half);
  mrs = decoders[0].find(DEC_MRS, -1, -1, from_half);
  if (srx < 0 || mrs < 0 || mrs < srx)
    tb_fail($sformatf("ARFM change in self-refresh: SRX at index %0d, first MRS at %0d", srx, mrs));
  wait_idle(50_000, "traffic across the ARFM change");
endtask

// Reset in power-down (+STATE=0) or self-refresh (+STATE=1), requests in
// the first cycle after it, and power-down working again. +PER_BANK runs in
// REFpb mode and +STAY sets the cycles from the entry to the reset, so that
// refresh can fall behind in power-down first.
task automatic test_pwr_reset();
  int state;
  int per_bank;
  int stay;
  bit long_stay;
  axi_burst first[$];
  bit [31:0] value;
  bit error;
  state = 0;
  per_bank = 0;
  stay = $urandom_range(30, 5);
  void'($value$plusargs("STATE=%d", state));
  void'($value$plusargs("PER_BANK=%d", per_bank));
  long_stay = $value$plusargs("STAY=%d", stay);
  reset_dut();
  if (per_bank) apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  init_zeroed(2048);
  power_watch_start();
  set_power_min(8, 40);
  open_rows(2, 1);
  if (state) power_request(all_channels(), 0);
  else apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  wait_all_power(state ? MODEL_SELF_REFRESH : MODEL_POWER_DOWN, 3000, "entry before reset");
  repeat (stay) @(posedge clk);

  // Wait for the next stay if a refresh has woken the channel
  if (long_stay)
    wait_all_power(state ? MODEL_SELF_REFRESH : MODEL_POWER_DOWN, 3000, "entry before reset");
  $display(
      "tb_hbmc: reset %0d cycles after the entry, channel 0 model in power state %0d, device refresh debt %0d",
      stay, channels[0].power_state(), worst_debt_now());

  // The bus carries RNOP in reset, which the decoders must not read as an exit
  #(CLOCK_PERIOD / 3);
  rst_n = 1'b0;
  foreach (decoders[c]) begin
    decoders[c].powered_down = 0;
    decoders[c].self_refresh = 0;
  end
  hold_reset();
  foreach (masters[p]) model.forget(p);
  power_pd_min = 4;
  power_sr_min = 16;

  // Requests presented from the first cycle after the release
  first = submit_first_bursts(32'h40, 1, 2);
  @(negedge clk);
  rst_n = 1'b1;
  apb.transfer(0, REG_PWR_STATUS, 0, 0, value, error);
  if (value != 0 || error)
    tb_fail($sformatf("PWR_STATUS in the first cycle after reset: %h, PSLVERR %0d", value, error));
  apb.check(REG_PWR_IDLE, 0, '1, "PWR_IDLE after reset");
  apb.check(REG_PWR_MIN, PWR_MIN_RESET, '1, "PWR_MIN after reset");
  foreach (channels[c]) apb.check(reg_pwr_count(c), 0, '1, "PWR_COUNT after reset");

  init_after_reset(first);

  // Power-down again, left by reads of the lines written after reset
  apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  wait_all_power(MODEL_POWER_DOWN, 3000, "power-down after reset");
  foreach (masters[p]) void'(read_line(p, 32'h40, 3));
  wait_idle(20_000, "reads after reset");
endtask

// Self-refresh stays swept a cycle at a time across tRAASRF (RAASRF 1). The
// controller clears its RAA count after a stay of at least (1024 + 2) / 3
// cycles between the SRE and SRX grants, which the frame shows as the same
// distance. Eight ACT after the exit then need an RFM exactly when the
// controller kept its count, and the device checks RAAMMT throughout.
task automatic test_pwr_raasrf_edge();
  int least_stay;
  int delay;
  int tries;
  int kept;
  int cleared;
  init_raasrf();
  write_hammer_lines(0, 5);
  power_watch_start();
  least_stay = (1024 + 2 + CK_PER_CYCLE - 1) / CK_PER_CYCLE;
  delay = 330;
  kept = 0;
  cleared = 0;
  for (int n = 0; n < 9; n++) begin
    longint entry_half;
    longint exit_half;
    int stay;
    int raa_in;
    int rfm;
    bit device_cleared;

    // RAA of bank 5 between 8 and RAAMMT
    tries = 0;
    while (channels[0].raa_count(0, 5) < 8 && tries++ < 30) hammer(0, 5, 1);
    power_request(1, 0);
    wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
    entry_half = power_entry_half[0];
    raa_in = channels[0].raa_count(0, 5);
    repeat (delay) @(posedge clk);
    power_request(0, 1);
    wait_model_power(0, MODEL_ACTIVE, 1000, "SR_EXIT");
    device_cleared = (channels[0].raa_count(0, 5) == 0);
    exit_half = last_exit_half(0);
    stay = int'(exit_half / HALVES_PER_CYCLE - entry_half / HALVES_PER_CYCLE);

    hammer(0, 5, 8);
    repeat (60) @(posedge clk);
    rfm = count_rfm(0, 0, exit_half, ALL_TIME);
    $display("tb_hbmc: stay %0d cycles (%0d CK on the pins), RAA %0d, device %s, %0d RFM after",
             stay, (exit_half - entry_half) / 2, raa_in, device_cleared ? "cleared" : "kept", rfm);
    // A refresh may take one off on the way in and one during the ACT
    if (raa_in < 6) tb_fail($sformatf("RAA only %0d in self-refresh", raa_in));
    if ((rfm == 0) != (stay >= least_stay))
      tb_fail($sformatf(
              "stay of %0d cycles: %0d RFM after eight ACT, RAA %s expected",
              stay,
              rfm,
              (stay >= least_stay) ? "cleared" : "kept"
              ));
    if (stay >= least_stay) cleared++;
    else kept++;

    // The first stay sets the delay for the rest: least_stay - 4 to + 3
    if (n == 0) delay += least_stay - 4 - stay;
    else delay++;
  end
  if (kept == 0 || cleared == 0) tb_fail("the sweep did not straddle tRAASRF");
endtask

// Waits for an alignment's two MR8 writes, WDQS2CK set and cleared
task automatic wait_alignment(int c, longint from_half, int max_cycles, string what);
  int waited;
  int writes;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    writes = 0;
    foreach (decoders[c].log[k])
    if (decoders[c].log[k].kind == DEC_MRS && decoders[c].log[k].mr_addr == 8 &&
        decoders[c].log[k].half >= from_half)
      writes++;
  end while (writes < 2 && waited < max_cycles);
  if (writes < 2) tb_fail($sformatf("%s: %0d MR8 writes after %0d cycles", what, writes, waited));
  wait_status_bits(REG_TRAIN_STATUS, 32'(1) << c, max_cycles, what);
endtask

function automatic int find_mr8_write(int c, longint from_half);
  for (int k = 0; k < decoders[c].log.size(); k++)
  if (decoders[c].log[k].kind == DEC_MRS && decoders[c].log[k].mr_addr == 8 &&
      decoders[c].log[k].half >= from_half)
    return k;
  return -1;
endfunction

// A WDQS-to-CK alignment requested in self-refresh waits for the exit, and
// one requested in power-down wakes the channel
task automatic test_pwr_train_wake();
  longint from_half;
  int exit_index;
  int mrs_index;
  bit [31:0] status;
  reset_dut();
  init_zeroed(1024);
  power_watch_start();
  apb.write(REG_WDQS_SWEEP, 32'h0020_FF00);

  // Self-refresh: the request waits
  power_request(1, 0);
  wait_model_power(0, MODEL_SELF_REFRESH, 3000, "self-refresh entry");
  from_half = HALVES_PER_CYCLE * cycle;
  apb.write(REG_TRAIN_CTRL, 1);
  repeat (300) @(posedge clk);
  if (decoders[0].find(DEC_SRX, -1, -1, from_half) >= 0)
    tb_fail("an alignment request took channel 0 out of self-refresh");
  check_power_status("alignment waiting in self-refresh");
  power_request(0, 1);
  wait_model_power(0, MODEL_ACTIVE, 1000, "SR_EXIT");
  wait_alignment(0, from_half, 20_000, "alignment after self-refresh");
  exit_index = decoders[0].find(DEC_SRX, -1, -1, from_half);
  mrs_index  = find_mr8_write(0, from_half);
  if (mrs_index < 0 || mrs_index < exit_index)
    tb_fail(
        $sformatf(
        "alignment after self-refresh: SRX at index %0d, MR8 write at %0d", exit_index, mrs_index));

  // Power-down: the request wakes the channel
  apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  wait_model_power(0, MODEL_POWER_DOWN, 3000, "power-down entry");
  from_half = HALVES_PER_CYCLE * cycle;
  apb.write(REG_TRAIN_CTRL, 1);
  wait_alignment(0, from_half, 20_000, "alignment from power-down");
  exit_index = decoders[0].find(DEC_PDX, -1, -1, from_half);
  mrs_index  = find_mr8_write(0, from_half);
  if (exit_index < 0 || mrs_index < 0 || mrs_index < exit_index)
    tb_fail($sformatf(
            "alignment from power-down: PDX at index %0d, MR8 write at %0d", exit_index, mrs_index
            ));
  apb.read(REG_TRAIN_STATUS, status);
  $display("tb_hbmc: TRAIN_STATUS %h after both alignments", status);
  if (status[16+:2] != 0) tb_fail("the alignment found no edge");
endtask

// Halves between from_half and to_half that a channel spends in power-down,
// from the PDE and PDX on its frame
function automatic longint power_down_halves(int c, longint from_half, longint to_half);
  longint down;
  longint entered;
  bit in_pd;
  down = 0;
  in_pd = 0;
  entered = from_half;
  foreach (decoders[c].log[k]) begin
    cmd_entry_t e;
    e = decoders[c].log[k];
    if (e.half >= to_half) break;
    if (e.kind == DEC_PDE) begin
      entered = (e.half > from_half) ? e.half : from_half;
      in_pd   = 1;
    end else if (e.kind == DEC_PDX && in_pd) begin
      if (e.half > from_half) down += e.half - entered;
      in_pd = 0;
    end
  end
  if (in_pd) down += to_half - entered;
  return down;
endfunction

// Share of the time an idle channel spends in power-down at the standard
// timing set, in REFab mode or with +PER_BANK=1 in REFpb mode. Refresh waits
// in power-down until it is urgent (URGENT at its reset value of 4) and is
// then paid in one wake. We run 21 tREFI and measure whole wake periods, from
// the PDE after the first wake to the last PDE, so that no debt is carried
// over the measured span. The specification aims at 80% or more.
localparam int RESIDENCY_PD_IDLE = 32;
localparam int RESIDENCY_REFI_COUNT = 16;
localparam int RESIDENCY_TARGET_PERCENT = 80;

task automatic test_pwr_residency();
  longint start_half[NUM_CHANNELS];
  longint run_half;
  int per_bank;
  int worst;
  int alarms;
  int refi_cycles;
  per_bank = 0;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  reset_dut();
  if (per_bank) apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  init_zeroed(4096);
  write_random_lines(64);
  power_watch_start();
  apb.write(REG_PWR_IDLE, pwr_idle_value(RESIDENCY_PD_IDLE, 0));
  refi_cycles = int'(standard_timing().refi) / CK_PER_CYCLE;
  wait_all_power(MODEL_POWER_DOWN, 20_000, "first power-down");
  run_half = HALVES_PER_CYCLE * cycle;
  run_and_watch_debt((RESIDENCY_REFI_COUNT + 5) * refi_cycles, worst);

  foreach (channels[c]) begin
    longint end_half;
    longint down;
    int permille;
    int wakes;
    int first_wake;
    int first_entry;
    int last_entry;
    first_wake = decoders[c].find(DEC_PDX, -1, -1, run_half);
    first_entry = (first_wake < 0) ? -1 : decoders[c].find(
        DEC_PDE, -1, -1, decoders[c].log[first_wake].half);
    if (first_entry < 0) begin
      tb_fail($sformatf("channel %0d: no wake for refresh", c));
      continue;
    end
    start_half[c] = decoders[c].log[first_entry].half;
    last_entry = find_last(c, DEC_PDE, ALL_TIME);
    end_half = decoders[c].log[last_entry].half;
    wakes = count_kind(c, DEC_PDX, -1, start_half[c], end_half);
    if (wakes < 2) begin
      tb_fail($sformatf("channel %0d: %0d wakes in %0d tREFI", c, wakes, RESIDENCY_REFI_COUNT));
      continue;
    end
    down = power_down_halves(c, start_half[c], end_half);
    permille = int'(1000 * down / (end_half - start_half[c]));
    check_quiet_exits(c, run_half);
    $display(
        "tb_hbmc: %s mode, channel %0d: %0d.%0d%% of %0d cycles in power-down over %0d wakes, %0d REFab and %0d REFpb on PC0",
        per_bank ? "REFpb" : "REFab", c, permille / 10, permille % 10,
        (end_half - start_half[c]) / HALVES_PER_CYCLE, wakes,
        count_kind(c, DEC_REFAB, 0, start_half[c], end_half),
        count_kind(c, DEC_REFPB, 0, start_half[c], end_half));
    if (permille < 10 * RESIDENCY_TARGET_PERCENT)
      tb_fail($sformatf(
              "channel %0d: %0d.%0d%% in power-down, below %0d%%",
              c,
              permille / 10,
              permille % 10,
              RESIDENCY_TARGET_PERCENT
              ));
  end
  err_count(EVT_REFRESH_ALARM, alarms);
  $display("tb_hbmc: largest refresh debt %0d", worst);
  if (worst > 8) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
  read_random_lines(64, "reads after power-down");
endtask

// Polls a register until the masked bits read 0
task automatic wait_status_bits(bit [15:0] addr, bit [31:0] mask, int max_cycles, string what);
  bit [31:0] value;
  int waited;
  waited = 0;
  forever begin
    apb.read(addr, value);
    if ((value & mask) == 0) break;
    repeat (16) @(posedge clk);
    waited += 18;
    if (waited > max_cycles) begin
      tb_fail($sformatf("%s: register %h reads %h after %0d cycles", what, addr, value, waited));
      break;
    end
  end
endtask

// ---------------------------------------------------------------------------
// Power-down residency with refresh, and self-refresh counted in CK

// Cycles each channel model spends in power-down over a run, and the largest
// device refresh debt meanwhile
task automatic sample_power_down(int cycles_to_run, output longint down[NUM_CHANNELS],
                                 output int worst);
  worst = 0;
  foreach (down[c]) down[c] = 0;
  repeat (cycles_to_run) begin
    @(posedge clk);
    foreach (channels[c]) begin
      if (channels[c].power_state() == MODEL_POWER_DOWN) down[c]++;
      for (int pc = 0; pc < 2; pc++)
      for (int sid = 0; sid < (1 << SID_BITS); sid++)
      if (channels[c].refresh_debt(pc, sid) > worst) worst = channels[c].refresh_debt(pc, sid);
    end
  end
endtask

// The device's refresh debt of every PC and SID now, printed, and none past 8
function automatic void check_ledger_end(string what);
  foreach (channels[c]) begin
    string debts;
    debts = "";
    for (int pc = 0; pc < 2; pc++)
    for (int sid = 0; sid < (1 << SID_BITS); sid++) begin
      debts = {debts, $sformatf(" %0d", channels[c].refresh_debt(pc, sid))};
      if (channels[c].refresh_debt(pc, sid) > 8)
        tb_fail($sformatf(
                "%s: channel %0d PC%0d SID%0d has %0d refreshes postponed",
                what,
                c,
                pc,
                sid,
                channels[c].refresh_debt(
                    pc, sid
                )
                ));
    end
    $display(
        "tb_hbmc: %s, channel %0d: device refresh debt per PC and SID:%s, %0d model violations",
        what, c, debts, channels[c].violation_total());
    if (channels[c].violation_total() != 0)
      tb_fail(
          $sformatf(
          "%s: channel %0d model reported %0d violations", what, c, channels[c].violation_total()));
  end
endfunction

// An idle channel at the standard timing set, in REFab mode or, with
// +PER_BANK, in REFpb mode. Refresh may fall behind in power-down within the
// device's limits per SID and be paid in one wake, so the channel should
// spend at least 80% of the time in power-down. The channel model's ledger
// judges every obligation. +REFI_COUNT sets the length in tREFI.
localparam int PD_SHARE_PERCENT = 80;

task automatic test_pwr_down_share();
  int per_bank;
  int refi_count;
  int refi_cycles;
  int worst;
  int alarms;
  longint down[NUM_CHANNELS];
  longint start_half;
  per_bank   = 0;
  refi_count = (NUM_CHANNELS == 1) ? 12 : 6;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("REFI_COUNT=%d", refi_count));
  reset_dut();
  if (per_bank) apb.write(REG_REFRESH, refresh_value(1, 4, 0, 0, 0));
  init_zeroed(4096);
  refi_cycles = standard_timing().refi / CK_PER_CYCLE;
  power_watch_start();
  apb.write(REG_PWR_IDLE, pwr_idle_value(20, 0));
  open_rows(2, 3);
  wait_all_power(MODEL_POWER_DOWN, 4 * refi_cycles, "first power-down entry");
  start_half = HALVES_PER_CYCLE * cycle;

  sample_power_down(refi_count * refi_cycles, down, worst);
  foreach (channels[c]) begin
    int share;
    int wakes;
    int refab;
    int refpb;
    share = int'(100 * down[c] / (refi_count * refi_cycles));
    wakes = count_kind(c, DEC_PDX, -1, start_half, ALL_TIME);
    refab = count_kind(c, DEC_REFAB, -1, start_half, ALL_TIME);
    refpb = count_kind(c, DEC_REFPB, -1, start_half, ALL_TIME);
    check_quiet_exits(c, start_half);
    $display(
        "tb_hbmc: %s mode, channel %0d: %0d%% of %0d cycles in power-down (aim %0d%%), %0d wakes, %0d REFab and %0d REFpb in %0d tREFI",
        per_bank ? "REFpb" : "REFab", c, share, refi_count * refi_cycles, PD_SHARE_PERCENT, wakes,
        refab, refpb, refi_count);
    if (share < PD_SHARE_PERCENT)
      tb_fail($sformatf(
              "channel %0d: %0d%% of the idle time in power-down in %s mode, aim %0d%%",
              c,
              share,
              per_bank ? "REFpb" : "REFab",
              PD_SHARE_PERCENT
              ));
  end
  err_count(EVT_REFRESH_ALARM, alarms);
  $display("tb_hbmc: largest device refresh debt %0d, REFRESH_ALARM count %0d", worst, alarms);
  if (worst > 8) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));

  // Traffic wakes the channel and the ledger stays clean
  foreach (masters[p]) void'(read_line(p, dram_addr(p, 1, 3, 0), 2));
  wait_idle(20_000, "reads after the idle time");
  check_ledger_end("power-down residency");
endtask

// Idle REFab refresh against the device's tREFI accruals: for the last REFab
// of PC0 in a run, the distance in CK from the device's latest accrual. The
// device's accrual halves come from its ledger, the REFab from our decoder.
task automatic refresh_lag(int cycles_to_run, output longint lag[NUM_CHANNELS], output int worst);
  longint due_before[NUM_CHANNELS];
  longint accruals[NUM_CHANNELS][$];
  int from_index[NUM_CHANNELS];
  foreach (channels[c]) begin
    due_before[c] = channels[c].refresh_next_due();
    from_index[c] = decoders[c].log.size();
  end
  worst = 0;
  repeat (cycles_to_run) begin
    @(posedge clk);
    foreach (channels[c]) begin
      longint due;
      due = channels[c].refresh_next_due();
      if (due_before[c] >= 0 && due != due_before[c]) accruals[c].push_back(due_before[c]);
      due_before[c] = due;
      for (int pc = 0; pc < 2; pc++)
      for (int sid = 0; sid < (1 << SID_BITS); sid++)
      if (channels[c].refresh_debt(pc, sid) > worst) worst = channels[c].refresh_debt(pc, sid);
    end
  end
  foreach (channels[c]) begin
    lag[c] = -1;
    for (int k = from_index[c]; k < decoders[c].log.size(); k++) begin
      cmd_entry_t e;
      e = decoders[c].log[k];
      if (e.kind != DEC_REFAB || e.pc != 0) continue;
      for (int n = 0; n < accruals[c].size(); n++)
      if (accruals[c][n] <= e.half) lag[c] = (e.half - accruals[c][n]) / 2;
    end
    if (lag[c] < 0)
      tb_fail($sformatf(
              "channel %0d: no REFab after a device accrual in %0d cycles", c, cycles_to_run));
  end
endtask

// Many short self-refresh stays of random length back to back, in REFab
// mode. The device stops counting tREFI at the SRE on the pins and starts
// again at the SRX, and the controller must count the same CK, so the lag
// from the device's accrual to the controller's REFab is the same before
// and after the stays. We allow two cycles, because the controller places
// its REFab on whole cycles. +STAYS sets the number of stays.
localparam int SR_DRIFT_LIMIT_CK = 2 * CK_PER_CYCLE;

task automatic test_pwr_sr_stays();
  int stays;
  int refi_cycles;
  int worst;
  int phase_worst;
  int alarms;
  longint lag_before[NUM_CHANNELS];
  longint lag_after[NUM_CHANNELS];
  longint stayed;
  stays = 150;
  void'($value$plusargs("STAYS=%d", stays));
  reset_dut();
  init_zeroed(4096);
  refi_cycles = standard_timing().refi / CK_PER_CYCLE;
  power_watch_start();
  set_power_min(4, 16);
  refresh_lag(3 * refi_cycles, lag_before, worst);
  write_random_lines(64);

  stayed = 0;
  for (int n = 0; n < stays; n++) begin
    longint entered;
    power_request(all_channels(), 0);
    wait_all_power(MODEL_SELF_REFRESH, 3 * refi_cycles, "self-refresh entry");
    entered = cycle;
    repeat ($urandom_range(300, 17)) @(posedge clk);
    power_request(0, all_channels());
    wait_all_power(MODEL_ACTIVE, 2000, "self-refresh exit");
    stayed += cycle - entered;
    for (int gap = $urandom_range(260, 140); gap > 0; gap--) begin
      @(posedge clk);
      if (worst_debt_now() > worst) worst = worst_debt_now();
    end
  end

  refresh_lag(3 * refi_cycles, lag_after, phase_worst);
  if (phase_worst > worst) worst = phase_worst;
  foreach (channels[c]) begin
    longint drift;
    drift = lag_after[c] - lag_before[c];
    $display(
        "tb_hbmc: channel %0d: REFab %0d CK after the device's accrual before %0d self-refresh stays (%0d cycles in all), %0d CK after them, drift %0d CK, limit %0d",
        c, lag_before[c], stays, stayed, lag_after[c], drift, SR_DRIFT_LIMIT_CK);
    if (drift > SR_DRIFT_LIMIT_CK || drift < -SR_DRIFT_LIMIT_CK)
      tb_fail($sformatf(
              "channel %0d: controller and device tREFI drifted %0d CK apart over %0d self-refresh stays",
              c,
              drift,
              stays
              ));
  end
  err_count(EVT_REFRESH_ALARM, alarms);
  $display("tb_hbmc: largest device refresh debt %0d, REFRESH_ALARM count %0d", worst, alarms);
  if (worst > 8) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
  check_ledger_end("self-refresh stays");
  read_random_lines(64, "reads after self-refresh");
endtask
