// Register block through the top: reset values, errors, strobes, interrupt

function automatic bit [31:0] map_sel_reset(int n);
  bit [31:0] value;
  hbmc_addr_map map;
  map   = new(SID_BITS);
  value = '0;
  for (int k = 0; k < 4; k++) begin
    int dram_bit;
    dram_bit = 4 * n + k;
    if (dram_bit < LINE_ADDR_BITS) value[8*k+:8] = 8'(map.sel[dram_bit]);
  end
  return value;
endfunction

task automatic test_apb();
  timing_t t;
  bit [31:0] value;
  bit [31:0] build;
  bit slverr;
  int decerr_count;
  reset_dut();
  repeat (4) @(posedge clk);

  // Reset values
  build = {16'd0, 8'(QUEUE_DEPTH), 4'(SID_BITS), 4'(NUM_CHANNELS)};
  apb.check(REG_ID, ID_RESET, '1, "ID");
  apb.check(REG_BUILD, build, '1, "BUILD");
  apb.check(REG_CTRL, CTRL_ECC_EN, '1, "CTRL");
  apb.check(REG_STATUS, 0, '1, "STATUS");
  apb.check(REG_UPDATE, 0, '1, "UPDATE");
  apb.check(REG_ARFM, 0, '1, "ARFM");
  apb.check(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS");
  apb.check(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE");
  apb.check(REG_MAP_STATUS, 0, '1, "MAP_STATUS");
  apb.check(REG_SCHED0, 32'h0001_0040, '1, "SCHED0");
  apb.check(REG_SCHED1, 32'((QUEUE_DEPTH * 3 / 4) | ((QUEUE_DEPTH / 4) << 16)), '1, "SCHED1");
  apb.check(REG_REFRESH, 32'h40, '1, "REFRESH");
  apb.check(REG_RAASRF, 32'hFFF, '1, "RAASRF");
  apb.check(REG_RAA_LEVEL0 + 0, 32'h0040_C040, '1, "RAA_LEVEL0");
  apb.check(REG_RAA_LEVEL0 + 4, 32'h0030_9030, '1, "RAA_LEVEL1");
  apb.check(REG_RAA_LEVEL0 + 8, 32'h0020_6020, '1, "RAA_LEVEL2");
  apb.check(REG_RAA_LEVEL0 + 12, 32'h0010_3010, '1, "RAA_LEVEL3");
  apb.check(REG_PWR_IDLE, 0, '1, "PWR_IDLE");
  apb.check(REG_PWR_CTRL, 0, '1, "PWR_CTRL");
  apb.check(REG_DESKEW_INTERVAL, 0, '1, "DESKEW_INTERVAL");
  apb.check(REG_DESKEW_LENGTH, 32'h100, '1, "DESKEW_LENGTH");
  apb.check(REG_DESKEW_GAP, 32'h400, '1, "DESKEW_GAP");
  t = standard_timing();
  apb.check(REG_T_RL, t.rl, '1, "T_RL");
  apb.check(REG_T_WL, t.wl, '1, "T_WL");
  apb.check(REG_T_RAS, t.ras_h, '1, "T_RAS");
  apb.check(REG_T_RP, t.rp_h, '1, "T_RP");
  apb.check(REG_T_RTP, t.rtp_h, '1, "T_RTP");
  apb.check(REG_T_WR, t.wr_h, '1, "T_WR");
  apb.check(REG_T_RC, t.rc, '1, "T_RC");
  apb.check(REG_T_RCDRD, t.rcdrd, '1, "T_RCDRD");
  apb.check(REG_T_RCDWR, t.rcdwr, '1, "T_RCDWR");
  apb.check(REG_T_RRD, t.rrd, '1, "T_RRD");
  apb.check(REG_T_FAW, t.faw, '1, "T_FAW");
  apb.check(REG_T_CCDS, t.ccds, '1, "T_CCDS");
  apb.check(REG_T_CCDL, t.ccdl, '1, "T_CCDL");
  apb.check(REG_T_CCDR, t.ccdr, '1, "T_CCDR");
  apb.check(REG_T_WTRS, t.wtrs, '1, "T_WTRS");
  apb.check(REG_T_WTRL, t.wtrl, '1, "T_WTRL");
  apb.check(REG_T_RTW, t.rtw, '1, "T_RTW");
  apb.check(REG_T_RREFD, t.rrefd, '1, "T_RREFD");
  apb.check(REG_T_RFCAB, t.rfcab, '1, "T_RFCAB");
  apb.check(REG_T_RFCPB, t.rfcpb, '1, "T_RFCPB");
  apb.check(REG_T_MRD, t.mrd, '1, "T_MRD");
  apb.check(REG_T_MOD, t.mod, '1, "T_MOD");
  apb.check(REG_T_RDMRS, t.rdmrs, '1, "T_RDMRS");
  apb.check(REG_T_XP, t.xp, '1, "T_XP");
  apb.check(REG_T_XS, t.xs, '1, "T_XS");
  apb.check(REG_T_REFI, t.refi, '1, "T_REFI");
  apb.check(REG_T_AP_RTP, t.ap_rtp, '1, "T_AP_RTP");
  apb.check(REG_T_AP_WR, t.ap_wr, '1, "T_AP_WR");
  apb.check(REG_T_AP_RAS, t.ap_ras, '1, "T_AP_RAS");
  apb.check(REG_T_BG_SEL, 32'hE, '1, "T_BG_SEL");
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int n = 0; n < 16; n++) begin
      bit [31:0] want;
      case (n)
        1: want = 8;
        2: want = 16;
        3: want = 23;
        4: want = 48;
        6: want = 8;
        default: want = 0;
      endcase
      apb.check(reg_mr(c, n), want, '1, $sformatf("MR%0d of channel %0d", n, c));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int n = 0; n < 7; n++)
    apb.check(reg_port(p, PORT_MAP_SEL + 4 * n), map_sel_reset(n), '1, $sformatf(
              "MAP_SEL%0d of port %0d", n, p));
    for (int b = 0; b < 6; b++) apb.check(reg_port(p, PORT_MAP_XOR + 4 * b), 0, '1, "MAP_XOR");
    apb.check(reg_port(p, PORT_MAP_CAPACITY), 32'(1) << (23 + SID_BITS), '1, "MAP_CAPACITY");
    apb.check(reg_port(p, PORT_MAP_TRAIN), 0, '1, "MAP_TRAIN");
    for (int n = 0; n < 5; n++) apb.check(reg_port(p, PORT_PHY_WDQS + 4 * n), 0, '1, "PHY codes");
  end
  for (int c = 0; c < EVT_CLASSES; c++) begin
    apb.check(reg_err_count(c), 0, '1, "ERR_COUNT");
    apb.check(reg_err_last(c), 0, '1, "ERR_LAST");
  end

  // Offsets that name no register, unaligned ones, and groups the build lacks
  apb.read(16'h008, value, 1);
  apb.read(16'h00C, value, 1);
  apb.read(16'h002, value, 1);
  apb.write(16'h0FFC, 32'hFFFF_FFFF, 1);
  apb.read(reg_port(NUM_PORTS, 0), value, 1);
  apb.write(reg_port(NUM_PORTS, PORT_MAP_CAPACITY), 32'h1, 1);
  if (NUM_CHANNELS < 4) apb.read(reg_mr(NUM_CHANNELS, 0), value, 1);
  apb.write(REG_SCHED0 + 2, 32'hFFFF_FFFF, 1);
  apb.check(REG_SCHED0, 32'h0001_0040, '1, "SCHED0 after a refused write");

  // Read-only and strobes
  apb.write(REG_ID, 32'h0);
  apb.check(REG_ID, ID_RESET, '1, "ID after a write");
  apb.transfer(1, REG_SCHED0, 32'hAABB_CC20, 4'b0001, value, slverr);
  apb.check(REG_SCHED0, 32'h0001_0020, '1, "SCHED0 after a byte-0 write");
  apb.transfer(1, REG_SCHED0, 32'h0000_0040, 4'b1111, value, slverr);
  apb.write(REG_T_RTW, 32'h0000_0017);
  apb.check(REG_T_RTW, 32'h17, 32'hFF, "T_RTW after a write");
  apb.write(REG_T_RTW, 12);

  // DECERR event: status, interrupt enable, write-one-to-clear, count clear
  init_controller(0, 1024);
  do_burst(make_burst(0, 0, 1, 32'(1024 * LINE_BYTES), 0));
  apb.read(REG_IRQ_STATUS, value);
  if (!value[EVT_DECERR]) tb_fail($sformatf("IRQ_STATUS %h lacks the DECERR bit", value));
  if (irq) tb_fail("irq high with IRQ_ENABLE clear");
  err_count(EVT_DECERR, decerr_count);
  if (decerr_count == 0) tb_fail("DECERR count stayed 0");
  apb.write(REG_IRQ_ENABLE, 32'(1) << EVT_DECERR);
  repeat (2) @(posedge clk);
  if (!irq) tb_fail("irq low with DECERR status and enable set");
  apb.write(REG_IRQ_STATUS, 32'(1) << EVT_DPAR);
  repeat (2) @(posedge clk);
  if (!irq) tb_fail("writing 1 to another status bit cleared the interrupt");
  apb.write(REG_IRQ_STATUS, 32'(1) << EVT_DECERR);
  repeat (2) @(posedge clk);
  if (irq) tb_fail("irq high after the DECERR status bit was cleared");
  apb.check(REG_IRQ_STATUS, 0, 32'(1) << EVT_DECERR, "IRQ_STATUS after write-one-to-clear");
  apb.write(reg_err_count(EVT_DECERR), 0);
  apb.check(reg_err_count(EVT_DECERR), 0, 32'hFFFF, "DECERR count after a write");
endtask
