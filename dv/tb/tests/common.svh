// Environment, test selection and helpers shared by the tests

// The channel model's standard set at tCK 0.7 ns
function automatic timing_t standard_timing();
  return hbm3_model_pkg::default_timing();
endfunction

task automatic build_environment();
  #1ps;
  model = new(NUM_PORTS, SID_BITS);
  foreach (masters[p]) masters[p] = new(axi_vif[p], p, model);
  apb = new(apb_if);
  foreach (decoders[c]) decoders[c] = new();
  foreach (channel_timing[c]) channel_timing[c] = standard_timing();
  environment_ready = 1;
endtask

function automatic void tb_fail(string msg);
  tb_errors++;
  $error("%s", msg);
endfunction

task automatic run_named_test(string name);
  $display("tb_hbmc: test %s, %0d channels, SID bits %0d, queue depth %0d", name, NUM_CHANNELS,
           SID_BITS, QUEUE_DEPTH);
  case (name)
    "init": test_init();
    "random": test_random();
    "ordering": test_ordering();
    "rmw_fill": test_rmw_fill();
    "rmw_nofill": test_rmw_nofill();
    "poison_partial": test_poison_partial();
    "ecc_pins": test_ecc_pins();
    "ecc_off": test_ecc_off();
    "ecc_update_off": test_ecc_update_off();
    "ecc_update_on": test_ecc_update_on();
    "ecc_update_busy": test_ecc_update_busy();
    "ecc_update_channel": test_ecc_update_channel();
    "exclusive": test_exclusive();
    "turnaround": test_turnaround();
    "dpar_dbi": test_dpar_dbi();
    "stream": test_stream();
    "reset": test_reset();
    "apb": test_apb();
    "latency": test_latency();
    "timing_tras_trp": test_timing_tras_trp();
    "timing_twr_trp": test_timing_twr_trp();
    "timing_tfaw": test_timing_tfaw();
    "perf_sequential": test_perf_sequential();
    "perf_random": test_perf_random();
    "mrs_saturated": test_mrs_saturated();
    "refresh_modes": test_refresh_modes();
    "refresh_debt": test_refresh_debt();
    "raa_rfm": test_raa_rfm();
    "arfm_change": test_arfm_change();
    "sched_storm": test_sched_storm();
    "sched_mix": test_sched_mix();
    "sched_slow": test_sched_slow();
    "sched_refresh": test_sched_refresh();
    "sched_latency": test_sched_latency();
    "sched_starve": test_sched_starve();
    "pwr_regs": test_pwr_regs();
    "pwr_down": test_pwr_down();
    "pwr_down_refresh": test_pwr_down_refresh();
    "pwr_residency": test_pwr_residency();
    "pwr_self_refresh": test_pwr_self_refresh();
    "pwr_sr_idle": test_pwr_sr_idle();
    "pwr_race": test_pwr_race();
    "pwr_sr_update": test_pwr_sr_update();
    "pwr_reset": test_pwr_reset();
    "pwr_raasrf_edge": test_pwr_raasrf_edge();
    "pwr_train_wake": test_pwr_train_wake();
    "pwr_down_share": test_pwr_down_share();
    "pwr_sr_stays": test_pwr_sr_stays();
    "train_regs": test_train_regs();
    "train_reserved_row": test_train_reserved_row();
    "train_wdqs": test_train_wdqs();
    "train_wdqs_long": test_train_wdqs_long();
    "train_wdqs_fail": test_train_wdqs_fail();
    "train_wdqs_start": test_train_wdqs_start();
    "train_deskew_example": test_train_deskew_example();
    "train_deskew_groups": test_train_deskew_groups();
    "train_deskew_fail": test_train_deskew_fail();
    "train_deskew_dbi_pin": test_train_deskew_dbi_pin();
    "train_deskew_periodic": test_train_deskew_periodic();
    "train_update_race": test_train_update_race();
    "train_arfm_race": test_train_arfm_race();
    "train_reset_wdqs": test_train_reset_wdqs();
    "train_reset_deskew": test_train_reset_deskew();
    "train_at_init": test_train_at_init();
    "train_zero_steps": test_train_zero_steps();
    "train_deskew_dpar": test_train_deskew_dpar();
    "train_wdqs_deskew_race": test_train_wdqs_deskew_race();
    "train_mix": test_train_mix();
    "grant_commit": test_grant_commit();
    "grant_ap_reopen": test_grant_ap_reopen();
    "grant_same_cycle": test_grant_same_cycle();
    "grant_raammt": test_grant_raammt();
    "grant_mrs_refresh": test_grant_mrs_refresh();
    "grant_pde_act": test_grant_pde_act();
    "grant_spill": test_grant_spill();
    "refi_change": test_refi_change();
    "reset_edges": test_reset_edges();
    "points_mrs": test_points_mrs();
    "points_wake": test_points_wake();
    "points_rfm_pairs": test_points_rfm_pairs();
    "points_dpar_write": test_points_dpar_write();
    "points_deskew_wake": test_points_deskew_wake();
    "points_dbi_reset": test_points_dbi_reset();
    "points_deskew_dpar": test_points_deskew_dpar();
    "review_ap_hit": test_review_ap_hit();
    "review_apb_release": test_review_apb_release();
    "pickq_hits": test_pickq_hits();
    "pickq_pre_ap": test_pickq_pre_ap();
    "pickq_collide": test_pickq_collide();
    "pickq_deskew": test_pickq_deskew();
    "relief_norfm": test_relief_norfm();
    "refresh_wake": test_refresh_wake();
    "relief_batch": test_relief_batch();
    "wake_stream": test_wake_stream();
    "arfm_retarget": test_arfm_retarget();
    "dbi_srx": test_dbi_srx();
    "dbi_train": test_dbi_train();
    "pwr_up_wait": test_pwr_up_wait();
    "review_collide": test_review_collide();
    "review_collide_events": test_review_collide_events();
    "map_hash": test_map_hash();
    "error_log": test_error_log();
    "bank_group": test_bank_group();
    "batch_hold": test_batch(0);
    "batch_stop": test_batch(1);
    "long_burst": test_long_burst();
    "latency_range_init": test_latency_range_init();
    "latency_range_update": test_latency_range_update();
    "update_copy": test_update_copy();
    "review3_merge_hold": test_review3_merge_hold();
    "review3_refused_ctrl": test_review3_refused_ctrl();
    "ecc_count_stream": test_ecc_count_stream();
    "map_check_back_to_back": test_map_check_back_to_back();
    "burst_poison_nofill": test_burst_poison_nofill();
    "burst_poison_fill": test_burst_poison_fill();
    "refi_least": test_refi_least();
    "refpb_least": test_refpb_least();
    "checker_starve": test_checker_starve();
    "checker_timing": test_checker_timing();
    "checker_power": test_checker_power();
    "checker_window": test_checker_window();
    "line_order_same_id": test_line_order_same_id();
    "line_order_ids": test_line_order_ids();
    "line_order_fixed_read": test_line_order_fixed_read();
    "line_order_split": test_line_order_split();
    "line_order_random": test_line_order_random();
    "aged_pick": test_aged_pick();
    "deskew_bank0": test_deskew_bank0();
    "deskew_bank0_stream": test_deskew_bank0_stream();
    "deskew_bank0_scan": test_deskew_bank0_scan();
    "sched_live": test_sched_live();
    "probe": test_probe();
    "read_beside_writes": test_read_beside_writes();
    "write_beside_reads": test_write_beside_reads();
    default: run_review2_test(name);
  endcase
endtask

function automatic void print_summary();
  int dump;
  int beats;
  int violations;
  beats = 0;
  violations = 0;
  foreach (masters[p]) begin
    beats += masters[p].beats_read;
    if (!masters[p].idle())
      $display(
          "tb_hbmc: port %0d open: %0d writes, %0d reads, %0d AW and %0d AR waiting%s",
          p,
          masters[p].wr_open.size(),
          masters[p].rd_open.size(),
          masters[p].aw_q.size(),
          masters[p].ar_q.size(),
          masters[p].oldest_open()
      );
  end
  foreach (channels[c]) begin
    violations += channels[c].violation_total();
    if (channels[c].violation_total() != 0)
      $display(
          "tb_hbmc: channel model %0d reported %0d violations",
          channels[c].channel,
          channels[c].violation_total()
      );
  end
  $display("tb_hbmc: %0d cycles, %0d read beats, %0d bytes compared, %0d channel model violations",
           cycle, beats, model.checked_bytes, violations);
  foreach (decoders[c]) begin
    string counts;
    counts = "";
    for (int kind = DEC_ACT; kind <= DEC_MRS; kind++) begin
      cmd_kind_e named;
      int n;
      named = cmd_kind_e'(kind);
      n = decoders[c].count(named, -1, 0, ALL_TIME);
      if (n > 0) counts = {counts, $sformatf(" %s %0d", named.name(), n)};
    end
    $display("tb_hbmc: channel %0d commands:%s", c, counts);
  end

  // +DUMP_COMMANDS=N lists the last N commands of channel 0
  if ($value$plusargs("DUMP_COMMANDS=%d", dump)) begin
    for (int k = decoders[0].log.size() - dump; k < decoders[0].log.size(); k++) begin
      cmd_entry_t e;
      if (k < 0) continue;
      e = decoders[0].log[k];
      $display("tb_hbmc: T%0d.%0d %s PC%0d bank %0d row %0d col %0d ap %0d mr %0d op %h",
               e.half / 2, 5 * (e.half % 2), e.kind.name(), e.pc, e.bank, e.row, e.col, e.auto_pre,
               e.mr_addr, e.mr_op);
    end
  end
endfunction

// A test that ends with bursts open on purpose, such as one that ends in
// reset, names its reason here, and the final idle check is skipped
string open_at_end_reason;

function automatic void allow_open_at_end(string reason);
  open_at_end_reason = reason;
endfunction

function automatic string id_list(axi_burst bursts[$]);
  string text;
  text = "";
  foreach (bursts[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0h", bursts[k].id)};
  return (text == "") ? "none" : text;
endfunction

function automatic bit any_port_busy();
  foreach (masters[p]) if (!masters[p].idle()) return 1'b1;
  return 1'b0;
endfunction

function automatic bit port_idle(int p);
  return masters[p].idle() && model.pending_writes[p].size() == 0 &&
      model.open_reads[p].size() == 0 && !axi_vif[p].awvalid && !axi_vif[p].wvalid &&
      !axi_vif[p].arvalid && !axi_vif[p].bvalid && !axi_vif[p].rvalid;
endfunction

// Every port must end with nothing queued or open in its master and in the
// reference model, and with no valid high on any of its five channels
function automatic void check_ports_idle();
  foreach (masters[p]) begin
    axi_burst queued_writes[$];
    axi_burst queued_reads[$];
    string valids;
    if (port_idle(p)) continue;
    queued_writes = masters[p].aw_q;
    if (masters[p].cur_aw != null) queued_writes.push_front(masters[p].cur_aw);
    queued_reads = masters[p].ar_q;
    if (masters[p].cur_ar != null) queued_reads.push_front(masters[p].cur_ar);
    valids = "";
    if (axi_vif[p].awvalid) valids = {valids, " AWVALID"};
    if (axi_vif[p].wvalid) valids = {valids, " WVALID"};
    if (axi_vif[p].arvalid) valids = {valids, " ARVALID"};
    if (axi_vif[p].bvalid) valids = {valids, $sformatf(" BVALID (ID %0h)", axi_vif[p].b.id)};
    if (axi_vif[p].rvalid) valids = {valids, $sformatf(" RVALID (ID %0h)", axi_vif[p].r.id)};
    tb_fail({
            $sformatf("port %0d not idle at the end: ", p),
            $sformatf("writes open IDs %s, ", id_list(masters[p].wr_open)),
            $sformatf("reads open IDs %s, ", id_list(masters[p].rd_open)),
            $sformatf("writes not sent IDs %s, ", id_list(queued_writes)),
            $sformatf("reads not sent IDs %s, ", id_list(queued_reads)),
            $sformatf("%0d W bursts left, ", masters[p].w_q.size() + (masters[p].cur_w != null)),
            $sformatf("model writes pending IDs %s, ", id_list(model.pending_writes[p])),
            $sformatf("model reads open IDs %s, ", id_list(model.open_reads[p])),
            $sformatf("valids high:%s", (valids == "") ? " none" : valids)
            });
  end
endfunction

task automatic finish_test();
  int errors;
  int violations;
  bit busy;

  // Drain every port, bounded by the watchdog
  if (open_at_end_reason == "") begin
    do begin
      busy = any_port_busy();
      if (busy) @(posedge clk);
    end while (busy && cycle + 32 < watchdog_limit);
  end

  repeat (20) @(posedge clk);
  if (open_at_end_reason == "") check_ports_idle();
  else $display("tb_hbmc: ports not checked idle at the end: %s", open_at_end_reason);
  violations = 0;
  foreach (channels[c]) violations += channels[c].violation_total();
  errors = tb_errors + model.errors + apb.errors + violations;
  foreach (masters[p]) errors += masters[p].errors;
  print_summary();
  if (errors == 0) $display("TEST PASSED %s", test_name);
  else $error("TEST FAILED %s: %0d errors", test_name, errors);
  $finish;
endtask

// ---------------------------------------------------------------------------
// Reset and initialization

// The tests start their accesses a few cycles after the release; the reset
// test covers accesses in the first cycle
task automatic reset_dut(int cycles = 8);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(posedge clk);
endtask

// Holds rst_n low, which the caller has pulled, for 3 to 12 rising edges
task automatic hold_reset();
  int hold;
  hold = $urandom_range(12, 3);
  for (int n = 0; n < hold; n++) begin
    @(posedge clk);
    if (phy_reset_n != '0) tb_fail("phy_reset_n high while rst_n is low");
  end
endtask

// Bursts the masters have not sent die with a reset, and the reference model
// forgets the open ones
function automatic void drop_unsent_bursts();
  foreach (masters[p]) begin
    masters[p].ar_q.delete();
    masters[p].aw_q.delete();
    masters[p].w_q.delete();
    model.forget(p);
  end
endfunction

// The masters stop sending, and bursts whose address went out keep their
// write data, so that every accepted AW can complete
function automatic void drop_unsent();
  foreach (masters[p]) begin
    axi_burst kept[$];
    foreach (masters[p].w_q[k])
      if (masters[p].w_q[k].t_addr >= 0 || masters[p].w_q[k] == masters[p].cur_aw)
        kept.push_back(masters[p].w_q[k]);
    masters[p].ar_q.delete();
    masters[p].aw_q.delete();
    masters[p].w_q = kept;
  end
endfunction

typedef axi_burst burst_list_t[$];

// A write and then a read of one line on every port, submitted in reset so
// that they are presented from the first cycle after the release
function automatic burst_list_t submit_first_bursts(bit [AXI_ADDR_BITS-1:0] addr,
                                                    bit [AXI_ID_BITS-1:0] write_id,
                                                    bit [AXI_ID_BITS-1:0] read_id);
  burst_list_t first;
  foreach (masters[p]) begin
    axi_burst b;
    b = make_burst(p, 1, write_id, addr, 0);
    masters[p].submit(b);
    first.push_back(b);
    b = make_burst(p, 0, read_id, addr, 0);
    masters[p].submit(b);
    first.push_back(b);
  end
  return first;
endfunction

// Registers are back at their defaults after a reset, so the maps and the
// controller start again, and the first bursts must then complete
task automatic init_after_reset(axi_burst first[$]);
  for (int p = 0; p < NUM_PORTS; p++) model.maps[p].set_default();
  init_controller(0, 2048);
  foreach (first[k]) wait_burst(first[k]);
  foreach (first[k])
    if (first[k].is_write && first[k].bresp != AXI_RESP_OKAY)
      tb_fail($sformatf("%s after reset: BRESP %0d", first[k].describe(), first[k].bresp));
endtask

// Reads STATUS until the masked bits equal want, every poll_gap cycles or back
// to back. The bounds count a poll as its gap and two cycles, or as three
// cycles without a gap, as the callers were written with.
task automatic wait_status(bit [31:0] mask, bit [31:0] want, int max_cycles, string what,
                           int poll_gap = 16);
  bit [31:0] value;
  int waited;
  waited = 0;
  forever begin
    apb.read(REG_STATUS, value);
    if ((value & mask) == want) break;
    repeat (poll_gap) @(posedge clk);
    waited += (poll_gap == 0) ? 3 : poll_gap + 2;
    if (waited > max_cycles) begin
      tb_fail($sformatf("%s: STATUS %h after %0d cycles", what, value, waited));
      break;
    end
  end
endtask

// Waits for the end of a request that sets busy bits in STATUS, such as
// UPDATE_BUSY or ARFM_BUSY. It reads STATUS back to back from the request on
// and returns once every bit of the mask has been read high and then low, so
// it cannot pass before the request has started. Called right after the
// request's write.
task automatic wait_busy_done(bit [31:0] mask, int max_cycles, string what);
  bit [31:0] value;
  bit [31:0] seen;
  int waited;
  seen = 0;
  waited = 0;
  forever begin
    apb.read(REG_STATUS, value);
    waited += 3;
    seen |= value & mask;
    if (seen == mask && (value & mask) == 0) break;
    if (waited > max_cycles) begin
      if (seen != mask)
        tb_fail($sformatf("%s: STATUS bits %h never read high in %0d cycles", what, mask & ~seen,
                          waited));
      else tb_fail($sformatf("%s: STATUS %h still busy after %0d cycles", what, value, waited));
      break;
    end
  end
endtask

// One register write brings every channel up; the fill zeroes each port's
// capacity, which the tests keep small
task automatic init_controller(bit fill = 0, longint capacity_lines = -1, bit ecc = 1);
  bit [31:0] ctrl;
  if (capacity_lines >= 0) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb.write(reg_port(p, PORT_MAP_CAPACITY), 32'(capacity_lines));
      model.maps[p].capacity_lines = capacity_lines;
    end
  end
  ctrl = CTRL_INIT_REQ | (fill ? CTRL_FILL_EN : 0) | (ecc ? CTRL_ECC_EN : 0);
  apb.write(REG_CTRL, ctrl);
  wait_status(STATUS_INIT_DONE | (fill ? STATUS_FILL_DONE : 0),
              STATUS_INIT_DONE | (fill ? STATUS_FILL_DONE : 0), 50_000, "initialization");
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (fill) model.set_filled(p);
  end
endtask

// Channel models start from zero bursts, which are valid codewords, so the
// tests that do not exercise the init fill get known memory without it
task automatic init_zeroed(longint capacity_lines, bit ecc = 1);
  foreach (channels[c]) channels[c].set_random_init(0, 1);
  init_controller(0, capacity_lines, ecc);
  for (int p = 0; p < NUM_PORTS; p++) model.set_filled(p);
endtask

// ---------------------------------------------------------------------------
// Timing and mode-register updates

function automatic int rtw_for(int rl, int wl);
  int value;
  value = rl - wl + 4;
  return (value < 2) ? 2 : value;
endfunction

// ---------------------------------------------------------------------------
// Refresh latency and progress bounds

// REFab latency L of the specification in CK, summed in half CK and rounded
// up once
function automatic int refab_latency(timing_t t);
  int spare;
  int drain;
  int close_halves;
  spare = larger(int'(t.rcdrd), int'(t.rcdwr)) + 24;
  drain = 2 * 4 * larger(int'(t.ccds), int'(t.ccdl)) +
      larger(int'(t.rtw), int'(t.wl) + 2 + int'(t.wtrl));
  close_halves = larger(int'(t.ras_h), 2 * (spare + drain + int'(t.wl) + 2) + int'(t.wr_h));
  return 6 + ceil_div(close_halves + int'(t.rp_h), 2) + larger(int'(t.rfcab), int'(t.rfcpb)) + 9;
endfunction

// Port's share of a burst's wait: its lines at tCCDL, RL and 12 cycles
function automatic int port_share_cycles(axi_burst b, timing_t t);
  int lines;
  lines = ceil_div(b.total_bytes(), LINE_BYTES);
  return ceil_div(2 * int'(t.ccdl) * lines, 3) + ceil_div(int'(t.rl), 3) + 12;
endfunction

// Wait of a burst from its handshake at any tREFI of at least L in REFab
// mode, and in REFpb mode at or below the round limit F. The PC serves one
// line in every two tREFI, which gives AGE_CAP + 2Q x ceil(2 x tREFI / 3),
// and the port adds its share.
function automatic int refab_progress_bound(axi_burst b, timing_t t, int refi_ck);
  return 64 + 2 * QUEUE_DEPTH * ceil_div(2 * refi_ck, 3) + port_share_cycles(b, t);
endfunction

// Largest refresh debt of any SID, as the channel models count it
function automatic int largest_refresh_debt();
  int debt;
  debt = 0;
  foreach (channels[c])
    for (int pc = 0; pc < 2; pc++)
      for (int sid = 0; sid < (1 << SID_BITS); sid++)
        debt = larger(debt, channels[c].refresh_debt(pc, sid));
  return debt;
endfunction

task automatic write_timing_set(timing_t t);
  apb.write(REG_T_RL, t.rl);
  apb.write(REG_T_WL, t.wl);
  apb.write(REG_T_RAS, t.ras_h);
  apb.write(REG_T_RP, t.rp_h);
  apb.write(REG_T_RTP, t.rtp_h);
  apb.write(REG_T_WR, t.wr_h);
  apb.write(REG_T_RC, t.rc);
  apb.write(REG_T_RCDRD, t.rcdrd);
  apb.write(REG_T_RCDWR, t.rcdwr);
  apb.write(REG_T_RRD, t.rrd);
  apb.write(REG_T_FAW, t.faw);
  apb.write(REG_T_CCDS, t.ccds);
  apb.write(REG_T_CCDL, t.ccdl);
  apb.write(REG_T_CCDR, t.ccdr);
  apb.write(REG_T_WTRS, t.wtrs);
  apb.write(REG_T_WTRL, t.wtrl);
  apb.write(REG_T_RTW, t.rtw);
  apb.write(REG_T_RREFD, t.rrefd);
  apb.write(REG_T_RFCAB, t.rfcab);
  apb.write(REG_T_RFCPB, t.rfcpb);
  apb.write(REG_T_MRD, t.mrd);
  apb.write(REG_T_MOD, t.mod);
  apb.write(REG_T_RDMRS, t.rdmrs);
  apb.write(REG_T_XP, t.xp);
  apb.write(REG_T_XS, t.xs);
  apb.write(REG_T_REFI, t.refi);
  apb.write(REG_T_AP_RTP, t.ap_rtp);
  apb.write(REG_T_AP_WR, t.ap_wr);
  apb.write(REG_T_AP_RAS, t.ap_ras);
  apb.write(REG_T_BG_SEL, {28'd0, t.bg_sel[1], t.bg_sel[0]});
endtask

// MR shadows of one channel that match a timing set
task automatic write_mr_shadows(int channel, timing_t t, bit [7:0] mr0);
  apb.write(reg_mr(channel, 0), mr0);
  apb.write(reg_mr(channel, 1), t.wl);
  apb.write(reg_mr(channel, 2), t.rl);
  apb.write(reg_mr(channel, 3), t.ap_wr);
  apb.write(reg_mr(channel, 4), t.ap_ras);
  apb.write(reg_mr(channel, 6), t.ap_rtp);
endtask

// Commits a timing set and the MR shadows to one channel and waits for the
// update to finish; traffic may keep running meanwhile
task automatic update_channel(int channel, timing_t t, bit [7:0] mr0);
  write_timing_set(t);
  write_mr_shadows(channel, t, mr0);
  apb.write(REG_UPDATE, 32'(1) << channel);

  // The controller keeps the old set until its commit, so the channel model
  // gets the new one only when UPDATE_BUSY reads low. That is at most one
  // register read after the commit, and every bank is closed there, so no RD
  // or WR can come before the hand-over. RL and WL follow the MRS in the model.
  wait_busy_done(32'(1) << (STATUS_UPDATE_BUSY_SHIFT + channel), 50_000,
                 $sformatf("update of channel %0d", channel));
  hand_over_timing(channel, t);
endtask

// Hands a timing set to the channel model and to the tests
function automatic void hand_over_timing(int channel, timing_t t);
  channels[channel].set_timing(t);
  channel_timing[channel] = t;
endfunction

// Waits until the UPDATE_BUSY bit of one channel reads low and hands its timing
// set to the channel model. Tests that make their own requests use it where
// the bit can stay high across two updates, so it does not wait for a rise.
task automatic finish_update(int channel, timing_t t);
  repeat (4) @(posedge clk);
  wait_status(32'(1) << (STATUS_UPDATE_BUSY_SHIFT + channel), 0, 50_000,
              $sformatf("update of channel %0d", channel), 0);
  hand_over_timing(channel, t);
endtask

function automatic timing_t timing_with_latency(int rl, int wl);
  timing_t t;
  t = standard_timing();
  t.rl = 8'(rl);
  t.wl = 8'(wl);
  t.rtw = 8'(rtw_for(rl, wl));
  return t;
endfunction

// ---------------------------------------------------------------------------
// Traffic

task automatic wait_idle(int max_cycles, string what = "traffic");
  int waited;
  bit busy;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    busy = any_port_busy();
  end while (busy && waited < max_cycles);
  if (busy) begin
    foreach (masters[p])
    if (!masters[p].idle())
      tb_fail($sformatf(
              "%s: port %0d still has %0d bursts open after %0d cycles",
              what,
              p,
              masters[p].in_flight(),
              max_cycles
              ));
  end
endtask

task automatic wait_burst(axi_burst b, int max_cycles = 20_000);
  int waited;
  waited = 0;
  while (!b.done && waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (!b.done) tb_fail($sformatf("%s: no response after %0d cycles", b.describe(), max_cycles));
endtask

// Sends one burst and waits for its response
task automatic do_burst(axi_burst b);
  masters[b.port].submit(b);
  wait_burst(b);
endtask

function automatic axi_burst write_line(int port, bit [AXI_ADDR_BITS-1:0] addr, int id = 0);
  axi_burst b;
  b = make_burst(port, 1, AXI_ID_BITS'(id), addr, 0);
  masters[port].submit(b);
  return b;
endfunction

function automatic axi_burst read_line(int port, bit [AXI_ADDR_BITS-1:0] addr, int id = 0,
                                       int len = 0);
  axi_burst b;
  b = make_burst(port, 0, AXI_ID_BITS'(id), addr, len);
  masters[port].submit(b);
  return b;
endfunction

// Byte address of a DRAM line under the default map
function automatic bit [AXI_ADDR_BITS-1:0] dram_addr(int port, int bank, int row, int col_pair);
  return AXI_ADDR_BITS'(model.maps[port].default_line_addr(bank_t'(bank), row_t'(row), col_pair) <<
                        LINE_OFFSET_BITS);
endfunction

// Random bursts on every port in [base, base + span)
task automatic random_traffic(int bursts_per_port, bit [AXI_ADDR_BITS-1:0] base, int unsigned span,
                              int write_pct, int id_count, int max_len, int lock_pct = 0);
  for (int n = 0; n < bursts_per_port; n++) begin
    foreach (masters[p]) begin
      axi_burst b;
      b = random_burst(p, $urandom_range(99) < write_pct, base, span, id_count, max_len);
      if ($urandom_range(99) < lock_pct) begin
        b.lock = 1;
        if (b.burst == AXI_BURST_FIXED) b.len = 0;
        if (b.is_write) b.fill_random(1);
      end
      masters[p].submit(b);
    end
  end
endtask

// The first lines of every port in bursts of up to 16 lines, written with
// random data or read back
task automatic first_lines_bursts(int lines, bit is_write, string what);
  foreach (masters[p]) begin
    for (int n = 0; n < lines; n += 16) begin
      int count;
      bit [AXI_ADDR_BITS-1:0] addr;
      count = (lines - n < 16) ? lines - n : 16;
      addr = AXI_ADDR_BITS'(longint'(n) << LINE_OFFSET_BITS);
      masters[p].submit(make_burst(p, is_write, AXI_ID_BITS'((n / 16) % 16), addr, count - 1));
    end
  end
  wait_idle(20 * lines + 20_000, what);
endtask

// Every 32 B burst of the random data differs from its neighbours, so a read
// of the wrong column or row fails in the reference model
task automatic write_random_lines(int lines, string what = "writes of random lines");
  first_lines_bursts(lines, 1, what);
endtask

task automatic read_random_lines(int lines, string what = "reads of random lines");
  first_lines_bursts(lines, 0, what);
endtask

// One random full line at each of a port's addresses
task automatic write_random_at(int port, bit [AXI_ADDR_BITS-1:0] addrs[$]);
  foreach (addrs[k]) void'(write_line(port, addrs[k], k % 16));
  wait_idle(20_000, "writes of random lines");
endtask

// Tells the reference model what a range of never-written DRAM holds, by
// reading the channel model's storage and decoding each burst
task automatic preload_from_dram(int port, longint unsigned first_line, int lines);
  dram_line_t line;
  logic [BURST_UI*DQ_BITS-1:0] data;
  logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
  int position;
  rs_check::rs_result_e result;
  longint unsigned addr;
  for (int n = 0; n < lines; n++) begin
    line = model.maps[port].map_line(first_line + n);
    for (int half = 0; half < 2; half++) begin
      channels[port/2].read_burst(port % 2, line.bank, line.row, 2 * line.col_pair + half, data,
                                  ecc);
      result = rs_check::classify(data, ecc, position);
      addr   = ((first_line + n) << LINE_OFFSET_BITS) + half * BURST_BYTES;
      if (result == rs_check::RS_UNCORRECTABLE) begin
        model.set_uncorrectable(port, addr, 1);
      end else begin
        if (result == rs_check::RS_CORRECTABLE && position < DQ_BITS)
          data = correct_pin(data, ecc, position);
        for (int k = 0; k < BURST_BYTES; k++) model.set_byte(port, addr + k, data[8*k+:8]);
      end
    end
  end
endtask

// Flips the symbol of one DQ pin back to the codeword the check symbols name
function automatic logic [BURST_UI*DQ_BITS-1:0] correct_pin(
    logic [BURST_UI*DQ_BITS-1:0] data, logic [BURST_UI-1:0][ECC_BITS-1:0] ecc, int pin);
  byte unsigned s0;
  s0 = 0;
  for (int u = 0; u < BURST_UI; u++) begin
    for (int j = 0; j < DQ_BITS; j++) s0[u] ^= data[DQ_BITS*u+j];
    for (int e = 0; e < ECC_BITS; e++) s0[u] ^= ecc[u][e];
  end
  for (int u = 0; u < BURST_UI; u++) data[DQ_BITS*u+pin] ^= s0[u];
  return data;
endfunction

task automatic err_count(int event_class, output int value);
  bit [31:0] raw;
  apb.read(reg_err_count(event_class), raw);
  value = int'(raw[15:0]);
endtask
