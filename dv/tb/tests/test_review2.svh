// Review cases of hangs and data faults where units meet: initialization,
// reconfiguration, power states and the data paths

task automatic run_review2_test(string name);
  case (name)
    "review2_init_level": test_review2_init_level();
    "review2_shadow_race": test_review2_shadow_race();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

// ---------------------------------------------------------------------------
// A LEVEL write between the MR8 of initialization and INIT_DONE

// Level 0 is lax and level 3 strict, so a controller on level 0 lets RAA of a
// device on level 3 pass its RAAMMT
localparam bit [31:0] REVIEW2_LEVEL_LAX = 32'h0008_6020;  // IMT 32, MMT 96, DEC 8
localparam bit [31:0] REVIEW2_LEVEL_STRICT = 32'h0004_0C04;  // IMT 4, MMT 12, DEC 4
localparam int REVIEW2_FILL_LINES = 4096;
localparam int REVIEW2_HAMMER_READS = 64;

// Log index of the first MR8 on channel 0 at or after a given index, or -1
function automatic int review2_mr8_index(int from_index);
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    if (decoders[0].log[k].kind == DEC_MRS && decoders[0].log[k].mr_addr == 8) return k;
  end
  return -1;
endfunction

// Software writes LEVEL 3 and sets INIT_REQ with the fill on. Once the
// initialization has sent MR8 with level 3, and while the fill still runs, it
// writes LEVEL 0 without REQ. The device stays on level 3, because no MR8
// follows, so the controller must keep the level-3 thresholds. Reads that
// alternate two rows of one bank then show it: on the level-0 thresholds the
// channel model sees an ACT at RAA 12 with no RFM before it.
task automatic test_review2_init_level();
  int mr8_index;
  int waited;
  int rfm_count;
  int device_level;
  bit [31:0] status;
  foreach (channels[c]) begin
    channels[c].set_device_rfm(1, 1);
    channels[c].set_raa_level(0, 32, 96, 8);
    for (int n = 1; n < 4; n++) channels[c].set_raa_level(n, 4, 12, 4);
  end
  reset_dut();
  apb.write(REG_RAA_LEVEL0, REVIEW2_LEVEL_LAX);
  for (int n = 1; n < 4; n++) apb.write(REG_RAA_LEVEL0 + 16'(4 * n), REVIEW2_LEVEL_STRICT);
  apb.write(REG_REFRESH, refresh_value(0, 4, 1, 1, 1));
  apb.write(REG_ARFM, 32'h3);
  for (int p = 0; p < NUM_PORTS; p++) begin
    apb.write(reg_port(p, PORT_MAP_CAPACITY), 32'(REVIEW2_FILL_LINES));
    model.maps[p].capacity_lines = REVIEW2_FILL_LINES;
  end
  apb.write(REG_CTRL, CTRL_INIT_REQ | CTRL_FILL_EN | CTRL_ECC_EN);

  // The LEVEL write goes out after the MR8 of initialization
  waited = 0;
  mr8_index = -1;
  while (mr8_index < 0 && waited < 20_000) begin
    @(posedge clk);
    waited++;
    mr8_index = review2_mr8_index(0);
  end
  if (mr8_index < 0) begin
    tb_fail("no MR8 within 20000 cycles of INIT_REQ");
    return;
  end
  $display("tb_hbmc: initialization wrote MR8 %h at T%0d", decoders[0].log[mr8_index].mr_op,
           decoders[0].log[mr8_index].half / 2);
  apb.write(REG_ARFM, 32'h0);
  apb.read(REG_STATUS, status);
  if (status & STATUS_INIT_DONE) begin
    tb_fail("INIT_DONE was already set at the LEVEL write, so the case was not reached");
    return;
  end
  wait_status(STATUS_INIT_DONE | STATUS_FILL_DONE, STATUS_INIT_DONE | STATUS_FILL_DONE, 100_000,
              "initialization");
  for (int p = 0; p < NUM_PORTS; p++) model.set_filled(p);
  if (review2_mr8_index(mr8_index + 1) >= 0) tb_fail("a second MR8 went out during initialization");
  device_level = channels[0].mr_value(8) [5:4];
  $display("tb_hbmc: device ARFM level after initialization %0d", device_level);
  if (device_level != 3) tb_fail("the device is not on the level of the INIT_REQ");

  // Every read needs an ACT of bank 5
  for (int n = 0; n < REVIEW2_HAMMER_READS; n++)
    void'(read_line(0, dram_addr(0, 5, 10 + n % 2, 0), n % 4));
  wait_idle(100_000);
  rfm_count = decoders[0].count(DEC_RFMPB, 0, 0, ALL_TIME) +
      decoders[0].count(DEC_RFMAB, 0, 0, ALL_TIME);
  $display("tb_hbmc: %0d reads of bank 5 on PC0, %0d RFM, RAA of bank 5 now %0d",
           REVIEW2_HAMMER_READS, rfm_count, channels[0].raa_count(0, 5));
  if (rfm_count == 0) tb_fail("no RFM while the device runs on level 3");
endtask

// ---------------------------------------------------------------------------
// A shadow write while an update runs

// An UPDATE request copies the shadow timing set, so a shadow write made
// after the request belongs to the next update. Here software requests an
// update of channel 0 that rewrites MR15 and then, while UPDATE_BUSY is still
// set, prepares the next set with tRCDRD 10. The channel keeps tRCDRD 20, and
// reads that each need an ACT must meet it in the channel model.
localparam int REVIEW2_SHADOW_READS = 32;

task automatic test_review2_shadow_race();
  bit [31:0] status;
  reset_dut();
  init_zeroed(4096);

  apb.write(reg_mr(0, 15), 32'h5A);
  apb.write(REG_UPDATE, 32'h1);
  apb.write(REG_T_RCDRD, 32'd10);
  apb.read(REG_STATUS, status);
  $display("tb_hbmc: STATUS %h after the shadow write", status);
  if (!status[STATUS_UPDATE_BUSY_SHIFT]) begin
    tb_fail("the update had ended before the shadow write, so the case was not reached");
    return;
  end
  wait_status(32'(1) << STATUS_UPDATE_BUSY_SHIFT, 0, 50_000, "the update", 0);
  if (channels[0].mr_value(15) != 8'h5A) tb_fail("MR15 was not written by the update");

  // Two rows of bank 3 in turn, so every read needs an ACT
  for (int n = 0; n < REVIEW2_SHADOW_READS; n++)
    void'(read_line(0, dram_addr(0, 3, 2 + n % 2, 0), n % 4));
  wait_idle(50_000);
  $display("tb_hbmc: %0d reads of alternating rows after the update, %0d ACT on PC0",
           REVIEW2_SHADOW_READS, decoders[0].count(DEC_ACT, 0, 0, ALL_TIME));
endtask
