// Latency range of the MR1 and MR2 shadows, and the copy an UPDATE takes

localparam bit [27:0] LATENCY_DETAIL = 28'd3;
localparam int LATENCY_RL_HIGH = 63;
localparam int LATENCY_WL_HIGH = 31;
// Longer than the power-up wait and the MRS sequence of an initialization
localparam int LATENCY_INIT_WAIT = 3000;
// Longer than a quiesce and the MRS of an update under this traffic
localparam int LATENCY_UPDATE_WATCH = 600;

typedef struct packed {
  int address;
  int value;
} latency_setting_t;

// Out-of-range settings of MR2 (RL) and MR1 (WL), each one below and above
localparam latency_setting_t LATENCY_ILLEGAL[4] = '{
    '{address: 2, value: 3},
    '{address: 2, value: 64},
    '{address: 1, value: 3},
    '{address: 1, value: 0}
};

function automatic bit [31:0] latency_last(int channel);
  return {1'b0, 3'(channel), LATENCY_DETAIL};
endfunction

// MRS of one channel from a log index on, as "MRn=op" words
function automatic string latency_mrs_list(int channel, int from_index);
  string text;
  text = "";
  for (int k = from_index; k < decoders[channel].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[channel].log[k];
    if (e.kind != DEC_MRS) continue;
    text = {text, (text == "") ? "" : " ", $sformatf("MR%0d=%0d", e.mr_addr, e.mr_op)};
  end
  return text;
endfunction

// The MRS of one channel from a log index on must be exactly one MR1 with wl
// and one MR2 with rl, in either order
function automatic void latency_check_mrs(int channel, int from_index, int wl, int rl, string what);
  int ops[int];
  int total;
  total = 0;
  for (int k = from_index; k < decoders[channel].log.size(); k++) begin
    if (decoders[channel].log[k].kind != DEC_MRS) continue;
    total++;
    ops[decoders[channel].log[k].mr_addr] = decoders[channel].log[k].mr_op;
  end
  if (total != 2 || !ops.exists(1) || !ops.exists(2) || ops[1] != wl || ops[2] != rl)
    tb_fail(
        $sformatf(
        "%s sent %s, want MR1=%0d and MR2=%0d", what, latency_mrs_list(channel, from_index), wl, rl
        ));
endfunction

// Writes of the MR1 and MR2 shadows of one channel
task automatic latency_write_shadows(int channel, int wl, int rl);
  apb.write(reg_mr(channel, 1), 32'(wl));
  apb.write(reg_mr(channel, 2), 32'(rl));
endtask

// ---------------------------------------------------------------------------
// INIT_REQ with a latency out of range

// One refused INIT_REQ. With fix_late the shadow is corrected by the next
// APB write, which must not matter because the check takes the shadows of the
// INIT_REQ cycle. The channel must see only NOPs, with RESET_n held low.
task automatic latency_refused_init(int channel, latency_setting_t setting, int good_value,
                                    int want_count, bit fix_late);
  bit [31:0] status;
  string what;
  what = $sformatf(
      "INIT_REQ with MR%0d = %0d on channel %0d%s",
      setting.address,
      setting.value,
      channel,
      fix_late ? ", corrected in the next write" : ""
  );
  apb.write(reg_mr(channel, setting.address), 32'(setting.value));
  apb.write(REG_CTRL, CTRL_INIT_REQ | CTRL_ECC_EN);
  tb_cover_pkg::hit("latency_refused_init");
  if (fix_late) apb.write(reg_mr(channel, setting.address), 32'(good_value));
  for (int waited = 0; waited < LATENCY_INIT_WAIT; waited += 100) begin
    repeat (100) @(posedge clk);
    apb.read(REG_STATUS, status);
    if (status & STATUS_INIT_DONE) begin
      tb_fail($sformatf("%s: INIT_DONE set after %0d cycles", what, waited));
      break;
    end
  end
  foreach (channels[c]) begin
    if (phy_reset_n[c] !== 1'b0)
      tb_fail($sformatf("%s: phy_reset_n of channel %0d released", what, c));
    if (decoders[c].log.size() != 0)
      tb_fail($sformatf(
              "%s: channel %0d received %0d commands (MRS %s)",
              what,
              c,
              decoders[c].log.size(),
              latency_mrs_list(
                  c, 0
              )
              ));
  end
  check_error_log(EVT_ILLEGAL_CFG, want_count, latency_last(channel), what);
  apb.write(reg_mr(channel, setting.address), 32'(good_value));
endtask

// Every illegal setting on the last channel is refused at INIT_REQ, then
// initialization at the edge values of +RL_EDGE and +WL_EDGE completes and
// carries checked traffic
task automatic test_latency_range_init();
  int rl;
  int wl;
  int refused;
  int bad_channel;
  timing_t t;
  rl = LATENCY_RL_HIGH;
  wl = LATENCY_WL_HIGH;
  void'($value$plusargs("RL_EDGE=%d", rl));
  void'($value$plusargs("WL_EDGE=%d", wl));
  bad_channel = NUM_CHANNELS - 1;
  reset_dut();

  // Refusals, from reset values elsewhere
  refused = 0;
  foreach (LATENCY_ILLEGAL[k]) begin
    refused++;
    latency_refused_init(bad_channel, LATENCY_ILLEGAL[k],
                         (LATENCY_ILLEGAL[k].address == 2) ? 16 : 8, refused, 0);
  end
  refused++;
  latency_refused_init(bad_channel, LATENCY_ILLEGAL[1], 16, refused, 1);

  // Edge values on every channel, with tRTW to match
  t = timing_with_latency(rl, wl);
  write_timing_set(t);
  foreach (channels[c]) begin
    latency_write_shadows(c, wl, rl);
    hand_over_timing(c, t);
  end
  tb_cover_pkg::hit($sformatf("latency_init_rl%0d_wl%0d", rl, wl));
  init_zeroed(4096);
  foreach (channels[c])
    if (channels[c].mr_value(2) != 8'(rl) || channels[c].mr_value(1) != 8'(wl))
      tb_fail($sformatf(
              "channel %0d initialized to MR2 %0d and MR1 %0d, want %0d and %0d",
              c,
              channels[c].mr_value(
                  2
              ),
              channels[c].mr_value(
                  1
              ),
              rl,
              wl
              ));
  check_error_log(EVT_ILLEGAL_CFG, refused, latency_last(bad_channel), "edge values accepted");

  random_traffic(80, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000, "traffic at the edge values");
  $display("tb_hbmc: %0d INIT_REQ refused, then initialized at RL %0d and WL %0d", refused, rl, wl);
endtask

// ---------------------------------------------------------------------------
// UPDATE with a latency out of range

// One write of UPDATE. The channels of request that are not in refuse must
// raise UPDATE_BUSY, commit t and end; those in refuse must never show
// UPDATE_BUSY and send no MRS. The log must then hold want_count events with
// LAST from want_source. An update still running at the end is reported in
// stuck, so that the test can stop instead of waiting on a hung channel.
task automatic latency_update_write(bit [3:0] request, bit [3:0] refuse, timing_t t, int want_count,
                                    int want_source, output bit stuck);
  bit [31:0] status;
  bit [3:0] accepted;
  bit [3:0] handed;
  bit [3:0] seen;
  bit [3:0] busy;
  int start[NUM_CHANNELS];
  logic [7:0] mr_before[NUM_CHANNELS][2];
  string what;
  int waited;
  int open_bursts;
  what = $sformatf("UPDATE %b with channels %b out of range", request, refuse);
  accepted = request & ~refuse;
  foreach (channels[c]) begin
    start[c] = decoders[c].log.size();
    mr_before[c][0] = channels[c].mr_value(1);
    mr_before[c][1] = channels[c].mr_value(2);
  end
  open_bursts = 0;
  foreach (masters[p]) open_bursts += masters[p].wr_open.size() + masters[p].rd_open.size();
  if (open_bursts == 0) tb_fail($sformatf("%s: no burst open at the write", what));
  apb.write(REG_UPDATE, 32'(request));
  if (refuse != 0) tb_cover_pkg::hit("latency_refused_update");
  if (accepted != 0 && refuse != 0) tb_cover_pkg::hit("latency_refused_update_mixed");

  // Accepted channels get the new set when their bit falls, as in
  // update_channel, and the refused ones are watched meanwhile
  seen   = 0;
  handed = 0;
  waited = 0;
  repeat (4) @(posedge clk);
  while (waited < 20_000) begin
    apb.read(REG_STATUS, status);
    waited += 3;
    busy = 4'(status[STATUS_UPDATE_BUSY_SHIFT+:NUM_CHANNELS]);
    seen |= busy & refuse;
    foreach (channels[c]) begin
      if (accepted[c] && !handed[c] && !busy[c]) begin
        hand_over_timing(c, t);
        handed[c] = 1'b1;
      end
    end
    if (handed == accepted && waited >= LATENCY_UPDATE_WATCH && busy == 0) break;
  end
  if (handed != accepted)
    tb_fail($sformatf("%s: accepted channels %b did not end, STATUS %h", what, accepted, status));
  stuck = busy != 0;
  if (stuck)
    tb_fail($sformatf("%s: updates %b still running after %0d cycles", what, busy, waited));
  if (seen != 0) tb_fail($sformatf("%s: UPDATE_BUSY seen on refused channels %b", what, seen));
  foreach (channels[c]) begin
    string sent;
    sent = latency_mrs_list(c, start[c]);
    if (refuse[c] && sent != "")
      tb_fail($sformatf("%s: refused channel %0d sent %s", what, c, sent));
    if (refuse[c] && (channels[c].mr_value(
            1
        ) != mr_before[c][0] || channels[c].mr_value(
            2
        ) != mr_before[c][1]))
      tb_fail($sformatf(
              "%s: refused channel %0d now at MR1 %0d and MR2 %0d",
              what,
              c,
              channels[c].mr_value(
                  1
              ),
              channels[c].mr_value(
                  2
              )
              ));
    if (accepted[c] && (channels[c].mr_value(1) != t.wl || channels[c].mr_value(2) != t.rl))
      tb_fail($sformatf(
              "%s: channel %0d now at MR1 %0d and MR2 %0d, want %0d and %0d",
              what,
              c,
              channels[c].mr_value(
                  1
              ),
              channels[c].mr_value(
                  2
              ),
              t.wl,
              t.rl
              ));
  end
  check_error_log(EVT_ILLEGAL_CFG, want_count, latency_last(want_source), what);
endtask

// Refused updates while traffic runs. In the large build one write names a
// good and a bad channel, with a third channel bad but not named, and
// another names two bad channels. Then channel 0 is refused at each illegal
// setting, with a faster tRCDRD in the shadow set that no refused update may
// commit. Legal updates follow on every channel, and the traffic must end
// complete and correct.
task automatic test_latency_range_update();
  timing_t fast;
  timing_t good;
  int refused;
  bit stuck;
  reset_dut();
  init_zeroed(4096);
  fast = standard_timing();
  fast.rcdrd = 10;
  good = timing_with_latency(20, 10);
  refused = 0;

  // A good and a bad channel in one write, then two bad ones
  if (NUM_CHANNELS >= 4) begin
    write_timing_set(good);
    latency_write_shadows(1, good.wl, good.rl);
    apb.write(reg_mr(2, 2), 64);
    apb.write(reg_mr(3, 1), 0);
    background_traffic(40);
    repeat (60) @(posedge clk);
    refused++;
    latency_update_write(4'b0110, 4'b0100, good, refused, 2, stuck);
    if (stuck) return;
    background_traffic(40);
    repeat (60) @(posedge clk);
    refused += 2;
    latency_update_write(4'b1100, 4'b1100, good, refused, 2, stuck);
    if (stuck) return;
    apb.write(reg_mr(2, 2), 16);
    apb.write(reg_mr(3, 1), 8);
  end

  // Channel 0 alone
  write_timing_set(fast);
  foreach (LATENCY_ILLEGAL[k]) begin
    background_traffic(40);
    repeat (60) @(posedge clk);
    apb.write(reg_mr(0, LATENCY_ILLEGAL[k].address), 32'(LATENCY_ILLEGAL[k].value));
    refused++;
    latency_update_write(4'b0001, 4'b0001, fast, refused, 0, stuck);
    if (stuck) return;
    apb.write(reg_mr(0, LATENCY_ILLEGAL[k].address), (LATENCY_ILLEGAL[k].address == 2) ? 16 : 8);
  end

  // Legal updates under traffic
  background_traffic(60);
  repeat (60) @(posedge clk);
  foreach (channels[c]) begin
    if (c == 1 && NUM_CHANNELS >= 4) continue;
    update_channel(c, good, 8'h00);
    if (channels[c].mr_value(2) != good.rl || channels[c].mr_value(1) != good.wl)
      tb_fail($sformatf(
              "legal update: channel %0d at MR2 %0d and MR1 %0d",
              c,
              channels[c].mr_value(
                  2
              ),
              channels[c].mr_value(
                  1
              )
              ));
  end
  check_error_log(EVT_ILLEGAL_CFG, refused, latency_last(0), "legal updates");
  wait_idle(100_000, "traffic across the refused updates");
  $display("tb_hbmc: %0d channel updates refused, legal updates to RL %0d and WL %0d done",
           refused, good.rl, good.wl);
endtask

// ---------------------------------------------------------------------------
// Shadow writes while an update runs

// Smallest ACT-to-RD distance in CK on one PC and bank from a log index on
function automatic int latency_act_to_rd(int channel, int pc, int bank, int from_index);
  int best;
  longint act_half;
  best = -1;
  act_half = -1;
  for (int k = from_index; k < decoders[channel].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[channel].log[k];
    if (e.pc != pc || e.bank != bank_t'(bank)) continue;
    if (e.kind == DEC_ACT) act_half = e.half;
    if (e.kind == DEC_RD && act_half >= 0) begin
      if (best < 0 || (e.half - act_half) / 2 < best) best = int'((e.half - act_half) / 2);
      act_half = -1;
    end
  end
  return best;
endfunction

// Reads of two rows of one bank in turn, so that every read needs an ACT
task automatic latency_row_reads(int bank, int reads);
  for (int n = 0; n < reads; n++) void'(read_line(0, dram_addr(0, bank, 2 + n % 2, 0), n % 4));
  wait_idle(50_000, "alternating rows");
endtask

// Writes one line of never-written memory and returns its first burst as
// the channel model stores it once the WR has reached the device
task automatic latency_stored_write(int bank, int row, output logic [BURST_UI*DQ_BITS-1:0] data,
                                    output logic [BURST_UI-1:0][ECC_BITS-1:0] ecc);
  axi_burst b;
  int waited;
  b = write_line(0, dram_addr(0, bank, row, 0), 1);
  wait_burst(b);
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    channels[0].read_burst(0, bank, row, 0, data, ecc);
  end while (data == '0 && waited < 20_000);
  if (data == '0)
    tb_fail($sformatf("the write of bank %0d row %0d never reached the device", bank, row));
endtask

// Software requests an update of channel 0 to set A (tRCDRD 26, RL 20, WL
// 10, ECC on) and, while UPDATE_BUSY is set, writes set B (tRCDRD 10, RL 22,
// WL 12, ECC off). The update must commit A, so the channel model holds A,
// reads meet its tRCDRD and a new write carries check symbols. A second
// UPDATE then commits B: rows open sooner, and a new write drives its ECC
// pins 0.
localparam int LATENCY_COPY_READS = 32;

task automatic test_update_copy();
  timing_t first;
  timing_t second;
  bit [31:0] status;
  int start;
  int mark;
  int gap_first;
  int gap_second;
  int position;
  logic [BURST_UI*DQ_BITS-1:0] data;
  logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
  rs_check::rs_result_e result;
  reset_dut();
  init_zeroed(4096);
  first = timing_with_latency(20, 10);
  first.rcdrd = 26;
  second = timing_with_latency(22, 12);
  second.rcdrd = 10;

  // Request A with traffic queued, then write B behind it
  write_timing_set(first);
  latency_write_shadows(0, first.wl, first.rl);
  background_traffic(40);
  repeat (40) @(posedge clk);
  start = decoders[0].log.size();
  apb.write(REG_UPDATE, 32'h1);
  apb.write(REG_T_RCDRD, 32'(second.rcdrd));
  apb.write(REG_CTRL, 32'h0);
  latency_write_shadows(0, second.wl, second.rl);
  apb.read(REG_STATUS, status);
  if (!status[STATUS_UPDATE_BUSY_SHIFT]) begin
    tb_fail($sformatf("STATUS %h: the update had ended before set B was written", status));
    return;
  end
  tb_cover_pkg::hit("update_shadow_write_busy");
  finish_update(0, first);
  $display("tb_hbmc: the first update sent %s", latency_mrs_list(0, start));
  latency_check_mrs(0, start, first.wl, first.rl, "the first update");
  wait_idle(50_000, "traffic across the first update");

  // Set A in force
  mark = decoders[0].log.size();
  latency_row_reads(3, LATENCY_COPY_READS);
  gap_first = latency_act_to_rd(0, 0, 3, mark);
  latency_stored_write(5, 7, data, ecc);
  result = rs_check::classify(data, ecc, position);
  if (result != rs_check::RS_CLEAN || ecc == '0)
    tb_fail($sformatf(
            "after the first update a write stored ECC %h (%s), want its check symbols",
            ecc,
            result.name()
            ));

  // Set B by a second request
  start = decoders[0].log.size();
  apb.write(REG_UPDATE, 32'h1);
  finish_update(0, second);
  $display("tb_hbmc: the second update sent %s", latency_mrs_list(0, start));
  latency_check_mrs(0, start, second.wl, second.rl, "the second update");
  mark = decoders[0].log.size();
  latency_row_reads(3, LATENCY_COPY_READS);
  gap_second = latency_act_to_rd(0, 0, 3, mark);
  latency_stored_write(5, 9, data, ecc);
  if (ecc != '0) tb_fail($sformatf("after the second update a write stored ECC %h, want 0", ecc));
  $display(
      "tb_hbmc: smallest ACT to RD %0d CK under set A (tRCDRD %0d), %0d CK under set B (tRCDRD %0d)",
      gap_first, first.rcdrd, gap_second, second.rcdrd);
  if (gap_second < 0 || gap_second >= first.rcdrd)
    tb_fail("no read opened its row sooner than set A allows after the second update");
endtask
