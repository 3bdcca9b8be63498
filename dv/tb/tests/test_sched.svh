// Scheduler stress tests

localparam bit [31:0] SCHED0_DEFAULT = 32'h0001_0040;

// Test state that a reset in the middle must restore
string sched_kind;
timing_t sched_timing;
bit [31:0] sched_refresh;
bit [31:0] sched_sched0;
bit [31:0] sched_sched1;
longint sched_epoch;
longint sched_reset_cycle;
int sched_resets;
int sched_bursts;
int sched_write_pct;
int sched_banks[NUM_PORTS][$];
int sched_rows[NUM_PORTS][$];
bit sched_touched[NUM_PORTS][longint unsigned];

function automatic int build_banks();
  return BANKS_PER_SID << SID_BITS;
endfunction

// Binding limits seen on the command log, as independent arithmetic on the
// interface timing rules
typedef struct {
  int tras_bound;
  int ras_auto_bound;
  int trtp_bound;
  int twr_bound;
  int trp_bound;
  int trc_bound;
  int auto_closes;
  int closes_after_write;
  int write_to_read;
  int read_to_write;
  int wtr_bound;
  int rtw_bound;
  longint min_act_to_pre;
  longint min_pre_to_act;
  longint min_act_to_act;
  longint min_write_to_read;
  longint min_read_to_write;
} bind_stats_t;

function automatic int bank_group_of(timing_t t, bank_t bank);
  logic [BA_BITS-1:0] ba;
  ba = bank[BA_BITS-1:0];
  return int'(bank >> BA_BITS) * 4 + int'({ba[t.bg_sel[1]], ba[t.bg_sel[0]]});
endfunction

function automatic void collect_binding(int channel, longint from_half, output bind_stats_t s);
  timing_t t;
  bit open[2][MAX_BANKS];
  bit last_was_write[2][MAX_BANKS];
  longint act_at[2][MAX_BANKS];
  longint close_at[2][MAX_BANKS];
  longint rd_at[2][MAX_BANKS];
  longint wr_done_at[2][MAX_BANKS];
  longint last_col_at[2];
  bit last_col_write[2];
  int last_col_group[2];
  t = channel_timing[channel];
  s = '{default: 0};
  s.min_act_to_pre = ALL_TIME;
  s.min_pre_to_act = ALL_TIME;
  s.min_act_to_act = ALL_TIME;
  s.min_write_to_read = ALL_TIME;
  s.min_read_to_write = ALL_TIME;
  for (int pc = 0; pc < 2; pc++) begin
    last_col_at[pc] = -1;
    for (int b = 0; b < MAX_BANKS; b++) begin
      open[pc][b] = 0;
      last_was_write[pc][b] = 0;
      act_at[pc][b] = -1;
      close_at[pc][b] = -1;
      rd_at[pc][b] = -1;
      wr_done_at[pc][b] = -1;
    end
  end

  foreach (decoders[channel].log[k]) begin
    cmd_entry_t e;
    int b;
    e = decoders[channel].log[k];
    if (e.half < from_half) continue;
    b = int'(e.bank);
    case (e.kind)
      DEC_ACT: begin
        if (close_at[e.pc][b] >= 0) begin
          longint after_rp;
          after_rp = rising_at_or_after(close_at[e.pc][b] + t.rp_h);
          if (e.half - close_at[e.pc][b] < s.min_pre_to_act)
            s.min_pre_to_act = e.half - close_at[e.pc][b];
          if (e.half == after_rp) s.trp_bound++;
        end
        if (act_at[e.pc][b] >= 0) begin
          if (e.half - act_at[e.pc][b] < s.min_act_to_act)
            s.min_act_to_act = e.half - act_at[e.pc][b];
          if (e.half == act_at[e.pc][b] + 2 * t.rc) s.trc_bound++;
        end
        open[e.pc][b] = 1;
        act_at[e.pc][b] = e.half;
        rd_at[e.pc][b] = -1;
        wr_done_at[e.pc][b] = -1;
        last_was_write[e.pc][b] = 0;
      end
      DEC_PREPB, DEC_PREAB: begin
        for (int other = 0; other < MAX_BANKS; other++) begin
          longint by_ras;
          longint by_rtp;
          longint by_wr;
          if (e.kind == DEC_PREPB && other != b) continue;
          if (!open[e.pc][other]) continue;
          by_ras = act_at[e.pc][other] + t.ras_h;
          by_rtp = (rd_at[e.pc][other] < 0) ? -1 : rd_at[e.pc][other] + t.rtp_h;
          by_wr  = (wr_done_at[e.pc][other] < 0) ? -1 : wr_done_at[e.pc][other] + t.wr_h;
          if (e.half - act_at[e.pc][other] < s.min_act_to_pre)
            s.min_act_to_pre = e.half - act_at[e.pc][other];
          if (e.half == by_ras && by_rtp <= by_ras && by_wr <= by_ras) s.tras_bound++;
          if (e.half == by_rtp && by_ras <= by_rtp && by_wr <= by_rtp) s.trtp_bound++;
          if (e.half == by_wr && by_ras <= by_wr && by_rtp <= by_wr) s.twr_bound++;
          if (last_was_write[e.pc][other]) s.closes_after_write++;
          open[e.pc][other] = 0;
          close_at[e.pc][other] = e.half;
        end
      end
      DEC_RD, DEC_WR: begin
        bit write;
        int group;
        write = (e.kind == DEC_WR);
        group = bank_group_of(t, e.bank);

        // Turnarounds on the PC
        if (last_col_at[e.pc] >= 0 && write != last_col_write[e.pc]) begin
          if (write) begin
            longint gap;
            gap = e.half - last_col_at[e.pc];
            s.read_to_write++;
            if (gap < s.min_read_to_write) s.min_read_to_write = gap;
            if (gap == 2 * t.rtw) s.rtw_bound++;
          end else begin
            longint gap;
            gap = e.half - (last_col_at[e.pc] + 2 * (t.wl + 2));
            s.write_to_read++;
            if (gap < s.min_write_to_read) s.min_write_to_read = gap;
            if (gap == 2 * ((group == last_col_group[e.pc]) ? t.wtrl : t.wtrs)) s.wtr_bound++;
          end
        end
        last_col_at[e.pc] = e.half;
        last_col_write[e.pc] = write;
        last_col_group[e.pc] = group;

        if (write) wr_done_at[e.pc][b] = e.half + 2 * (t.wl + 2);
        else rd_at[e.pc][b] = e.half;
        last_was_write[e.pc][b] = write;

        // The device closes the row itself, never before RAS after the ACT
        if (e.auto_pre && open[e.pc][b]) begin
          longint at;
          at = write ? e.half + 2 * (t.wl + 2 + t.ap_wr) : e.half + 2 * t.ap_rtp;
          if (at <= act_at[e.pc][b] + 2 * t.ap_ras) begin
            at = act_at[e.pc][b] + 2 * t.ap_ras;
            s.ras_auto_bound++;
          end
          s.auto_closes++;
          if (write) s.closes_after_write++;
          open[e.pc][b] = 0;
          close_at[e.pc][b] = at;
        end
      end
      default: ;
    endcase
  end
endfunction

function automatic string limit_text(longint value);
  return (value == ALL_TIME) ? "none" : $sformatf("%0d", value);
endfunction

function automatic void print_binding(string label, int channel, bind_stats_t s);
  $display(
      "tb_hbmc: %s, channel %0d: PRE at tRAS %0d, at tRTP %0d, at tWR %0d; ACT at tRP %0d, at tRC %0d; %0d auto-precharges (%0d at RAS), %0d closes after a write",
      label, channel, s.tras_bound, s.trtp_bound, s.twr_bound, s.trp_bound, s.trc_bound,
      s.auto_closes, s.ras_auto_bound, s.closes_after_write);
  $display(
      "tb_hbmc: %s, channel %0d: shortest ACT-PRE %s, PRE-ACT %s, ACT-ACT %s halves; %0d WR-RD (shortest %s halves after the write data, %0d at tWTR), %0d RD-WR (shortest %s halves, %0d at tRTW)",
      label, channel, limit_text(s.min_act_to_pre), limit_text(s.min_pre_to_act), limit_text(
      s.min_act_to_act), s.write_to_read, limit_text(s.min_write_to_read), s.wtr_bound,
      s.read_to_write, limit_text(s.min_read_to_write), s.rtw_bound);
endfunction

// ---------------------------------------------------------------------------
// Traffic

function automatic void note_touched(axi_burst b);
  for (int i = 0; i <= int'(b.len); i++)
    sched_touched[b.port][longint'(b.beat_line_addr(i)) >> LINE_OFFSET_BITS] = 1;
endfunction

// One to two lines at a DRAM line, kept inside its 4 KB page
function automatic axi_burst sched_burst(int port, bit is_write, int bank, int row, int col_pair,
                                         int id, int len);
  axi_burst b;
  bit [AXI_ADDR_BITS-1:0] addr;
  addr = dram_addr(port, bank, row, col_pair);
  if (((addr >> LINE_OFFSET_BITS) % 64) + len > 63) len = 0;
  b = make_burst(port, is_write, AXI_ID_BITS'(id), addr, len);
  // Every eighth write leaves bytes out, so the queue reads the old burst first
  if (is_write && $urandom_range(7) == 0) begin
    foreach (b.wstrb[i]) b.wstrb[i] = b.wstrb[i] & {$urandom(), $urandom()};
  end
  note_touched(b);
  return b;
endfunction

// Few banks and rows per port, so that nearly every access is a conflict
function automatic void pick_storm_banks(int banks_per_port, int rows_per_bank);
  foreach (sched_banks[p]) begin
    sched_banks[p].delete();
    sched_rows[p].delete();
    while (sched_banks[p].size() < banks_per_port) begin
      int bank;
      bank = $urandom_range(build_banks() - 1);
      if (!(bank inside {sched_banks[p]})) sched_banks[p].push_back(bank);
    end
    for (int r = 0; r < rows_per_bank; r++) sched_rows[p].push_back($urandom_range(32767));
  end
endfunction

function automatic void storm_traffic(int bursts, int write_pct);
  foreach (masters[p]) begin
    for (int n = 0; n < bursts; n++) begin
      int bank;
      int row;
      bank = sched_banks[p][$urandom_range(sched_banks[p].size() - 1)];
      row  = sched_rows[p][$urandom_range(sched_rows[p].size() - 1)];
      masters[p].submit(sched_burst(p, $urandom_range(99) < write_pct, bank, row,
                                    $urandom_range(15), $urandom_range(7),
                                    ($urandom_range(3) == 0) ? 1 : 0));
    end
  end
endfunction

// Every bank of every port in turn, a few rows each
function automatic void every_bank_traffic(int bursts, int write_pct);
  foreach (masters[p]) begin
    for (int n = 0; n < bursts; n++) begin
      masters[p].submit(sched_burst(p, $urandom_range(99) < write_pct, n % build_banks(),
                                    $urandom_range(3), $urandom_range(15), $urandom_range(7), 0));
    end
  end
endfunction

function automatic void sched_traffic();
  case (sched_kind)
    "refresh": every_bank_traffic(sched_bursts, sched_write_pct);
    default: storm_traffic(sched_bursts, sched_write_pct);
  endcase
endfunction

// ---------------------------------------------------------------------------
// Bring-up, and a reset in the middle of traffic

// The quiesce and the MRS of an update still run on the old set and the
// commands after the commit on the new one, so the channel models check
// the looser of both until the update is seen to end
function automatic timing_t looser_timing(timing_t a, timing_t b);
  timing_t t;
  t = a;
  if (b.ras_h < t.ras_h) t.ras_h = b.ras_h;
  if (b.rp_h < t.rp_h) t.rp_h = b.rp_h;
  if (b.rtp_h < t.rtp_h) t.rtp_h = b.rtp_h;
  if (b.wr_h < t.wr_h) t.wr_h = b.wr_h;
  if (b.rc < t.rc) t.rc = b.rc;
  if (b.rcdrd < t.rcdrd) t.rcdrd = b.rcdrd;
  if (b.rcdwr < t.rcdwr) t.rcdwr = b.rcdwr;
  if (b.rrd < t.rrd) t.rrd = b.rrd;
  if (b.faw < t.faw) t.faw = b.faw;
  if (b.ccds < t.ccds) t.ccds = b.ccds;
  if (b.ccdl < t.ccdl) t.ccdl = b.ccdl;
  if (b.ccdr < t.ccdr) t.ccdr = b.ccdr;
  if (b.wtrs < t.wtrs) t.wtrs = b.wtrs;
  if (b.wtrl < t.wtrl) t.wtrl = b.wtrl;
  if (b.rtw < t.rtw) t.rtw = b.rtw;
  if (b.rrefd < t.rrefd) t.rrefd = b.rrefd;
  if (b.rfcab < t.rfcab) t.rfcab = b.rfcab;
  if (b.rfcpb < t.rfcpb) t.rfcpb = b.rfcpb;
  if (b.mrd < t.mrd) t.mrd = b.mrd;
  if (b.mod < t.mod) t.mod = b.mod;
  if (b.rdmrs < t.rdmrs) t.rdmrs = b.rdmrs;
  return t;
endfunction

task automatic sched_configure();
  apb.write(REG_SCHED0, sched_sched0);
  apb.write(REG_REFRESH, sched_refresh);
  apb.write(REG_SCHED1, sched_sched1);
  if (sched_timing == standard_timing()) return;
  write_timing_set(sched_timing);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    write_mr_shadows(c, sched_timing, 8'h00);
    channels[c].set_timing(looser_timing(channel_timing[c], sched_timing));
    apb.write(REG_UPDATE, 32'(1) << c);
    wait_busy_done(32'(1) << (STATUS_UPDATE_BUSY_SHIFT + c), 50_000, "update");
    hand_over_timing(c, sched_timing);
  end
endtask

// +AGE_CAP and +IDLE_CLOSE override the scheduler settings of a test
task automatic sched_bring_up();
  int age_cap;
  int idle_close;
  age_cap = 64;
  idle_close = 0;
  void'($value$plusargs("AGE_CAP=%d", age_cap));
  void'($value$plusargs("IDLE_CLOSE=%d", idle_close));
  sched_sched0 = SCHED0_DEFAULT;
  sched_sched0[7:0] = 8'(age_cap);
  sched_sched0[15:8] = 8'(idle_close);
  sched_resets = 0;
  sched_reset_cycle = -1;
  void'($value$plusargs("RESET_AT=%d", sched_reset_cycle));
  reset_dut();
  init_zeroed(-1);
  sched_configure();
  foreach (masters[p]) masters[p].set_backpressure(5, 85, 2, 0);
  sched_epoch = cycle;
endtask

// Reset with bursts open on every port, then a write and a read of one
// line presented from the first cycle after the release. The reference
// model learns the memory from the channel models while the design is in
// reset, so later reads are still compared.
task automatic sched_reset_in_traffic();
  axi_burst first[$];
  int open_bursts;
  open_bursts = 0;
  foreach (masters[p]) open_bursts += masters[p].wr_open.size() + masters[p].rd_open.size();
  $display("tb_hbmc: reset in the middle of %s traffic at cycle %0d, %0d bursts open", sched_kind,
           cycle, open_bursts);
  if (open_bursts == 0) tb_fail("no burst was open when the reset came");
  #(CLOCK_PERIOD / 3);
  rst_n = 1'b0;
  hold_reset();
  foreach (decoders[c]) decoders[c].act_open = 0;
  foreach (channels[c]) hand_over_timing(c, standard_timing());
  drop_unsent_bursts();
  foreach (masters[p]) begin
    model.set_filled(p);
    model.maps[p].set_default();
  end
  foreach (masters[p]) begin
    longint unsigned line;
    if (sched_touched[p].first(line))
      do preload_from_dram(p, line, 1); while (sched_touched[p].next(line));
  end

  foreach (masters[p]) begin
    axi_burst b;
    int bank;
    bank = (sched_banks[p].size() > 0) ? sched_banks[p][0] : 0;
    b = sched_burst(p, 1, bank, 7, 3, 1, 0);
    masters[p].submit(b);
    first.push_back(b);
    b = sched_burst(p, 0, bank, 7, 3, 2, 0);
    masters[p].submit(b);
    first.push_back(b);
  end
  @(negedge clk);
  rst_n = 1'b1;
  sched_epoch = cycle;
  sched_resets++;

  init_controller(0, -1);
  foreach (first[k]) wait_burst(first[k]);
  foreach (first[k])
    if (first[k].is_write && first[k].bresp != AXI_RESP_OKAY)
      tb_fail($sformatf("%s after reset: BRESP %0d", first[k].describe(), first[k].bresp));
  sched_configure();
endtask

// Runs the traffic until every port is idle; with +RESET_AT the design is
// reset that many cycles in, and the traffic is sent again afterwards
task automatic sched_run(int max_cycles, string what);
  if (sched_reset_cycle > 0 && sched_resets == 0) begin
    repeat (sched_reset_cycle) @(posedge clk);
    sched_reset_in_traffic();
    sched_traffic();
  end
  wait_idle(max_cycles, what);
endtask

// ---------------------------------------------------------------------------
// Bank-conflict storm

task automatic check_storm_binding(string label, bit need_write_close);
  foreach (decoders[c]) begin
    bind_stats_t s;
    collect_binding(c, sched_epoch * HALVES_PER_CYCLE, s);
    print_binding(label, c, s);
    if (s.tras_bound + s.ras_auto_bound == 0)
      tb_fail($sformatf("channel %0d: no PRE or auto-precharge closed a row at tRAS", c));
    if (s.trp_bound == 0) tb_fail($sformatf("channel %0d: no ACT went out at tRP", c));
    if (need_write_close && s.closes_after_write == 0)
      tb_fail($sformatf("channel %0d: no row was closed after a write", c));
  end
endtask

// Many rows of three banks per port: reads first, then reads and writes
task automatic test_sched_storm();
  longint start;
  sched_kind = "storm";
  sched_timing = standard_timing();
  sched_refresh = refresh_value(0, 4, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_bursts = 150;
  void'($value$plusargs("BURSTS=%d", sched_bursts));
  sched_bring_up();
  pick_storm_banks(3, 8);
  start = cycle;

  sched_write_pct = 0;
  sched_traffic();
  wait_idle(200 * sched_bursts, "read storm");
  sched_write_pct = 40;
  sched_traffic();
  sched_run(200 * sched_bursts, "mixed storm");
  print_row_bus("conflict storm", start, cycle);
  check_storm_binding("conflict storm", 1);
endtask

// ---------------------------------------------------------------------------
// Reads and writes to the same banks

// Writes, then reads of the written lines once their BRESP is back, beside
// reads of other rows of the same banks; low watermarks keep the batches short
task automatic test_sched_mix();
  int rounds;
  longint start;
  sched_kind = "mix";
  sched_timing = standard_timing();
  sched_refresh = refresh_value(0, 4, 0, 0, 0);
  sched_sched1 = {16'd1, 16'd4};
  sched_write_pct = 50;
  sched_bursts = 40;
  rounds = 40;
  void'($value$plusargs("BURSTS=%d", rounds));
  sched_bring_up();

  // Two banks of one bank group and one of another
  foreach (masters[p]) begin
    int bank;
    bank = $urandom_range(build_banks() - 1);
    sched_banks[p] = '{bank, bank ^ 1, bank ^ 4};
    sched_rows[p].delete();
    for (int r = 0; r < 3; r++) sched_rows[p].push_back($urandom_range(32767));
  end
  start = cycle;

  for (int round = 0; round < rounds; round++) begin
    axi_burst written[NUM_PORTS];
    int bank[NUM_PORTS];
    int row_index[NUM_PORTS];
    int row[NUM_PORTS];
    int col[NUM_PORTS];
    foreach (masters[p]) begin
      bank[p] = sched_banks[p][$urandom_range(2)];
      row_index[p] = $urandom_range(2);
      row[p] = sched_rows[p][row_index[p]];
      col[p] = $urandom_range(3);
      written[p] = sched_burst(p, 1, bank[p], row[p], col[p], $urandom_range(7), 0);
      masters[p].submit(written[p]);
      for (int n = 0; n < 2; n++)
        masters[p].submit(sched_burst(p, $urandom_range(1), sched_banks[p][$urandom_range(2)],
                                      sched_rows[p][$urandom_range(2)], $urandom_range(3),
                                      $urandom_range(7), $urandom_range(1)));
    end
    if (round == rounds / 2 && sched_reset_cycle > 0 && sched_resets == 0) begin
      repeat (sched_reset_cycle) @(posedge clk);
      sched_reset_in_traffic();
    end
    foreach (written[p]) wait_burst(written[p]);

    // The first read after the write turnaround, and a conflict in its bank
    foreach (masters[p]) begin
      int other_row;
      other_row = sched_rows[p][(row_index[p]+1)%3];
      masters[p].submit(sched_burst(p, 0, bank[p], row[p], col[p], $urandom_range(7), 0));
      masters[p].submit(sched_burst(p, 0, bank[p], other_row, $urandom_range(3), $urandom_range(7),
                                    0));
      masters[p].submit(sched_burst(p, 1, sched_banks[p][$urandom_range(2)], row[p],
                                    $urandom_range(3), $urandom_range(7), 0));
    end
  end
  wait_idle(50_000, "reads and writes");
  print_row_bus("reads and writes", start, cycle);
  foreach (decoders[c]) begin
    bind_stats_t s;
    collect_binding(c, sched_epoch * HALVES_PER_CYCLE, s);
    print_binding("reads and writes", c, s);
    if (s.write_to_read == 0 || s.read_to_write == 0)
      tb_fail($sformatf("channel %0d: %0d WR-RD and %0d RD-WR turnarounds", c, s.write_to_read,
                        s.read_to_write));
    if (s.closes_after_write == 0)
      tb_fail($sformatf("channel %0d: no row was closed after a write", c));
  end
endtask

// ---------------------------------------------------------------------------
// Slow timing sets, committed by UPDATE before any traffic

function automatic timing_t slow_timing(int set);
  timing_t t;
  t = standard_timing();
  case (set)
    // A PRE on a falling edge, and tRC holds the next ACT past tRAS + tRP
    1: begin
      t.ras_h = 201;
      t.rc = 123;
      t.ap_ras = 101;
    end
    // A PRE on a rising edge, where tRP of 22.5 CK ends on a falling one
    2: begin
      t.ras_h = 96;
      t.rp_h = 45;
      t.rtp_h = 16;
      t.wr_h = 47;
      t.rc = 71;
      t.ap_wr = 24;
    end
    // Four ACTs 2 CK apart, the fifth held to 25 CK
    3: begin
      t.rrd = 2;
      t.faw = 25;
    end
    // Slow turnarounds and a tFAW of 40 CK
    default: begin
      t.rrd = 4;
      t.faw = 40;
      t.rcdrd = 24;
      t.rcdwr = 18;
      t.ccdl = 6;
      t.wtrs = 6;
      t.wtrl = 12;
      t.rtw = 16;
    end
  endcase
  return t;
endfunction

// Starts a directed sample just after a refresh of PC0 on channel 0, so
// that the next one is a tREFI away
task automatic wait_past_refresh(timing_t t);
  int seen;
  seen = decoders[0].count(DEC_REFAB, 0, 0, ALL_TIME) + decoders[0].count(DEC_REFPB, 0, 0,
                                                                           ALL_TIME);
  for (int n = 0; n < 2 * t.refi / CK_PER_CYCLE; n++) begin
    @(posedge clk);
    if (decoders[0].count(DEC_REFAB, 0, 0, ALL_TIME) + decoders[0].count(DEC_REFPB, 0, 0, ALL_TIME)
        != seen)
      break;
  end
  repeat (t.rfcab / CK_PER_CYCLE + 4) @(posedge clk);
endtask

// Eight reads to closed banks 8 to 15 of PC0: the ACTs keep tRRD, and the
// fifth waits for tFAW after the first where four tRRD are shorter
task automatic faw_sample(timing_t t);
  int start;
  cmd_entry_t acts[$];
  longint want;
  wait_past_refresh(t);
  start = decoders[0].log.size();
  for (int n = 0; n < 8; n++) void'(read_line(0, dram_addr(0, 8 + n, 600 + n, 0), n));
  wait_idle(5000, "tFAW sample");
  acts = eight_acts_since(start);
  if (acts.size() == 0) return;
  $display("tb_hbmc: tRRD %0d, tFAW %0d: ACTs at +%0d +%0d +%0d +%0d, fifth at +%0d halves", t.rrd,
           t.faw, 0, acts[1].half - acts[0].half, acts[2].half - acts[0].half,
           acts[3].half - acts[0].half, acts[4].half - acts[0].half);
  for (int k = 1; k < acts.size(); k++) begin
    if (acts[k].half - acts[k-1].half < 2 * t.rrd)
      tb_fail($sformatf("ACT %0d %0d halves after the previous one (tRRD)", k,
                        acts[k].half - acts[k-1].half));
    if (k >= 4 && acts[k].half - acts[k-4].half < 2 * t.faw)
      tb_fail($sformatf("five ACTs within %0d halves (tFAW)", acts[k].half - acts[k-4].half));
  end
  if (4 * t.rrd < t.faw) begin
    want = acts[0].half + 2 * t.faw;
    if (acts[4].half != want)
      tb_fail($sformatf("fifth ACT at T%0d.%0d after the first, want T%0d (tFAW)",
                        (acts[4].half - acts[0].half) / 2, 5 * ((acts[4].half - acts[0].half) % 2),
                        t.faw));
  end
endtask

// A row conflict after a read or a write: the PRE at its earliest half,
// and the ACT at tRP after it or tRC after the first ACT
task automatic conflict_sample(timing_t t, bit first_is_write, int bank, int row);
  bit valid;
  cmd_entry_t act_a;
  cmd_entry_t pre;
  cmd_entry_t act_b;
  longint last_column;
  longint want_pre;
  longint want_act;
  row_conflict(first_is_write, bank, row, row + 1, valid, act_a, pre, act_b, last_column);
  if (!valid) begin
    $display("tb_hbmc: conflict sample in bank %0d skipped, a refresh fell into it", bank);
    return;
  end
  want_pre = act_a.half + t.ras_h;
  if (first_is_write) begin
    if (last_column + 2 * (t.wl + 2) + t.wr_h > want_pre)
      want_pre = last_column + 2 * (t.wl + 2) + t.wr_h;
  end else begin
    if (last_column + t.rtp_h > want_pre) want_pre = last_column + t.rtp_h;
  end
  want_act = rising_at_or_after(pre.half + t.rp_h);
  if (act_a.half + 2 * t.rc > want_act) want_act = act_a.half + 2 * t.rc;
  $display("tb_hbmc: %s in bank %0d: ACT at T0, PRE at T%0d.%0d, next ACT at T%0d.%0d",
           first_is_write ? "WR" : "RD", bank, (pre.half - act_a.half) / 2,
           5 * ((pre.half - act_a.half) % 2), (act_b.half - act_a.half) / 2,
           5 * ((act_b.half - act_a.half) % 2));
  if (pre.half != want_pre)
    tb_fail($sformatf("PRE at ACT + %0d halves, want %0d (%s)", pre.half - act_a.half,
                      want_pre - act_a.half, first_is_write ? "tRAS, tWR" : "tRAS, tRTP"));
  if (act_b.half != want_act)
    tb_fail($sformatf("ACT at ACT + %0d halves, want %0d (tRP, tRC)", act_b.half - act_a.half,
                      want_act - act_a.half));
endtask

task automatic test_sched_slow();
  int set;
  longint start;
  set = 1;
  void'($value$plusargs("SET=%d", set));
  sched_kind = "slow";
  sched_timing = slow_timing(set);
  sched_refresh = refresh_value(0, 4, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_write_pct = 40;
  sched_bursts = 120;
  void'($value$plusargs("BURSTS=%d", sched_bursts));
  sched_bring_up();

  // Directed corner cases under the committed set
  apb.write(REG_SCHED0, SCHED0_IDLE_CLOSE_ONE);
  faw_sample(sched_timing);
  conflict_sample(sched_timing, 0, 1, 100);
  conflict_sample(sched_timing, 0, 5, 110);
  conflict_sample(sched_timing, 1, 2, 120);
  conflict_sample(sched_timing, 1, 6, 130);
  apb.write(REG_SCHED0, sched_sched0);

  // Conflict storm under the same set
  pick_storm_banks(3, 8);
  sched_epoch = cycle;
  start = cycle;
  sched_traffic();
  sched_run(300 * sched_bursts, "storm under a slow timing set");
  print_row_bus("slow timing set", start, cycle);
  check_storm_binding("slow timing set", 1);
endtask

// ---------------------------------------------------------------------------
// Urgent per-bank refresh with traffic on every bank

// REFpb rounds per SID from the log: a REFab that finds a SID with part of
// its round done, and the most banks of one PC inside tRFCpb at once
function automatic void refresh_rounds(int channel, longint from_half, output int interrupted,
                                       output int most_held);
  logic [BANKS_PER_SID-1:0] round[2][1 << MAX_SID_BITS];
  longint busy_until[2][MAX_BANKS];
  timing_t t;
  t = channel_timing[channel];
  interrupted = 0;
  most_held = 0;
  for (int pc = 0; pc < 2; pc++) begin
    for (int sid = 0; sid < (1 << MAX_SID_BITS); sid++) round[pc][sid] = '0;
    for (int b = 0; b < MAX_BANKS; b++) busy_until[pc][b] = -1;
  end
  foreach (decoders[channel].log[k]) begin
    cmd_entry_t e;
    int sid;
    int held;
    e = decoders[channel].log[k];
    if (e.half < from_half) continue;
    sid = int'(e.bank) / BANKS_PER_SID;
    if (e.kind == DEC_REFAB) begin
      for (int other = 0; other < (1 << MAX_SID_BITS); other++) begin
        if (round[e.pc][other] != '0) interrupted++;
        round[e.pc][other] = '0;
      end
    end
    if (e.kind == DEC_REFPB) begin
      round[e.pc][sid][int'(e.bank)%BANKS_PER_SID] = 1'b1;
      if (&round[e.pc][sid]) round[e.pc][sid] = '0;
      busy_until[e.pc][int'(e.bank)] = e.half + 2 * t.rfcpb;
      held = 0;
      for (int b = 0; b < MAX_BANKS; b++) if (busy_until[e.pc][b] > e.half) held++;
      if (held > most_held) most_held = held;
    end
  end
endfunction

task automatic wait_early_in_round(int max_cycles);
  logic [BANKS_PER_SID-1:0] round[2][1 << MAX_SID_BITS];
  int next;
  for (int pc = 0; pc < 2; pc++)
    for (int sid = 0; sid < (1 << MAX_SID_BITS); sid++) round[pc][sid] = '0;
  next = 0;
  for (int n = 0; n < max_cycles; n++) begin
    // The log so far only sets up the rounds
    int seen;
    seen = (n == 0) ? decoders[0].log.size() : 0;
    if (n > 0) @(posedge clk);
    for (; next < decoders[0].log.size(); next++) begin
      cmd_entry_t e;
      int sid;
      e = decoders[0].log[next];
      sid = int'(e.bank) / BANKS_PER_SID;
      if (e.kind == DEC_REFAB)
        for (int other = 0; other < (1 << MAX_SID_BITS); other++) round[e.pc][other] = '0;
      if (e.kind != DEC_REFPB) continue;
      round[e.pc][sid][int'(e.bank)%BANKS_PER_SID] = 1'b1;
      if (&round[e.pc][sid]) round[e.pc][sid] = '0;
      else if (next >= seen && $countones(round[e.pc][sid]) <= BANKS_PER_SID / 2) return;
    end
  end
endtask

task automatic test_sched_refresh();
  int refi;
  int refi_cycles;
  int worst;
  int phase_worst;
  int alarms;
  int interrupted;
  int most_held;
  longint start;
  refi = (SID_BITS == 0) ? 1200 : 4600;
  void'($value$plusargs("REFI=%d", refi));
  sched_kind = "refresh";
  sched_timing = standard_timing();
  sched_timing.refi = REFI_BITS'(refi);
  sched_refresh = refresh_value(1, 1, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_write_pct = 30;
  sched_bursts = 4000;
  sched_bring_up();
  refi_cycles = refi / CK_PER_CYCLE;
  start = cycle;
  sched_traffic();

  worst = 0;
  if (sched_reset_cycle > 0) begin
    run_and_watch_debt(sched_reset_cycle, phase_worst);
    sched_reset_in_traffic();
    sched_traffic();
  end
  run_and_watch_debt(4 * refi_cycles, phase_worst);
  if (phase_worst > worst) worst = phase_worst;

  // REFab mode once a REFpb round of channel 0 is under half done, then back
  wait_early_in_round(4 * refi_cycles);
  $display("tb_hbmc: REFab mode from cycle %0d", cycle);
  apb.write(REG_REFRESH, refresh_value(0, 1, 0, 0, 0));
  run_and_watch_debt(2 * refi_cycles, phase_worst);
  if (phase_worst > worst) worst = phase_worst;
  apb.write(REG_REFRESH, sched_refresh);
  run_and_watch_debt(2 * refi_cycles, phase_worst);
  if (phase_worst > worst) worst = phase_worst;

  drop_unsent();
  wait_idle(50_000, "traffic under urgent refresh");
  print_row_bus("urgent REFpb", start, cycle);
  err_count(EVT_REFRESH_ALARM, alarms);
  foreach (decoders[c]) begin
    refresh_rounds(c, sched_epoch * HALVES_PER_CYCLE, interrupted, most_held);
    $display("tb_hbmc: channel %0d: %0d REFpb, %0d REFab, %0d REFab inside a round, at most %0d banks of a PC in tRFCpb",
             c, decoders[c].count(DEC_REFPB, -1, sched_epoch * HALVES_PER_CYCLE, ALL_TIME),
             decoders[c].count(DEC_REFAB, -1, sched_epoch * HALVES_PER_CYCLE, ALL_TIME),
             interrupted, most_held);
    if (decoders[c].count(DEC_REFPB, -1, sched_epoch * HALVES_PER_CYCLE, ALL_TIME) == 0)
      tb_fail($sformatf("channel %0d: no REFpb in REFpb mode", c));
    if (c == 0 && interrupted == 0) tb_fail("no REFab landed inside a REFpb round on channel 0");
  end
  $display("tb_hbmc: largest refresh debt %0d, REFRESH_ALARM count %0d", worst, alarms);
  if (worst > 8) tb_fail($sformatf("refresh debt reached %0d", worst));
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
endtask

// ---------------------------------------------------------------------------
// Idle page hits after a storm

task automatic test_sched_latency();
  int rl;
  int wl;
  int worst;
  int samples;
  rl = 16;
  void'($value$plusargs("RL=%d", rl));
  wl = (rl < 8) ? rl : 8;
  sched_kind = "latency";
  sched_timing = timing_with_latency(rl, wl);
  sched_refresh = refresh_value(0, 4, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_write_pct = 40;
  sched_bursts = 60;
  sched_bring_up();
  pick_storm_banks(3, 8);
  sched_traffic();
  sched_run(300 * sched_bursts, "storm before the page hits");
  repeat (100) @(posedge clk);

  // Each port alone, with no backpressure: open a row, wait, then read the
  // same line again
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  worst   = 0;
  samples = 0;
  foreach (masters[p]) begin
    for (int s = 0; s < 3; s++) begin
      axi_burst first;
      axi_burst hit;
      int from_index;
      int bank;
      bank  = (s == 0) ? sched_banks[p][0] : $urandom_range(build_banks() - 1);
      first = sched_burst(p, 0, bank, 40 + s, 1, 1, 0);
      do_burst(first);
      repeat (60) @(posedge clk);
      from_index = decoders[p/2].log.size();
      hit = sched_burst(p, 0, bank, 40 + s, 1, 2, 0);
      do_burst(hit);
      if (row_touched(p, from_index)) continue;
      samples++;
      $display("tb_hbmc: page hit on port %0d bank %0d: AR at %0d, first R beat %0d cycles later",
               p, bank, hit.t_addr, hit.t_first_data - hit.t_addr);
      if (hit.t_first_data - hit.t_addr > worst) worst = int'(hit.t_first_data - hit.t_addr);
    end
  end
  $display("tb_hbmc: idle page-hit read latency at RL %0d after a storm: %0d cycles, limit %0d (%0d samples)",
           rl, worst, latency_limit(rl), samples);
  if (samples == 0) tb_fail("no sample found the row still open");
  if (worst > latency_limit(rl))
    tb_fail($sformatf("page-hit latency %0d cycles at RL %0d, limit %0d", worst, rl,
                      latency_limit(rl)));
endtask

// ---------------------------------------------------------------------------
// A stream of row hits against a conflicting request and urgent refresh

// Longest wait, AR handshake to the last R beat, of a read burst that
// conflicts with a row-hit stream on its bank while REFpb is urgent, from the
// programmed registers and the rules of the specification. In cycles of 3 CK,
// with S SIDs per PC and Q the queue depth:
//
//   AGE_CAP                          the line ages, then the bank takes no
//                                    new column picks
//   ceil(2 x tCCDL x Q / 3)          up to Q older row hits go first; all are
//                                    in one bank, so each line's two bursts
//                                    are tCCDL apart
//   ceil((tRAS + tRP + tRCD) / 3)    close the hit row and open the read's
//   ceil(tFAW / 3)                   the ACT waits out one tFAW
//   16                               window drain and pick to G
//
// That is the base. Refresh adds a batch per tREFI charge: every SID of both
// PCs owes a round, and while it runs the read's ACT cannot go. Its own PC's
// urgent candidate holds back every other row command of the PC, also while
// the candidate waits out the tRFCpb that follows each completed round, and
// the other PC's urgent REFpb takes the half-slots that tRREFD leaves the ACT.
// One batch lasts at most
//
//   B = ceil(2 x 16 x S x tRREFD / 3)    both PCs' REFpb, tRREFD apart on
//                                        the channel
//     + (S - 1) x ceil(tRFCpb / 3)       own PC's gaps between rounds
//     + ceil((tRAS + tRP) / 3)           closing the hit bank for its REFpb
//     + ceil(tRFCpb / 3)                 the read's bank refreshed last
//
// Charges come every T = tREFI / 3 cycles, so a wait of L cycles overlaps at
// most floor(L / T) + 1 batches, and L = base + (floor(L / T) + 1) x B, found
// by iteration. When B is not below T the rounds of one charge outlast the
// next charge, refresh never catches up and the rules give no bound; the
// check then fails, because it cannot be made. The burst's other lines
// follow as row hits, ceil(2 x tCCDL x lines / 3), and the port adds the
// idle page-hit path of ceil(RL / 3) + 12 cycles.
//
// The specification's own bound omits the round gaps, the second close and
// the batches after the first, and counts 4 CK per older hit and 2 cycles per
// line, so it is tighter than this one. The test checks both.
task automatic conflict_read_bound(int lines, output int bound);
  bit [31:0] value;
  int age_cap;
  int ccdl;
  int ras_h;
  int rp_h;
  int rcdrd;
  int faw;
  int rfcpb;
  int rrefd;
  int refi;
  int rl;
  int sids;
  int base;
  int batch;
  int refi_cycles;
  int wait_cycles;
  int previous;
  apb.read(REG_SCHED0, value);
  age_cap = int'(value[7:0]);
  apb.read(REG_T_CCDL, value);
  ccdl = int'(value[7:0]);
  apb.read(REG_T_RAS, value);
  ras_h = int'(value[8:0]);
  apb.read(REG_T_RP, value);
  rp_h = int'(value[8:0]);
  apb.read(REG_T_RCDRD, value);
  rcdrd = int'(value[7:0]);
  apb.read(REG_T_FAW, value);
  faw = int'(value[7:0]);
  apb.read(REG_T_RFCPB, value);
  rfcpb = int'(value[11:0]);
  apb.read(REG_T_RREFD, value);
  rrefd = int'(value[7:0]);
  apb.read(REG_T_REFI, value);
  refi = int'(value[13:0]);
  apb.read(reg_mr(0, 2), value);
  rl = int'(value[7:0]);
  sids = 1 << SID_BITS;

  base = age_cap + (2 * ccdl * QUEUE_DEPTH + 2) / 3 + (ras_h + rp_h + 2 * rcdrd + 5) / 6 +
      (faw + 2) / 3 + 16;
  batch = (2 * 16 * sids * rrefd + 2) / 3 + (sids - 1) * ((rfcpb + 2) / 3) +
      (ras_h + rp_h + 5) / 6 + (rfcpb + 2) / 3;
  refi_cycles = refi / CK_PER_CYCLE;
  if (batch >= refi_cycles) begin
    bound = -1;
    $display("tb_hbmc: conflicting read bound: none, a batch of urgent rounds takes %0d cycles and tREFI is %0d",
             batch, refi_cycles);
    return;
  end

  wait_cycles = base + batch;
  do begin
    previous = wait_cycles;
    wait_cycles = base + (previous / refi_cycles + 1) * batch;
  end while (wait_cycles != previous);
  bound = wait_cycles + (2 * ccdl * lines + 2) / 3 + latency_limit(rl);
  $display("tb_hbmc: conflicting read bound %0d cycles (base %0d, refresh batch %0d, %0d batches, tREFI %0d cycles, %0d lines)",
           bound, base, batch, wait_cycles / refi_cycles + 1, refi_cycles, lines);
endtask

// Wait of a read burst that conflicts with a row-hit stream under urgent
// REFpb, AR handshake to the last beat, by the formula of the specification:
// the age cap, the hits queued ahead, the bound on the oldest aged request,
// the burst's own lines, RL and the port pipeline
function automatic int refpb_conflict_limit(int age_cap, int lines);
  int sids;
  int aged_bound;
  sids = 1 << SID_BITS;
  aged_bound = 2 * 16 * sids * ((int'(sched_timing.rrefd) + 2) / 3) +
      (int'(sched_timing.rfcpb) + 2) / 3 +
      (int'(sched_timing.ras_h) + int'(sched_timing.rp_h) + 2 * int'(sched_timing.rcdrd) + 5) / 6 +
      (int'(sched_timing.faw) + 2) / 3 + 16;
  return age_cap + (4 * QUEUE_DEPTH + 2) / 3 + aged_bound + 2 * lines + (int'(sched_timing.rl) + 2) / 3 + 12;
endfunction

// Every port reads one row of one bank without pause. A read of another row
// of that bank is aged after AGE_CAP cycles, and from then on the bank takes
// no new column picks, so we allow AGE_CAP again for the window to drain and
// 100 cycles for PRE, ACT and the read itself. With +PER_BANK the runs are
// long enough for urgent REFpb rounds, which outrank the queue, so there the
// limit is the bound of the specification and the hit bank must be refreshed.
//
// With +BOUND the reads under urgent REFpb must also finish within
// conflict_read_bound, which is derived from the scheduling and refresh rules
// alone and fails where those rules give no bound.
// +REFI shortens tREFI so that more reads meet a round, and +SAMPLES sets
// the number of conflicting reads per port.
task automatic test_sched_starve();
  int per_bank;
  int bounded;
  int refpb_limit;
  int refi;
  int sample_count;
  int age_cap;
  int limit;
  int worst;
  int samples;
  int alarms;
  longint start;
  bit feeding;
  per_bank = 0;
  bounded = 0;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("BOUND=%d", bounded));
  sched_kind = "starve";
  sched_timing = standard_timing();
  if ($value$plusargs("REFI=%d", refi)) sched_timing.refi = REFI_BITS'(refi);
  sched_refresh = refresh_value(per_bank, per_bank ? 1 : 4, 0, 0, 0);
  sched_sched1 = {16'(QUEUE_DEPTH / 4), 16'(3 * QUEUE_DEPTH / 4)};
  sched_bring_up();
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  pick_storm_banks(1, 2);
  age_cap = int'(sched_sched0[7:0]);
  limit = per_bank ? refpb_conflict_limit(age_cap, 10) : 2 * age_cap + 100;
  if (bounded) conflict_read_bound(10, refpb_limit);
  start = cycle;
  worst = 0;
  samples = 0;
  feeding = 1;

  fork
    // Row hits, a few always waiting in each master
    while (feeding) begin
      foreach (masters[p])
        if (masters[p].ar_q.size() < 4)
          masters[p].submit(sched_burst(p, 0, sched_banks[p][0], sched_rows[p][0],
                                        $urandom_range(15), $urandom_range(3), 0));
      @(posedge clk);
    end

    begin
      sample_count = per_bank ? 12 : 4;
      void'($value$plusargs("SAMPLES=%d", sample_count));
      for (int s = 0; s < sample_count; s++) begin
        axi_burst conflict[NUM_PORTS];
        repeat (300) @(posedge clk);
        foreach (masters[p]) begin
          conflict[p] = sched_burst(p, 0, sched_banks[p][0], sched_rows[p][1], $urandom_range(15),
                                    9, 0);
          masters[p].submit(conflict[p]);
        end
        foreach (conflict[p]) begin
          wait_burst(conflict[p], 5000);
          if (!conflict[p].done) continue;
          samples++;
          if (conflict[p].t_done - conflict[p].t_addr > worst)
            worst = int'(conflict[p].t_done - conflict[p].t_addr);
        end
      end
      feeding = 0;
    end
  join
  wait_idle(20_000, "row hits");
  print_row_bus("row hits", start, cycle);
  $display("tb_hbmc: conflicting read inside a row-hit stream%s: %0d cycles at worst, limit %0d (%0d samples)",
           per_bank ? " under urgent REFpb" : "", worst, limit, samples);
  if (worst > limit)
    tb_fail($sformatf("a conflicting read waited %0d cycles behind row hits, limit %0d", worst,
                      limit));
  if (per_bank && bounded) begin
    $display("tb_hbmc: conflicting read under urgent REFpb: worst wait %0d cycles, bound %0d",
             worst, refpb_limit);
    if (refpb_limit < 0)
      tb_fail("no bound on a conflicting read: urgent REFpb rounds outlast tREFI");
    else if (worst > refpb_limit)
      tb_fail($sformatf(
              "a conflicting read waited %0d cycles under urgent REFpb, bound %0d", worst,
              refpb_limit));
  end

  // REFpb still reaches the hit bank
  if (per_bank) foreach (masters[p]) begin
    int refreshed;
    refreshed = 0;
    for (int k = 0; k < decoders[p/2].log.size(); k++)
      if (decoders[p/2].log[k].kind == DEC_REFPB && decoders[p/2].log[k].pc == p % 2 &&
          decoders[p/2].log[k].bank == bank_t'(sched_banks[p][0]) &&
          decoders[p/2].log[k].half >= start * HALVES_PER_CYCLE)
        refreshed++;
    if (refreshed == 0)
      tb_fail($sformatf("port %0d: bank %0d of the row hits was never refreshed", p,
                        sched_banks[p][0]));
  end
  err_count(EVT_REFRESH_ALARM, alarms);
  if (alarms != 0) tb_fail($sformatf("REFRESH_ALARM count %0d", alarms));
endtask
