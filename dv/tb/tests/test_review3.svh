// Review cases of the request copies and the latency check

// ---------------------------------------------------------------------------
// A second UPDATE while the first waits for a running refresh

// The first request must reach the second within this many cycles of the
// REFab, well inside tRFCab (372 CK, 124 cycles) of the standard set
localparam int REVIEW3_HOLD_LIMIT = 60;
localparam bit [7:0] REVIEW3_MR15_FIRST = 8'h11;
localparam bit [7:0] REVIEW3_MR15_SECOND = 8'h22;

// Index of the first command of one kind on channel 0 at or after an index,
// or -1
function automatic int review3_find(cmd_kind_e kind, int from_index);
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    if (decoders[0].log[k].kind == kind) return k;
  end
  return -1;
endfunction

function automatic int review3_count(cmd_kind_e kind, int from_index);
  int n;
  n = 0;
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    if (decoders[0].log[k].kind == kind) n++;
  end
  return n;
endfunction

// An update waits for a running tRFC before it quiesces the channel. Software
// requests an update of channel 0 with MR15 at 0x11 just after a REFab, then
// writes MR15 0x22 and requests again while that tRFC still runs. The first
// has not started to quiesce, so the register document merges the two: one
// PREab per PC and a single MRS of MR15 with 0x22.
task automatic test_review3_merge_hold();
  int start;
  int ref_index;
  longint ref_cycle;
  longint second_cycle;
  int preab_count;
  int preab_index;
  string sent;
  string want;
  bit [31:0] status;
  reset_dut();
  init_zeroed(4096);
  apb.write(reg_mr(0, 15), 32'(REVIEW3_MR15_FIRST));

  // Both requests inside the tRFCab of one REFab
  start = decoders[0].log.size();
  ref_index = -1;
  for (int waited = 0; ref_index < 0 && waited < 20_000; waited++) begin
    @(posedge clk);
    ref_index = review3_find(DEC_REFAB, start);
  end
  if (ref_index < 0) begin
    tb_fail("no REFab within 20000 cycles of initialization");
    return;
  end
  ref_cycle = cycle;
  apb.write(REG_UPDATE, 32'h1);
  apb.write(reg_mr(0, 15), 32'(REVIEW3_MR15_SECOND));
  apb.write(REG_UPDATE, 32'h1);
  second_cycle = cycle;
  apb.read(REG_STATUS, status);
  $display("tb_hbmc: REFab at T%0d, second UPDATE %0d cycles after it was seen, STATUS %h",
           decoders[0].log[ref_index].half / 2, second_cycle - ref_cycle, status);
  if (second_cycle - ref_cycle >= REVIEW3_HOLD_LIMIT || !status[STATUS_UPDATE_BUSY_SHIFT]) begin
    tb_fail("the second request came too late for the case");
    return;
  end
  finish_update(0, standard_timing());

  sent = latency_mrs_list(0, ref_index);
  want = $sformatf("MR15=%0d", REVIEW3_MR15_SECOND);
  preab_count = review3_count(DEC_PREAB, ref_index);
  preab_index = review3_find(DEC_PREAB, ref_index);
  if (preab_index >= 0)
    $display(
        "tb_hbmc: first PREab at T%0d, %0d CK after the REFab",
        decoders[0].log[preab_index].half / 2,
        (decoders[0].log[preab_index].half - decoders[0].log[ref_index].half) / 2
    );
  $display("tb_hbmc: the requests sent %s and %0d PREab", sent, preab_count);
  if (sent != want) tb_fail($sformatf("the merged update sent %s, want %s", sent, want));
  if (preab_count != 2)
    tb_fail($sformatf("%0d PREab after the requests, want 2 (one update, both PCs)", preab_count));
  if (channels[0].mr_value(15) != REVIEW3_MR15_SECOND) tb_fail("MR15 does not hold the later copy");
endtask

// ---------------------------------------------------------------------------
// CTRL after a refused INIT_REQ

// A write that sets INIT_REQ while MR2 of a channel is out of range is dropped,
// so the FILL_EN and ECC_EN bits of the same write must not change CTRL
task automatic test_review3_refused_ctrl();
  bit [31:0] ctrl;
  int channel;
  channel = NUM_CHANNELS - 1;
  reset_dut();
  apb.write(reg_mr(channel, 2), 32'd64);
  apb.write(REG_CTRL, CTRL_INIT_REQ | CTRL_FILL_EN);
  apb.read(REG_CTRL, ctrl);
  $display("tb_hbmc: CTRL %h after the refused write", ctrl);
  if (ctrl != CTRL_ECC_EN)
    tb_fail($sformatf("CTRL %h after the refused write, want the reset value %h", ctrl, CTRL_ECC_EN
            ));
  check_error_log(EVT_ILLEGAL_CFG, 1, latency_last(channel), "refused INIT_REQ");
endtask
