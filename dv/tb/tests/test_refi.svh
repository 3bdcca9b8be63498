// tREFI cut and restored under traffic, checked by the channel models and
// the command log

// A legal change. The specification keeps the postponement and window
// limits for every tREFI of at least the REFab latency (536 CK with the
// standard set) and across any change between such values, because a commit
// charges at most once.
localparam int REFI_LATENCY_CK = 536;
localparam int REFI_MAX_POSTPONED = 8;
localparam int REFI_MAX_PER_WINDOW = 9;

// Round limit F of the specification, rounded down to whole CK. REFpb mode
// sends REFpb rounds only where tREFI is above it and refreshes as REFab
// mode does at or below it.
function automatic int refi_round_limit(timing_t t);
  int sids;
  int close_halves;
  sids = 1 << SID_BITS;
  close_halves = 2 * (int'(t.wl) + 2) + int'(t.wr_h);
  if (int'(t.ras_h) > close_halves) close_halves = int'(t.ras_h);
  return 32 * sids * int'(t.rrefd) +
      (sids - 1) * ((int'(t.rfcpb) > 2 * int'(t.rrefd)) ? int'(t.rfcpb) - 2 * int'(t.rrefd) : 0) +
      int'(t.rfcpb) + (close_halves + int'(t.rp_h)) / 2 + int'(t.rfcab) + 64 * sids + 31;
endfunction

function automatic bit refi_change_legal(int from_ck, int to_ck);
  return from_ck >= REFI_LATENCY_CK && to_ck >= REFI_LATENCY_CK;
endfunction

// tREFI in force from each half on, as the channel models take it
longint refi_from_half[$];
int refi_value_ck[$];

// Writes T_REFI alone and updates every channel. Each channel model takes the
// new value when its UPDATE_BUSY bit is seen low after it was seen high,
// which is a few cycles after the controller's commit, so for a cut the model
// charges up to that late.
task automatic refi_commit(int refi_ck);
  bit [31:0] value;
  bit [NUM_CHANNELS-1:0] pending;
  bit [NUM_CHANNELS-1:0] started;
  int waited;
  apb.write(REG_T_REFI, 32'(refi_ck));
  apb.write(REG_UPDATE, 32'((1 << NUM_CHANNELS) - 1));
  pending = '1;
  started = '0;
  waited  = 0;
  while (pending != '0 && waited < 50_000) begin
    apb.read(REG_STATUS, value);
    waited += 3;
    foreach (channels[c]) begin
      if (value[STATUS_UPDATE_BUSY_SHIFT+c]) started[c] = 1'b1;
      if (pending[c] && started[c] && !value[STATUS_UPDATE_BUSY_SHIFT+c]) begin
        timing_t t;
        t = channel_timing[c];
        t.refi = REFI_BITS'(refi_ck);
        hand_over_timing(c, t);
        pending[c] = 1'b0;
      end
    end
  end
  refi_from_half.push_back(HALVES_PER_CYCLE * cycle);
  refi_value_ck.push_back(refi_ck);
  if (pending != '0) tb_fail($sformatf("tREFI update to %0d CK did not finish", refi_ck));
  $display("tb_hbmc: cycle %0d: tREFI %0d CK committed", cycle, refi_ck);
endtask

// REFpb rounds of every channel from the command log, counted from one half
// on. A round closes when all 16 banks of its SID are refreshed, or is cut
// short by a REFab. A bank refreshed twice in one round counts as a repeat.
// The whole log is followed, so a round open at from_half is judged whole.
function automatic void refi_rounds(longint from_half, output int complete, output int cut_short,
                                    output int repeats);
  complete  = 0;
  cut_short = 0;
  repeats   = 0;
  foreach (decoders[c]) begin
    logic [BANKS_PER_SID-1:0] round[2][1 << MAX_SID_BITS];
    for (int pc = 0; pc < 2; pc++)
      for (int sid = 0; sid < (1 << MAX_SID_BITS); sid++) round[pc][sid] = '0;
    foreach (decoders[c].log[k]) begin
      cmd_entry_t e;
      int sid;
      int bank;
      e = decoders[c].log[k];
      if (e.kind == DEC_REFAB) begin
        for (int other = 0; other < (1 << MAX_SID_BITS); other++) begin
          if (round[e.pc][other] != '0 && e.half >= from_half) cut_short++;
          round[e.pc][other] = '0;
        end
      end
      if (e.kind != DEC_REFPB) continue;
      sid  = int'(e.bank) / BANKS_PER_SID;
      bank = int'(e.bank) % BANKS_PER_SID;
      if (round[e.pc][sid][bank]) repeats++;
      round[e.pc][sid][bank] = 1'b1;
      if (&round[e.pc][sid]) begin
        if (e.half >= from_half) complete++;
        round[e.pc][sid] = '0;
      end
    end
  end
endfunction

function automatic longint refi_halves_at(longint half);
  longint halves;
  halves = 2 * longint'(standard_timing().refi);
  foreach (refi_from_half[k]) if (refi_from_half[k] <= half) halves = 2 * longint'(refi_value_ck[k]);
  return halves;
endfunction

// True while a payment made at paid_half is still in the rolling window at
// half now. The specification has it leave once it is one tREFI old, with
// the tREFI in force at each moment, and a later rise does not bring it back,
// so it must have stayed younger than tREFI up to the last half of every
// span of one tREFI.
function automatic bit refi_in_window(longint paid_half, longint now);
  longint span_start;
  longint span_end;
  longint halves;
  span_start = paid_half;
  halves = refi_halves_at(paid_half);
  foreach (refi_from_half[k]) begin
    if (refi_from_half[k] <= span_start) continue;
    if (refi_from_half[k] > now) break;
    span_end = refi_from_half[k] - 1;
    if (span_end - paid_half >= halves) return 0;
    span_start = refi_from_half[k];
    halves = 2 * longint'(refi_value_ck[k]);
  end
  return now - paid_half < halves;
endfunction

// Payments per SID from the command log, each REFab paying every SID of its
// PC and each completed REFpb round its own SID. At most 9 may be in the
// rolling window at any payment. The testbench knows a commit only from the
// UPDATE_BUSY read that finds it done, a few cycles late, so across a rise
// we may keep a payment slightly longer than the specification does.
function automatic int refi_window_excess(output int most);
  int excess;
  excess = 0;
  most   = 0;
  foreach (decoders[c]) begin
    longint paid[2][1 << MAX_SID_BITS][$];
    logic [BANKS_PER_SID-1:0] round[2][1 << MAX_SID_BITS];
    for (int pc = 0; pc < 2; pc++)
      for (int sid = 0; sid < (1 << MAX_SID_BITS); sid++) begin
        round[pc][sid] = '0;
        paid[pc][sid].delete();
      end
    foreach (decoders[c].log[k]) begin
      cmd_entry_t e;
      int sid;
      e = decoders[c].log[k];
      if (e.kind == DEC_REFAB) begin
        for (int other = 0; other < (1 << SID_BITS); other++) begin
          round[e.pc][other] = '0;
          paid[e.pc][other].push_back(e.half);
        end
      end
      if (e.kind != DEC_REFPB) continue;
      sid = int'(e.bank) / BANKS_PER_SID;
      round[e.pc][sid][int'(e.bank)%BANKS_PER_SID] = 1'b1;
      if (&round[e.pc][sid]) begin
        round[e.pc][sid] = '0;
        paid[e.pc][sid].push_back(e.half);
      end
    end
    for (int pc = 0; pc < 2; pc++)
      for (int sid = 0; sid < (1 << SID_BITS); sid++)
        foreach (paid[pc][sid][i]) begin
          int count;
          count = 0;
          for (int j = i; j >= 0; j--) if (refi_in_window(paid[pc][sid][j], paid[pc][sid][i])) count++;
          if (count > most) most = count;
          if (count > REFI_MAX_PER_WINDOW) begin
            if (excess == 0)
              $display("tb_hbmc: channel %0d PC%0d SID%0d: payment %0d in the window at T%0d",
                       c, pc, sid, count, paid[pc][sid][i] / 2);
            excess++;
          end
        end
  end
  return excess;
endfunction

// REFpb rounds of channel 0, followed through the command log as it grows
int refi_scan_next;
logic [BANKS_PER_SID-1:0] refi_scan_round[2][1 << MAX_SID_BITS];

// True while a REFpb round of channel 0 has some but not all of its banks
// done
function automatic bit refi_round_open();
  for (; refi_scan_next < decoders[0].log.size(); refi_scan_next++) begin
    cmd_entry_t e;
    int sid;
    e = decoders[0].log[refi_scan_next];
    if (e.kind == DEC_REFAB)
      for (int other = 0; other < (1 << MAX_SID_BITS); other++) refi_scan_round[e.pc][other] = '0;
    if (e.kind != DEC_REFPB) continue;
    sid = int'(e.bank) / BANKS_PER_SID;
    refi_scan_round[e.pc][sid][int'(e.bank)%BANKS_PER_SID] = 1'b1;
    if (&refi_scan_round[e.pc][sid]) refi_scan_round[e.pc][sid] = '0;
  end
  for (int pc = 0; pc < 2; pc++)
    for (int sid = 0; sid < (1 << MAX_SID_BITS); sid++)
      if (refi_scan_round[pc][sid] != '0) return 1;
  return 0;
endfunction

// Waits for the point of a change: in REFpb mode a round of channel 0 partly
// done, in REFab mode the last sixteenth of channel 0's tREFI, where a cut
// finds the most CK already counted. In REFpb mode we first wait up to two
// intervals for a partial round in the last quarter, and then take any
// partial round. The commit follows about 36 cycles later.
task automatic refi_wait_change_point(bit per_bank, int refi_cycles, string what,
                                      inout int worst);
  int phase_worst;
  for (int n = 0; n < 4 * refi_cycles; n++) begin
    longint remaining;
    bit late;
    remaining = channels[0].refresh_next_due() - HALVES_PER_CYCLE * cycle;
    late = remaining > 0 && remaining < HALVES_PER_CYCLE * refi_cycles / (per_bank ? 4 : 16);
    if ((per_bank && refi_round_open() && (late || n >= 2 * refi_cycles)) ||
        (!per_bank && late)) begin
      $display("tb_hbmc: cycle %0d: %s with %0d CK of channel 0's tREFI left%s", cycle, what,
               remaining / 2, per_bank ? " and a REFpb round of channel 0 partly done" : "");
      return;
    end
    run_and_watch_debt(1, phase_worst);
    if (phase_worst > worst) worst = phase_worst;
  end
  tb_fail($sformatf("%s: no change point found in %0d cycles", what, 4 * refi_cycles));
endtask

// +PER_BANK selects REFpb mode, +LONG and +SHORT the two tREFI in CK and
// +URGENT the urgency level. The cut and the return both land mid-round in
// REFpb mode and late in the interval in REFab mode. A short tREFI at or
// below the round limit makes REFpb mode refresh as REFab mode does, so the
// return is then timed as in REFab mode and no REFpb may go out meanwhile.
task automatic test_refi_change();
  int per_bank;
  int long_ck;
  int short_ck;
  int urgent;
  int worst;
  int phase_worst;
  int alarms;
  int complete;
  int cut_short;
  int repeats;
  int excess;
  int most_in_window;
  int round_limit;
  bit short_rounds;
  int short_refpb;
  int short_refab;
  longint start_half;
  longint cut_half;
  longint short_from;
  longint short_to;
  per_bank = 0;
  long_ck  = 8000;
  short_ck = 2000;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("LONG=%d", long_ck));
  void'($value$plusargs("SHORT=%d", short_ck));
  urgent = per_bank ? 1 : 4;
  void'($value$plusargs("URGENT=%d", urgent));
  if (!refi_change_legal(long_ck, short_ck))
    $fatal(1, "tREFI %0d to %0d CK is not a legal change", long_ck, short_ck);

  reset_dut();
  refi_from_half.delete();
  refi_value_ck.delete();
  refi_scan_next = 0;
  for (int pc = 0; pc < 2; pc++)
    for (int sid = 0; sid < (1 << MAX_SID_BITS); sid++) refi_scan_round[pc][sid] = '0;
  init_zeroed(4096);
  apb.write(REG_REFRESH, refresh_value(per_bank, urgent, 0, 0, 0));
  refi_commit(long_ck);
  write_random_lines(4096);
  foreach (masters[p]) masters[p].set_backpressure(20, 90, 2, 0);
  background_traffic(8000);
  start_half = HALVES_PER_CYCLE * cycle;
  worst = 0;

  round_limit = refi_round_limit(channel_timing[0]);
  short_rounds = short_ck > round_limit;

  // Long tREFI, then the cut
  run_and_watch_debt(2 * long_ck / CK_PER_CYCLE, phase_worst);
  if (phase_worst > worst) worst = phase_worst;
  refi_wait_change_point(per_bank, long_ck / CK_PER_CYCLE, "cut of tREFI", worst);
  refi_commit(short_ck);
  cut_half = HALVES_PER_CYCLE * cycle;
  short_from = cut_half + HALVES_PER_CYCLE * 8;
  run_and_watch_debt(6 * short_ck / CK_PER_CYCLE, phase_worst);
  if (phase_worst > worst) worst = phase_worst;

  // Back to the long tREFI. The commit comes a few cycles before the
  // STATUS read that shows it, and the round limit follows it within four
  // cycles, so 8 cycles after that read also cover a REFpb granted just
  // before and still on its way to the pins.
  refi_wait_change_point(per_bank && short_rounds, short_ck / CK_PER_CYCLE, "return of tREFI",
                         worst);
  short_to = HALVES_PER_CYCLE * cycle;
  refi_commit(long_ck);
  run_and_watch_debt(2 * long_ck / CK_PER_CYCLE, phase_worst);
  if (phase_worst > worst) worst = phase_worst;

  drop_unsent();
  wait_idle(50_000, "traffic across tREFI changes");
  err_count(EVT_REFRESH_ALARM, alarms);
  refi_rounds(cut_half, complete, cut_short, repeats);
  excess = refi_window_excess(most_in_window);
  $display("tb_hbmc: tREFI %0d to %0d CK and back, %s, URGENT %0d: largest debt %0d, REFRESH_ALARM %0d",
           long_ck, short_ck, per_bank ? "REFpb" : "REFab", urgent, worst, alarms);
  $display("tb_hbmc: from the cut on, %0d REFpb rounds complete, %0d cut short by REFab, %0d repeated banks",
           complete, cut_short, repeats);
  $display("tb_hbmc: at most %0d payments of a SID within one tREFI, %0d payments past %0d",
           most_in_window, excess, REFI_MAX_PER_WINDOW);
  foreach (decoders[c])
    $display("tb_hbmc: channel %0d: %0d REFab and %0d REFpb from the first change", c,
             decoders[c].count(DEC_REFAB, -1, start_half, ALL_TIME),
             decoders[c].count(DEC_REFPB, -1, start_half, ALL_TIME));
  short_refpb = 0;
  short_refab = 0;
  foreach (decoders[c]) begin
    short_refpb += decoders[c].count(DEC_REFPB, -1, short_from, short_to);
    short_refab += decoders[c].count(DEC_REFAB, -1, short_from, short_to);
  end
  $display("tb_hbmc: round limit %0d CK, at the short tREFI %0d REFab and %0d REFpb", round_limit,
           short_refab, short_refpb);
  if (per_bank && !short_rounds && short_refpb != 0)
    tb_fail($sformatf("%0d REFpb at tREFI %0d CK, at or below the round limit %0d CK",
                      short_refpb, short_ck, round_limit));
  if (short_refab + short_refpb == 0) tb_fail("no refresh at the short tREFI");
  if (worst > REFI_MAX_POSTPONED) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
  if (excess != 0)
    tb_fail($sformatf("%0d payments were over %0d within one tREFI", excess, REFI_MAX_PER_WINDOW));
  if (repeats != 0) tb_fail($sformatf("%0d REFpb repeated a bank within its round", repeats));
  if (per_bank && complete == 0) tb_fail("no REFpb round completed after the cut");
  if (model.checked_bytes == 0) tb_fail("no read data was compared");
endtask
