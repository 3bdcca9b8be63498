// Directed command-timing cases, checked on the decoded command frame of
// channel 0, PC 0 (port 0)

// Rising edge at or after a half
function automatic longint rising_at_or_after(longint half);
  return (half % 2 == 0) ? half : half + 1;
endfunction

task automatic wait_for_command(cmd_kind_e kind, int pc, int bank, int from_index, int max_cycles,
                                output int index);
  int waited;
  waited = 0;
  index  = -1;
  while (waited < max_cycles) begin
    @(posedge clk);
    waited++;
    for (int k = from_index; k < decoders[0].log.size(); k++) begin
      if (decoders[0].log[k].kind == kind && decoders[0].log[k].pc == pc &&
          decoders[0].log[k].bank == bank_t'(bank)) begin
        index = k;
        return;
      end
    end
  end
  tb_fail($sformatf("no %s to PC%0d bank %0d within %0d cycles", kind.name(), pc, bank, max_cycles
          ));
endtask

// A refresh between two commands spoils a sample
function automatic bit refresh_between(int pc, longint from_half, longint to_half);
  return decoders[0].count(DEC_REFAB, pc, from_half, to_half) + decoders[0].count(
      DEC_REFPB, pc, from_half, to_half) + decoders[0].count(DEC_PREAB, pc, from_half, to_half) +
      decoders[0].count(DEC_RFMAB, pc, from_half, to_half) +
      decoders[0].count(DEC_RFMPB, pc, from_half, to_half) != 0;
endfunction

typedef cmd_entry_t cmd_list_t[$];

// The ACTs of PC0 from a log index on, after eight reads to closed banks. An
// empty list means the sample failed, for a missing ACT or a refresh among
// them.
function automatic cmd_list_t eight_acts_since(int start);
  cmd_list_t acts;
  for (int k = start; k < decoders[0].log.size(); k++)
    if (decoders[0].log[k].kind == DEC_ACT && decoders[0].log[k].pc == 0)
      acts.push_back(decoders[0].log[k]);
  if (acts.size() != 8) begin
    tb_fail($sformatf("%0d ACTs for 8 reads to closed banks", acts.size()));
    acts.delete();
  end else if (refresh_between(0, acts[0].half, acts[7].half + 1)) begin
    tb_fail("a refresh fell into the ACT sequence");
    acts.delete();
  end
  return acts;
endfunction

// The ACT after a PRE comes at the first rising edge that tRP allows
function automatic void check_trp(cmd_entry_t pre, cmd_entry_t act, timing_t t);
  if (act.half != rising_at_or_after(pre.half + t.rp_h))
    tb_fail($sformatf("ACT at PRE + %0d halves, want %0d (tRP)", act.half - pre.half,
                      rising_at_or_after(pre.half + t.rp_h) - pre.half));
endfunction

// Closes a row after a read or a write: the first access opens row A, the
// second one arrives after the first one's column command, so the bank
// gets an explicit PRE and an ACT of row B. Returns the PRE and both ACTs.
task automatic row_conflict(bit first_is_write, int bank, int row_a, int row_b, output bit valid,
                            output cmd_entry_t act_a, output cmd_entry_t pre,
                            output cmd_entry_t act_b, output longint last_column);
  int start;
  int index;
  int act_index;
  axi_burst first;
  axi_burst second;
  start = decoders[0].log.size();
  valid = 0;
  first = make_burst(0, first_is_write, 1, dram_addr(0, bank, row_a, 0), 0);
  masters[0].submit(first);
  wait_for_command(first_is_write ? DEC_WR : DEC_RD, 0, bank, start, 2000, index);
  if (index < 0) return;
  // Both bursts of the line
  wait_for_command(first_is_write ? DEC_WR : DEC_RD, 0, bank, index + 1, 2000, index);
  if (index < 0) return;
  last_column = decoders[0].log[index].half;
  if (decoders[0].log[index].auto_pre) tb_fail("first access closed its row with auto-precharge");
  second = make_burst(0, 0, 2, dram_addr(0, bank, row_b, 0), 0);
  masters[0].submit(second);
  wait_burst(first);
  wait_burst(second);
  act_index = decoders[0].find(DEC_ACT, 0, bank, 0, start);
  if (act_index < 0) begin
    tb_fail("no ACT of the first row");
    return;
  end
  act_a = decoders[0].log[act_index];
  index = decoders[0].find(DEC_PREPB, 0, bank, act_a.half, act_index);
  if (index < 0) begin
    tb_fail("no PREpb between the two rows");
    return;
  end
  pre   = decoders[0].log[index];
  index = decoders[0].find(DEC_ACT, 0, bank, pre.half, index);
  if (index < 0) begin
    tb_fail("no ACT of the second row");
    return;
  end
  act_b = decoders[0].log[index];
  if (act_a.row != row_t'(row_a) || act_b.row != row_t'(row_b))
    tb_fail($sformatf("ACT rows %0d and %0d, want %0d and %0d", act_a.row, act_b.row, row_a, row_b
            ));
  valid = !refresh_between(0, act_a.half, act_b.half + 1);
endtask

// The idle-close timer is set to one cycle so that each row is closed at
// its earliest legal half, whenever the conflicting request arrives
localparam bit [31:0] SCHED0_IDLE_CLOSE_ONE = 32'h0001_0140;

// ACT at T0, tRAS 95 halves: PRE at T47.5, then tRP 43 halves puts the
// next ACT at T22 after the PRE
task automatic test_timing_tras_trp();
  int samples;
  timing_t t;
  t = standard_timing();
  reset_dut();
  init_controller();
  apb.write(REG_SCHED0, SCHED0_IDLE_CLOSE_ONE);
  samples = 0;
  for (int s = 0; s < 4; s++) begin
    bit valid;
    cmd_entry_t act_a;
    cmd_entry_t pre;
    cmd_entry_t act_b;
    longint last_read;
    longint want_pre;
    row_conflict(0, 1 + 4 * s, 100 + s, 200 + s, valid, act_a, pre, act_b, last_read);
    if (!valid) continue;
    samples++;
    want_pre = act_a.half + t.ras_h;
    if (last_read + t.rtp_h > want_pre) want_pre = last_read + t.rtp_h;
    $display("tb_hbmc: ACT at half %0d, PRE %0d halves later, next ACT %0d halves after the PRE",
             act_a.half, pre.half - act_a.half, act_b.half - pre.half);
    if (pre.half != want_pre)
      tb_fail(
          $sformatf(
          "PRE at ACT + %0d halves, want %0d (tRAS)", pre.half - act_a.half, want_pre - act_a.half
          ));
    check_trp(pre, act_b, t);
  end
  if (samples == 0) tb_fail("every sample had a refresh in it");
endtask

// After a write, tWR counts from WR + (WL + 2) CK and puts the PRE on a
// rising edge, so the next ACT follows at PRE + 22 CK
task automatic test_timing_twr_trp();
  int samples;
  timing_t t;
  t = standard_timing();
  reset_dut();
  init_controller();
  apb.write(REG_SCHED0, SCHED0_IDLE_CLOSE_ONE);
  samples = 0;
  for (int s = 0; s < 4; s++) begin
    bit valid;
    cmd_entry_t act_a;
    cmd_entry_t pre;
    cmd_entry_t act_b;
    longint last_write;
    longint want_pre;
    row_conflict(1, 2 + 4 * s, 300 + s, 400 + s, valid, act_a, pre, act_b, last_write);
    if (!valid) continue;
    samples++;
    want_pre = act_a.half + t.ras_h;
    if (last_write + 2 * (t.wl + 2) + t.wr_h > want_pre)
      want_pre = last_write + 2 * (t.wl + 2) + t.wr_h;
    $display("tb_hbmc: WR at half %0d, PRE %0d halves later, next ACT %0d halves after the PRE",
             last_write, pre.half - last_write, act_b.half - pre.half);
    if (pre.half != want_pre)
      tb_fail($sformatf(
              "PRE at last WR + %0d halves, want %0d (tWR)",
              pre.half - last_write,
              want_pre - last_write
              ));
    check_trp(pre, act_b, t);
  end
  if (samples == 0) tb_fail("every sample had a refresh in it");
endtask

// Eight reads to closed banks of one PC: four ACTs at tRRD, the fifth held
// to T25 by tFAW, and no window of 25 CK with five ACTs
task automatic test_timing_tfaw();
  int start;
  timing_t t;
  cmd_entry_t acts[$];
  t = standard_timing();
  reset_dut();
  init_controller();
  start = decoders[0].log.size();
  for (int n = 0; n < 8; n++) void'(read_line(0, dram_addr(0, n, 500 + n, 0), n));
  wait_idle(5000);
  acts = eight_acts_since(start);
  if (acts.size() == 0) return;
  for (int k = 1; k < acts.size(); k++) begin
    if (acts[k].half - acts[k-1].half < 2 * t.rrd)
      tb_fail(
          $sformatf(
          "ACT %0d at %0d halves after the previous one (tRRD)", k, acts[k].half - acts[k-1].half));
    if (k >= 4 && acts[k].half - acts[k-4].half < 2 * t.faw)
      tb_fail($sformatf("five ACTs within %0d halves (tFAW)", acts[k].half - acts[k-4].half));
  end
  $display("tb_hbmc: ACTs at halves +%0d +%0d +%0d +%0d, fifth at +%0d", 0,
           acts[1].half - acts[0].half, acts[2].half - acts[0].half, acts[3].half - acts[0].half,
           acts[4].half - acts[0].half);
  if (acts[4].half != acts[0].half + 2 * t.faw)
    tb_fail($sformatf(
            "fifth ACT at T%0d.%0d, want T%0d",
            (acts[4].half - acts[0].half) / 2,
            5 * ((acts[4].half - acts[0].half) % 2),
            t.faw
            ));
endtask
