// Directed cases of the HBM3 channel model, one per run (+CASE=name)
module tb_hbm3_model #(
    parameter int SID_BITS = 2
);

  import chw_pkg::*;
  import hbm3_model_pkg::*;
  import rs_check_pkg::*;
  import tb_hbm3_frames_pkg::*;

  localparam longint RESET_FRAMES = 4;
  localparam longint WATCHDOG_FRAMES = 20000;
  // Times are in CK from the first clock edge. RESET_n rises at CK 12 and
  // every case starts at CK 40 or later.
  localparam longint BASE = 40;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  phy_cmd_t phy_cmd;
  phy_wr_t phy_wr[2];
  logic [11:0] phy_rd_en[2];
  phy_rd_t phy_rd[2];
  logic [2:0] phy_aerr;
  logic [2:0] phy_derr[2];
  phy_delay_t phy_delay[2];
  logic phy_reset_n;

  hbm3_channel_model #(
      .SID_BITS(SID_BITS),
      .CHANNEL (0)
  ) u_model (
      .clk(clk),
      .phy_cmd(phy_cmd),
      .phy_wr(phy_wr),
      .phy_rd_en(phy_rd_en),
      .phy_rd(phy_rd),
      .phy_aerr(phy_aerr),
      .phy_derr(phy_derr),
      .phy_delay(phy_delay),
      .phy_reset_n(phy_reset_n)
  );

  tb_frame_builder frames = new();
  longint frame = 0;
  phy_delay_t delay_plan[2][longint];
  read_ui_t received[2][longint];
  logic [2:0] aerr_seen[longint];
  logic [2:0] derr_seen[2][longint];
  int expected_count[V_NUM_KINDS];
  int failures = 0;
  string case_name;

  // ---------------------------------------------------------------------------
  // Frame driver and capture

  function automatic void drive_frame(longint index, bit blocking);
    phy_cmd_t cmd = frames.frame_cmd(index);
    phy_wr_t lanes[2];
    logic [11:0] enable[2];
    phy_delay_t delay[2];
    for (int pc = 0; pc < 2; pc++) begin
      lanes[pc]  = frames.frame_wr(pc, index);
      enable[pc] = frames.frame_rd_en(pc, index);
      delay[pc]  = delay_plan[pc].exists(index) ? delay_plan[pc][index] : phy_delay[pc];
    end
    if (blocking) begin
      phy_cmd = cmd;
      phy_wr = lanes;
      phy_rd_en = enable;
      phy_delay = delay;
      phy_reset_n = (index >= RESET_FRAMES);
    end else begin
      phy_cmd <= cmd;
      phy_wr <= lanes;
      phy_rd_en <= enable;
      phy_delay <= delay;
      phy_reset_n <= (index >= RESET_FRAMES);
    end
  endfunction

  // phy_rd seen at clock edge j belongs to the read enables of frame j - 2
  always @(posedge clk) begin
    longint   source;
    read_ui_t pins;
    source = frame - 2;
    if (source >= 0) begin
      aerr_seen[source] = phy_aerr;
      for (int pc = 0; pc < 2; pc++) begin
        derr_seen[pc][source] = phy_derr[pc];
        for (int slot = 0; slot < UI_PER_CYCLE; slot++) begin
          if (!phy_rd[pc].valid[slot]) continue;
          pins.dq = phy_rd[pc].dq[slot];
          pins.dbi = phy_rd[pc].dbi[slot];
          pins.ecc = phy_rd[pc].ecc[slot];
          pins.sev = phy_rd[pc].sev[slot];
          pins.dpar = phy_rd[pc].dpar[slot];
          received[pc][UI_PER_CYCLE*source+slot] = pins;
        end
      end
    end
    frame++;
    drive_frame(frame, 1'b0);
    if (frame > WATCHDOG_FRAMES) $fatal(1, "watchdog: case %s still running", case_name);
  end

  // ---------------------------------------------------------------------------
  // Helpers

  // Returns on a falling edge, once the model has decoded every frame
  // before the target
  task automatic run_to_frame(longint target);
    while (frame < target) @(negedge clk);
  endtask

  task automatic run_to_ck(longint ck);
    run_to_frame(ck / CK_PER_CYCLE + 1);
  endtask

  task automatic run_out();
    run_to_frame(frames.last_half / HALVES_PER_CYCLE + 8);
  endtask

  function automatic void expect_kind(viol_e kind, int count);
    expected_count[kind] = count;
    u_model.expect_violation(kind);
  endfunction

  function automatic void fail(string message);
    failures++;
    $error("case %s: %s", case_name, message);
  endfunction

  function automatic void check_counts();
    for (int kind = 0; kind < V_NUM_KINDS; kind++) begin
      viol_e kind_value = viol_e'(kind);
      if (u_model.violation_count(kind_value) != expected_count[kind])
        fail($sformatf(
             "%s counted %0d, expected %0d",
             kind_value.name(),
             u_model.violation_count(
                 kind_value
             ),
             expected_count[kind]
             ));
    end
  endfunction

  // Same debt on every SID of both PCs
  function automatic void expect_debt(int debt, string when);
    for (int pc = 0; pc < 2; pc++)
    for (int sid = 0; sid < (1 << SID_BITS); sid++)
    if (u_model.refresh_debt(pc, sid) != debt)
      fail($sformatf(
           "PC%0d SID%0d debt %0d %s, expected %0d", pc, sid, u_model.refresh_debt(pc, sid), when, debt
           ));
  endfunction

  function automatic logic [255:0] random_burst();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  function automatic longint read_start(longint ck);
    return UI_PER_CK * (ck + frames.rl);
  endfunction

  // Data of a received burst, DBI pins applied when asked
  function automatic logic [255:0] received_data(int pc, longint start_ui, bit dbi_decode);
    logic [255:0] value = 'x;
    read_ui_t pins;
    for (int ui = 0; ui < 8; ui++) begin
      if (!received[pc].exists(start_ui + ui)) begin
        fail($sformatf("PC%0d UI %0d not received", pc, start_ui + ui));
        continue;
      end
      pins = received[pc][start_ui+ui];
      value[32*ui+:32] = pins.dq;
      if (dbi_decode)
        for (int lane = 0; lane < 4; lane++)
        if (pins.dbi[lane]) value[32*ui+8*lane+:8] = ~pins.dq[8*lane+:8];
    end
    return value;
  endfunction

  function automatic logic [15:0] received_ecc(int pc, longint start_ui);
    logic [15:0] value = '0;
    for (int ui = 0; ui < 8; ui++)
    if (received[pc].exists(start_ui + ui)) value[2*ui+:2] = received[pc][start_ui+ui].ecc;
    return value;
  endfunction

  function automatic void check_data(string what, logic [255:0] seen, logic [255:0] expected);
    if (seen !== expected) fail($sformatf("%s: read %h, expected %h", what, seen, expected));
  endfunction

  function automatic burst_t make_burst(logic [255:0] data, logic [15:0] ecc);
    burst_t value = '0;
    value.data = data;
    value.ecc  = ecc;
    return value;
  endfunction

  // ACT, wait, PRE cycles on one bank
  function automatic void act_pre_cycles(int pc, int bank, longint start, int count);
    for (int i = 0; i < count; i++) begin
      frames.act(start + 69 * i, pc, bank, 100 + i);
      frames.pre(2 * (start + 69 * i) + 95, pc, bank);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Legal sequences

  task automatic case_legal_rw();
    logic [255:0] data[6];
    logic [15:0] ecc[6];
    longint b = BASE;
    foreach (data[i]) begin
      data[i] = random_burst();
      ecc[i]  = 16'($urandom());
    end
    frames.mrs(b, 0, 8'h33);
    frames.act(b + 20, 0, 0, 16'h1234);
    frames.act(b + 23, 1, 17, 16'h0055);
    frames.act(b + 26, 1, 5, 9);
    frames.act(b + 29, 0, 4, 7);
    frames.wr(b + 40, 0, 0, 0, data[0], ecc[0]);
    frames.wr(b + 41, 1, 17, 3, data[1], ecc[1]);
    frames.wr(b + 43, 1, 5, 4, data[3], ecc[3]);
    frames.wr(b + 44, 0, 4, 1, data[2], ecc[2]);
    frames.wr(b + 48, 0, 0, 2, data[4], ecc[4]);
    frames.rd(b + 70, 0, 0, 0);
    frames.rd(b + 71, 1, 17, 3);
    frames.rd(b + 72, 0, 4, 1);
    frames.rd(b + 74, 1, 5, 4);
    frames.rd(b + 76, 0, 0, 2);

    // Auto-precharge round trip
    frames.rd(b + 80, 0, 0, 0, 1'b1);
    frames.act(b + 110, 0, 0, 16'h0099);
    frames.wr(b + 125, 0, 0, 5, data[5], ecc[5], 1'b1);
    frames.act(b + 180, 0, 0, 16'h0099);
    frames.rd(b + 200, 0, 0, 5);
    frames.pre(2 * (b + 100) + 1, 1, 17);
    frames.preab(2 * (b + 101), 1);
    run_out();

    check_data("PC0 bank 0 col 0", received_data(0, read_start(b + 70), 1'b1), data[0]);
    check_data("PC1 bank 17 col 3", received_data(1, read_start(b + 71), 1'b1), data[1]);
    check_data("PC0 bank 4 col 1", received_data(0, read_start(b + 72), 1'b1), data[2]);
    check_data("PC1 bank 5 col 4", received_data(1, read_start(b + 74), 1'b1), data[3]);
    check_data("PC0 bank 0 col 2", received_data(0, read_start(b + 76), 1'b1), data[4]);
    check_data("RDA PC0 bank 0 col 0", received_data(0, read_start(b + 80), 1'b1), data[0]);
    check_data("PC0 bank 0 row 99 col 5", received_data(0, read_start(b + 200), 1'b1), data[5]);
    if (received_ecc(0, read_start(b + 70)) !== ecc[0]) fail("ECC pins of PC0 col 0 differ");
    if (received_ecc(1, read_start(b + 74)) !== ecc[3]) fail("ECC pins of PC1 col 4 differ");

    // Read DPAR is even over DQ, DBI and ECC
    foreach (received[pc, ui]) begin
      read_ui_t pins = received[pc][ui];
      if (^{pins.dq, pins.dbi, pins.ecc, pins.dpar})
        fail($sformatf("read DPAR odd at PC%0d UI %0d", pc, ui));
    end
    if (u_model.backdoor_read(0, 0, 16'h1234, 2).data !== data[4]) fail("backdoor read differs");
    if (u_model.log_size() != 22) fail($sformatf("log holds %0d commands", u_model.log_size()));
    begin
      cmd_log_t entry = u_model.log_entry(0);
      if (entry.cmd != CMD_MRS || entry.mr_addr != 0 || entry.mr_op != 'h33 || entry.half != 2 * b)
        fail("log entry 0 is not the MRS");
      entry = u_model.log_entry(1);
      if (entry.cmd != CMD_ACT || entry.pc != 0 || entry.bank != 0 || entry.row != 'h1234 ||
          entry.half != 2 * (b + 20))
        fail("log entry 1 is not the first ACT");
      entry = u_model.log_entry(6);
      if (entry.cmd != CMD_WR || entry.pc != 1 || entry.bank != 17 || entry.row != 'h55 ||
          entry.col != 3 || entry.half != 2 * (b + 41))
        fail("log entry 6 is not the WR to PC1 bank 17");
    end
  endtask

  // Read DBIac against the testbench's own mirror of the device state
  task automatic case_legal_dbi();
    logic [255:0] data[3];
    longint b = BASE;
    longint reads[$];
    longint resets[$];
    logic [31:0] previous;
    logic [3:0] previous_dbi;
    int changes;
    foreach (data[i]) data[i] = random_burst();
    frames.mrs(b, 0, 8'h03);
    frames.act(b + 20, 0, 0, 3);
    frames.wr(b + 40, 0, 0, 0, data[0]);
    frames.wr(b + 44, 0, 0, 1, data[1]);
    frames.wr(b + 48, 0, 0, 2, data[2]);
    frames.rd(b + 66, 0, 0, 0);
    frames.rd(b + 70, 0, 0, 1);
    frames.rd(b + 76, 0, 0, 2);
    frames.pre(2 * (b + 84), 0, 0);
    frames.mrs(b + 110, 0, 8'h03);
    frames.act(b + 130, 0, 0, 3);
    frames.rd(b + 150, 0, 0, 2);
    frames.rd(b + 154, 0, 0, 0);
    frames.pre(2 * (b + 180), 0, 0);
    frames.pde(b + 210, 1'b1);
    frames.pdx(b + 220);
    frames.act(b + 610, 0, 0, 3);
    frames.rd(b + 630, 0, 0, 1);
    frames.rd(b + 634, 0, 0, 2);
    run_out();

    // Resets: the write turnaround, the MRS and the self-refresh exit
    reads  = '{b + 66, b + 70, b + 76, b + 150, b + 154, b + 630, b + 634};
    resets = '{b + 66, b + 150, b + 630};
    foreach (reads[i]) begin
      longint start = read_start(reads[i]);
      logic [255:0] expected = (i == 0 || i == 4) ? data[0] : (i == 1 || i == 5) ? data[1] : data[2];
      if (reads[i] inside {resets}) begin
        previous = '0;
        previous_dbi = '0;
      end
      for (int ui = 0; ui < 8; ui++) begin
        logic [31:0] pins = expected[32*ui+:32];
        logic [ 3:0] dbi = '0;
        for (int lane = 0; lane < 4; lane++) begin
          changes = $countones(expected[32*ui+8*lane+:8] ^ previous[8*lane+:8]);
          if (changes > 4 || (changes == 4 && previous_dbi[lane])) begin
            dbi[lane] = 1'b1;
            pins[8*lane+:8] = ~expected[32*ui+8*lane+:8];
          end
        end
        if (!received[0].exists(start + ui)) fail($sformatf("UI %0d not received", start + ui));
        else if (received[0][start+ui].dq !== pins || received[0][start+ui].dbi !== dbi)
          fail($sformatf(
               "read %0d UI %0d: pins %h DBI %b, mirror %h DBI %b",
               i,
               ui,
               received[0][start+ui].dq,
               received[0][start+ui].dbi,
               pins,
               dbi
               ));
        previous = pins;
        previous_dbi = dbi;
      end
    end
  endtask

  // REFpb rounds over four SIDs, a REFab on the other PC, and a REFab that
  // interrupts a round
  task automatic case_legal_refresh();
    longint b = BASE;
    longint start = b;
    for (int sid = 0; sid < 4; sid++) begin
      for (int ba = 0; ba < 16; ba++) frames.refpb(start + 12 * ba, 0, 16 * sid + ba);
      start += 12 * 15 + 172;
    end
    frames.refab(b + 6, 1);
    for (int ba = 0; ba < 5; ba++) frames.refpb(start + 12 * ba, 0, ba);
    frames.refab(start + 60, 0);
    frames.refpb(start + 60 + 372, 0, 0);
    run_out();

    for (int sid = 0; sid < 4; sid++) begin
      if (u_model.refresh_debt(0, sid) != -2)
        fail($sformatf("PC0 SID%0d debt %0d, expected -2", sid, u_model.refresh_debt(0, sid)));
      if (u_model.refresh_debt(1, sid) != -1)
        fail($sformatf("PC1 SID%0d debt %0d, expected -1", sid, u_model.refresh_debt(1, sid)));
    end
    if (u_model.refresh_round_mask(0, 0) != 16'h0001)
      fail($sformatf("PC0 SID0 round mask %h", u_model.refresh_round_mask(0, 0)));
    if (u_model.refresh_window(0, 0) != 2)
      fail($sformatf("PC0 SID0 window holds %0d", u_model.refresh_window(0, 0)));
  endtask

  // RAA through ACT, RFMpb, REFpb and RFMab
  task automatic case_legal_rfm();
    longint b = BASE;
    u_model.set_device_rfm(1'b1, 1'b0);
    u_model.set_raa_level(0, 4, 8, 2);
    act_pre_cycles(0, 3, b + 20, 6);
    frames.rfmpb(b + 20 + 69 * 5 + 70, 0, 3);
    frames.act(b + 620, 0, 3, 7);
    frames.pre(2 * (b + 668), 0, 3);
    frames.refpb(b + 700, 0, 3);
    frames.act(b + 900, 0, 3, 7);
    frames.pre(2 * (b + 948), 0, 3);
    frames.rfmab(b + 980, 0);
    run_to_ck(b + 20 + 69 * 5 + 60);
    if (u_model.raa_count(0, 3) != 6)
      fail($sformatf("RAA %0d after six ACT", u_model.raa_count(0, 3)));
    run_to_ck(b + 500);
    if (u_model.raa_count(0, 3) != 2)
      fail($sformatf("RAA %0d after RFMpb", u_model.raa_count(0, 3)));
    run_to_ck(b + 710);
    if (u_model.raa_count(0, 3) != 1)
      fail($sformatf("RAA %0d after REFpb", u_model.raa_count(0, 3)));
    run_out();
    if (u_model.raa_count(0, 3) != 0)
      fail($sformatf("RAA %0d after RFMab", u_model.raa_count(0, 3)));
  endtask

  // Every pairing that Table 32 of the HBM3 operations chapter allows, and a
  // PDE/PDX pair
  task automatic case_pairing_legal();
    longint b = BASE;
    u_model.set_device_rfm(1'b1, 1'b0);
    frames.preab(2 * (b + 10) + 1, 0);
    frames.pre(2 * (b + 12) + 1, 1, 3);
    frames.act(b + 40, 1, 3, 1);
    frames.preab(2 * (b + 40) + 1, 0);
    frames.act(b + 70, 0, 0, 1);
    frames.pre(2 * (b + 70) + 1, 0, 1);
    frames.act(b + 73, 0, 2, 1);
    frames.pre(2 * (b + 73) + 1, 1, 5);
    frames.preab(2 * (b + 140), 0);
    frames.preab(2 * (b + 140) + 1, 1);
    frames.pre(2 * (b + 142), 0, 7);
    frames.pre(2 * (b + 142) + 1, 0, 8);
    frames.pre(2 * (b + 144), 0, 7);
    frames.preab(2 * (b + 144) + 1, 1);
    frames.refab(b + 170, 0);
    frames.preab(2 * (b + 170) + 1, 1);
    frames.refpb(b + 200, 1, 4);
    frames.pre(2 * (b + 200) + 1, 1, 6);
    frames.refpb(b + 212, 1, 9);
    frames.preab(2 * (b + 212) + 1, 0);
    frames.rfmab(b + 550, 0);
    frames.pre(2 * (b + 550) + 1, 1, 1);
    frames.rfmpb(b + 570, 1, 4);
    frames.pre(2 * (b + 570) + 1, 1, 5);
    frames.pde(b + 600, 1'b0);
    frames.pdx(b + 620);
    run_out();
  endtask

  // ---------------------------------------------------------------------------
  // Table 32 violations, one row each

  task automatic case_pairing(string row);
    longint b = BASE;
    u_model.set_device_rfm(1'b1, 1'b0);
    case (row)
      "act": begin
        expect_kind(V_PAIRING, 1);
        expect_kind(V_TRAS, 1);
        frames.act(b + 40, 0, 0, 1);
        frames.pre(2 * (b + 40) + 1, 0, 0);
      end
      "preab": begin
        expect_kind(V_PAIRING, 1);
        frames.preab(2 * (b + 40), 0);
        frames.pre(2 * (b + 40) + 1, 0, 3);
      end
      "prepb": begin
        expect_kind(V_PAIRING, 2);
        frames.pre(2 * (b + 40), 0, 3);
        frames.pre(2 * (b + 40) + 1, 0, 3);
        frames.pre(2 * (b + 42), 0, 3);
        frames.preab(2 * (b + 42) + 1, 0);
      end
      "refab": begin
        expect_kind(V_PAIRING, 1);
        frames.refab(b + 40, 0);
        frames.pre(2 * (b + 40) + 1, 0, 1);
      end
      "refpb": begin
        expect_kind(V_PAIRING, 2);
        frames.refpb(b + 40, 0, 1);
        frames.pre(2 * (b + 40) + 1, 0, 1);
        frames.refpb(b + 52, 0, 2);
        frames.preab(2 * (b + 52) + 1, 0);
      end
      "rfmab": begin
        expect_kind(V_PAIRING, 1);
        frames.rfmab(b + 40, 0);
        frames.pre(2 * (b + 40) + 1, 0, 1);
      end
      "rfmpb": begin
        expect_kind(V_PAIRING, 1);
        frames.rfmpb(b + 40, 0, 1);
        frames.pre(2 * (b + 40) + 1, 0, 1);
      end
      "pde", "sre": begin
        logic [ROW_PINS-1:0] pins = '0;
        expect_kind(V_FALLING_EDGE, 1);
        pins[1] = 1'b1;
        pins[3] = (row == "pde");
        frames.put_row(2 * (b + 40), pins);
        frames.pre(2 * (b + 40) + 1, 1, 1);
      end
      "pdx": begin
        expect_kind(V_PAIRING, 1);
        expect_kind(V_TXP, 1);
        frames.pde(b + 40, 1'b0);
        frames.pdx(b + 50);
        frames.pre(2 * (b + 50) + 1, 1, 1);
      end
      "srx": begin
        expect_kind(V_PAIRING, 1);
        expect_kind(V_TXS, 1);
        frames.pde(b + 40, 1'b1);
        frames.pdx(b + 50);
        frames.pre(2 * (b + 50) + 1, 1, 1);
      end
      default: $fatal(1, "unknown pairing row %s", row);
    endcase
    run_out();
  endtask

  // ---------------------------------------------------------------------------
  // Row timing corners of the standard set

  task automatic case_tras(bit legal);
    longint b = BASE;
    if (!legal) expect_kind(V_TRAS, 1);
    frames.act(b + 20, 0, 2, 1);
    frames.pre(2 * (b + 20) + (legal ? 95 : 94), 0, 2);
    run_out();
  endtask

  task automatic case_trp(bit falling, bit legal);
    longint b = BASE;
    if (!legal) expect_kind(V_TRP, 1);
    frames.act(b + 20, 0, 2, 1);
    frames.pre(2 * (b + 70) + falling, 0, 2);
    frames.act(b + 70 + (legal ? 22 : 21), 0, 2, 2);
    run_out();
  endtask

  task automatic case_tfaw(bit legal);
    longint b = BASE;
    if (!legal) expect_kind(V_TFAW, 1);
    for (int i = 0; i < 4; i++) frames.act(b + 20 + 3 * i, 0, i, 1);
    frames.act(b + 32, 1, 0, 1);
    frames.act(b + 20 + (legal ? 25 : 24), 0, 4, 1);
    run_out();
  endtask

  task automatic case_rrefd(string variant);
    longint b = BASE;
    frames.refpb(b + 40, 0, 1);
    case (variant)
      "act": begin
        expect_kind(V_TRREFD, 1);
        frames.act(b + 51, 1, 0, 1);
      end
      "refpb": begin
        expect_kind(V_TRREFD, 1);
        frames.refpb(b + 51, 1, 1);
      end
      default: begin
        frames.act(b + 52, 1, 0, 1);
        frames.refpb(b + 64, 1, 1);
      end
    endcase
    run_out();
  endtask

  // ---------------------------------------------------------------------------
  // CA parity

  task automatic case_ca_parity(string variant);
    longint b = BASE;
    longint bad_half;
    case (variant)
      "enabled": begin
        expect_kind(V_CA_PARITY, 1);
        frames.mrs(b, 0, 8'h40);
        bad_half = 2 * (b + 30) + 1;
        frames.apar_flip[bad_half] = 1'b1;
      end
      "tmod": begin
        expect_kind(V_CA_PARITY, 1);
        frames.mrs(b, 0, 8'h40);
        bad_half = 2 * (b + 5);
        frames.apar_flip[bad_half] = 1'b1;
      end
      "off": begin
        expect_kind(V_APAR_UNCHECKED, 1);
        bad_half = 2 * (b + 30);
        frames.apar_flip[bad_half] = 1'b1;
      end
      "disable": begin
        expect_kind(V_CA_PARITY, 1);
        expect_kind(V_APAR_UNCHECKED, 1);
        frames.mrs(b, 0, 8'h40);
        frames.mrs(b + 20, 0, 8'h00);
        bad_half = 2 * (b + 30);
        frames.apar_flip[bad_half] = 1'b1;
        frames.apar_flip[2*(b+40)] = 1'b1;
      end
      "txp", "txs": begin
        bit self_refresh = (variant == "txs");
        longint exit_ck = b + 40;
        expect_kind(V_CA_PARITY, 1);
        expect_kind(V_APAR_UNCHECKED, 2);
        frames.mrs(b, 0, 8'h40);
        frames.pde(b + 30, self_refresh);
        frames.apar_flip[2*(b+35)] = 1'b1;
        frames.pdx(exit_ck);
        frames.apar_flip[2*exit_ck] = 1'b1;
        bad_half = 2 * (exit_ck + 5) + 1;
        frames.apar_flip[bad_half] = 1'b1;
      end
      default: $fatal(1, "unknown parity variant %s", variant);
    endcase
    frames.note(bad_half + 12);
    run_out();

    // AERR two cycles after the frame, in the CK of the failed half
    foreach (aerr_seen[index]) begin
      logic [2:0] expected = '0;
      if (variant != "off" && index == bad_half / HALVES_PER_CYCLE)
        expected[(bad_half%HALVES_PER_CYCLE)/2] = 1'b1;
      if (aerr_seen[index] !== expected)
        fail($sformatf("AERR %b for frame %0d, expected %b", aerr_seen[index], index, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // One timing rule each, after ACT PC0 bank 0 at BASE + 20

  task automatic case_timing(string rule);
    timing_t t = default_timing();
    longint  b = BASE;
    frames.act(b + 20, 0, 0, 1);
    case (rule)
      "trtp": begin
        expect_kind(V_TRTP, 1);
        frames.rd(b + 70, 0, 0, 0);
        frames.pre(2 * (b + 70) + 14, 0, 0);
      end
      "twr": begin
        expect_kind(V_TWR, 1);
        frames.wr(b + 70, 0, 0, 0, random_burst());
        frames.pre(2 * (b + 70) + 2 * (8 + 2) + 46 - 1, 0, 0);
      end
      "trc": begin
        expect_kind(V_TRC, 1);
        t.rc = 80;
        u_model.set_timing(t);
        frames.pre(2 * (b + 68), 0, 0);
        frames.act(b + 95, 0, 0, 2);
      end
      "trcdrd": begin
        expect_kind(V_TRCDRD, 1);
        frames.rd(b + 39, 0, 0, 0);
      end
      "trcdwr": begin
        expect_kind(V_TRCDWR, 1);
        frames.wr(b + 34, 0, 0, 0, random_burst());
      end
      "trrd": begin
        expect_kind(V_TRRD, 1);
        frames.act(b + 22, 0, 1, 1);
      end
      "tccds": begin
        expect_kind(V_TCCDS, 1);
        t.ccds = 3;
        u_model.set_timing(t);
        frames.act(b + 23, 0, 4, 1);
        frames.rd(b + 50, 0, 0, 0);
        frames.rd(b + 52, 0, 4, 0);
      end
      "tccdl": begin
        expect_kind(V_TCCDL, 1);
        frames.act(b + 23, 0, 1, 1);
        frames.rd(b + 50, 0, 0, 0);
        frames.rd(b + 53, 0, 1, 0);
      end
      "tccd_bgsel": begin
        // Bank group from BA1 and BA0, so banks 0 and 4 share a group
        expect_kind(V_TCCDL, 1);
        t.bg_sel[1] = 2'd1;
        t.bg_sel[0] = 2'd0;
        u_model.set_timing(t);
        frames.act(b + 23, 0, 4, 1);
        frames.act(b + 26, 0, 1, 1);
        frames.rd(b + 50, 0, 0, 0);
        frames.rd(b + 53, 0, 4, 0);
        frames.rd(b + 55, 0, 1, 0);
      end
      "tccdr": begin
        expect_kind(V_TCCDR, 1);
        frames.act(b + 23, 0, 16, 1);
        frames.rd(b + 50, 0, 0, 0);
        frames.rd(b + 52, 0, 16, 0);
      end
      "twtrs": begin
        expect_kind(V_TWTRS, 1);
        frames.act(b + 23, 0, 4, 1);
        frames.wr(b + 50, 0, 0, 0, random_burst());
        frames.rd(b + 63, 0, 4, 0);
      end
      "twtrl": begin
        expect_kind(V_TWTRL, 1);
        frames.wr(b + 50, 0, 0, 0, random_burst());
        frames.rd(b + 67, 0, 0, 0);
      end
      "trtw": begin
        expect_kind(V_TRTW, 1);
        frames.rd(b + 50, 0, 0, 0);
        frames.wr(b + 61, 0, 0, 1, random_burst());
      end
      "trfcab": begin
        expect_kind(V_TRFCAB, 1);
        frames.refab(b + 22, 1);
        frames.act(b + 22 + 371, 1, 0, 1);
      end
      "trfcpb": begin
        expect_kind(V_TRFCPB, 1);
        frames.refpb(b + 22, 1, 0);
        frames.act(b + 22 + 171, 1, 0, 1);
      end
      "trfcpb_round": begin
        expect_kind(V_TRFCPB, 1);
        for (int ba = 0; ba < 16; ba++) frames.refpb(b + 22 + 12 * ba, 1, ba);
        frames.refpb(b + 202 + 171, 1, 16);
      end
      "tmrd": begin
        expect_kind(V_TMRD, 1);
        frames.pre(2 * (b + 68), 0, 0);
        frames.mrs(b + 100, 3, 8'd23);
        frames.mrs(b + 107, 4, 8'd48);
      end
      "tmod": begin
        expect_kind(V_TMOD, 1);
        frames.pre(2 * (b + 68), 0, 0);
        frames.mrs(b + 100, 3, 8'd23);
        frames.act(b + 115, 0, 0, 2);
      end
      "trdmrs": begin
        expect_kind(V_TRDMRS, 1);
        t.rdmrs = 40;
        u_model.set_timing(t);
        frames.rd(b + 70, 0, 0, 0);
        frames.pre(2 * (b + 78), 0, 0);
        frames.mrs(b + 105, 3, 8'd23);
      end
      "txp": begin
        expect_kind(V_TXP, 1);
        frames.pde(b + 30, 1'b0);
        frames.pdx(b + 40);
        frames.act(b + 49, 0, 1, 1);
      end
      "txs": begin
        expect_kind(V_TXS, 1);
        frames.pre(2 * (b + 68), 0, 0);
        frames.pde(b + 100, 1'b1);
        frames.pdx(b + 110);
        frames.act(b + 110 + 381, 0, 1, 1);
      end
      default: $fatal(1, "unknown timing rule %s", rule);
    endcase
    run_out();
  endtask

  // ---------------------------------------------------------------------------
  // Bank state, mode and bus rules

  task automatic case_state(string rule);
    longint b = BASE;
    case (rule)
      "act_open": begin
        expect_kind(V_ACT_OPEN_BANK, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.act(b + 100, 0, 0, 2);
      end
      "col_closed": begin
        expect_kind(V_COL_CLOSED_BANK, 1);
        frames.rd(b + 20, 0, 0, 0);
      end
      "ref_open": begin
        expect_kind(V_REF_OPEN_BANK, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.refab(b + 100, 0);
      end
      "mrs_open": begin
        expect_kind(V_MRS_OPEN_BANK, 1);
        frames.act(b + 20, 1, 0, 1);
        frames.mrs(b + 100, 3, 8'd23);
      end
      "power_down": begin
        expect_kind(V_POWER_STATE, 1);
        frames.pde(b + 20, 1'b0);
        frames.act(b + 30, 0, 0, 16'h0101);
        frames.pdx(b + 40);
      end
      "self_refresh": begin
        expect_kind(V_POWER_STATE, 1);
        frames.pde(b + 20, 1'b1);
        frames.refab(b + 30, 0);
        frames.pdx(b + 40);
      end
      "train_mode": begin
        expect_kind(V_TRAIN_MODE, 1);
        frames.mrs(b + 20, 8, 8'h08);
        frames.refab(b + 38, 1);
        frames.act(b + 40, 0, 0, 1);
      end
      "rda_legal", "rda_early": begin
        if (rule == "rda_early") expect_kind(V_TRP, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.rd(b + 40, 0, 0, 0, 1'b1);
        frames.act(b + ((rule == "rda_legal") ? 90 : 89), 0, 0, 2);
      end
      "wra_legal", "wra_early": begin
        if (rule == "wra_early") expect_kind(V_TRP, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.wr(b + 40, 0, 0, 0, random_burst(), 16'h0, 1'b1);
        frames.act(b + ((rule == "wra_legal") ? 95 : 94), 0, 0, 2);
      end
      "rd_after_rda": begin
        expect_kind(V_COL_CLOSED_BANK, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.rd(b + 40, 0, 0, 0, 1'b1);
        frames.rd(b + 44, 0, 0, 1);
      end
      "cnop_beside": begin
        expect_kind(V_CNOP_BESIDE, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.refpb(b + 50, 0, 5);
        frames.rd(b + 50, 0, 0, 0);
      end
      "rnop_beside_mrs": begin
        expect_kind(V_RNOP_BESIDE_MRS, 1);
        expect_kind(V_TMOD, 1);
        frames.mrs(b + 20, 3, 8'd23);
        frames.pre(2 * (b + 20) + 1, 0, 1);
      end
      "falling_ref": begin
        expect_kind(V_FALLING_EDGE, 1);
        frames.refab_at_half(2 * (b + 20) + 1, 0);
      end
      "act_broken": begin
        expect_kind(V_ACT_BROKEN, 1);
        frames.act_first_only(b + 21, 0, 0);
        frames.pre(2 * (b + 20) + 1, 1, 1);
      end
      default: $fatal(1, "unknown state rule %s", rule);
    endcase
    run_out();
  endtask

  // ---------------------------------------------------------------------------
  // Refresh ledger and RAA

  task automatic case_refresh(string rule);
    timing_t t = default_timing();
    longint  b = BASE;
    case (rule)
      "postponed": begin
        // PC0 SID0 starves while every other SID is paid each tREFI
        expect_kind(V_REF_POSTPONED, 1);
        t.refi  = 1000;
        t.rrefd = 4;
        t.rfcpb = 50;
        u_model.set_timing(t);
        for (int interval = 0; interval < 10; interval++) begin
          longint start = b + 1000 * interval;
          frames.refab(start, 1);
          for (int sid = 1; sid < 4; sid++)
          for (int ba = 0; ba < 16; ba++)
          frames.refpb(start + 20 + (sid - 1) * 120 + 4 * ba, 0, 16 * sid + ba);
        end
        run_out();
        if (u_model.refresh_debt(0, 0) != 9)
          fail($sformatf("PC0 SID0 debt %0d, expected 9", u_model.refresh_debt(0, 0)));
        for (int sid = 1; sid < 4; sid++)
        if (u_model.refresh_debt(0, sid) != -1)
          fail($sformatf("PC0 SID%0d debt %0d, expected -1", sid, u_model.refresh_debt(0, sid)));
        if (u_model.refresh_debt(1, 0) != -1)
          fail($sformatf("PC1 SID0 debt %0d, expected -1", u_model.refresh_debt(1, 0)));
      end
      "window": begin
        // Ten REFab within one tREFI: one report per SID
        expect_kind(V_REF_WINDOW, 4);
        for (int i = 0; i < 10; i++) frames.refab(b + 372 * i, 0);
        run_out();
      end
      "refpb_twice": begin
        expect_kind(V_REFPB_TWICE, 1);
        frames.refpb(b + 20, 0, 3);
        frames.refpb(b + 200, 0, 3);
        run_out();
      end
      "raa_mmt": begin
        expect_kind(V_RAA_MMT, 1);
        u_model.set_device_rfm(1'b1, 1'b0);
        u_model.set_raa_level(0, 2, 3, 1);
        act_pre_cycles(0, 3, b + 20, 4);
        run_out();
      end
      "raa_mmt_always": begin
        // A device without RFM, with the controller's RAAMMT checked anyway
        expect_kind(V_RAA_MMT, 1);
        u_model.set_raa_limit_always(1'b1);
        u_model.set_raa_level(0, 2, 3, 1);
        act_pre_cycles(0, 3, b + 20, 4);
        run_out();
      end
      "raa_mmt_ignored": begin
        // The same ACTs pass when the limit is left to the device
        u_model.set_raa_level(0, 2, 3, 1);
        act_pre_cycles(0, 3, b + 20, 4);
        run_out();
        if (u_model.raa_count(0, 3) != 4) fail("RAA of PC0 bank 3 should be 4");
      end
      "rfm_ignored": begin
        expect_kind(V_RFM_IGNORED, 1);
        frames.rfmab(b + 20, 0);
        run_out();
      end
      "arfm_illegal": begin
        expect_kind(V_ARFM_ILLEGAL, 1);
        frames.mrs(b + 20, 8, 8'h10);
        run_out();
      end
      "arfm_raa": begin
        expect_kind(V_ARFM_RAA, 1);
        u_model.set_device_rfm(1'b0, 1'b1);
        frames.act(b + 20, 0, 3, 1);
        frames.pre(2 * (b + 68), 0, 3);
        frames.mrs(b + 100, 8, 8'h10);
        run_out();
        if (u_model.raa_count(0, 3) != 1) fail("RAA of PC0 bank 3 should stay 1");
      end
      "refi_shorter": begin
        // tREFI cut from 5571 to 1500 CK at CK 4000 with no refresh: the
        // 3,988 CK since reset hold the new tREFI, so one charge is made at
        // the change and the count restarts, and the ninth charge comes at
        // CK 4000 + 8 x 1500
        expect_kind(V_REF_POSTPONED, 4 * 2);
        run_to_ck(4000);
        t.refi = 1500;
        u_model.set_timing(t);
        run_to_ck(4010);
        expect_debt(1, "after the change");
        run_to_ck(5490);
        expect_debt(1, "before the first new tREFI ends");
        run_to_ck(5520);
        expect_debt(2, "one new tREFI after the change");
        run_to_ck(15990);
        expect_debt(8, "before the ninth charge");
        if (u_model.violation_count(V_REF_POSTPONED) != 0) fail("postponement flagged early");
        run_to_ck(16030);
        expect_debt(9, "after the ninth charge");
      end
      "refi_longer": begin
        // tREFI raised from 1000 to 3000 CK at CK 2500, after the charges at
        // CK 1012 and 2012: the next comes at 5012, not on the old 3012, and
        // the ninth at 23012
        expect_kind(V_REF_POSTPONED, 4 * 2);
        t.refi = 1000;
        u_model.set_timing(t);
        run_to_ck(2500);
        expect_debt(2, "before the change");
        t.refi = 3000;
        u_model.set_timing(t);
        run_to_ck(5000);
        expect_debt(2, "before the first new tREFI ends");
        run_to_ck(5020);
        expect_debt(3, "one new tREFI after the last charge");
        run_to_ck(23000);
        expect_debt(8, "before the ninth charge");
        if (u_model.violation_count(V_REF_POSTPONED) != 0) fail("postponement flagged early");
        run_to_ck(23030);
        expect_debt(9, "after the ninth charge");
      end
      "refi_window_rise": begin
        // tREFI raised from 2000 to 6000 CK at CK 2300, when the REFab of
        // CK 40 has left the window and those of CK 412 to 1528 have not.
        // Those four stay in for the new tREFI, so the sixth REFab after the
        // change is the tenth in the window, and only that one is flagged.
        expect_kind(V_REF_WINDOW, 4);
        t.refi = 2000;
        u_model.set_timing(t);
        for (int i = 0; i < 5; i++) frames.refab(b + 372 * i, 0);
        for (int i = 0; i < 6; i++) frames.refab(2400 + 372 * i, 0);
        run_to_ck(2300);
        if (u_model.refresh_window(0, 0) != 4)
          fail($sformatf("window holds %0d before the change, expected 4",
                         u_model.refresh_window(0, 0)));
        t.refi = 6000;
        u_model.set_timing(t);
        run_to_ck(4200);
        if (u_model.violation_count(V_REF_WINDOW) != 0) fail("window flagged before the tenth REFab");
        if (u_model.refresh_window(0, 0) != 9)
          fail($sformatf("window holds %0d after the fifth REFab of the new tREFI, expected 9",
                         u_model.refresh_window(0, 0)));
        run_out();
      end
      default: $fatal(1, "unknown refresh rule %s", rule);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Data lanes

  task automatic case_data(string rule);
    timing_t t = default_timing();
    logic [255:0] data = random_burst();
    longint b = BASE;
    longint start;
    case (rule)
      "wr_missing": begin
        expect_kind(V_WR_MISSING, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.column(b + 40, 1'b1, 1'b0, 0, 0, 0);
        run_out();
      end
      "wr_stray": begin
        write_ui_t lane = '{raw: 32'h1234_5678, ecc: 2'b01, default: '0};
        expect_kind(V_WR_STRAY, 1);
        frames.write_lane[1][4*(b+20)+2] = lane;
        frames.note(2 * (b + 22));
        run_out();
      end
      "rd_uncaptured": begin
        expect_kind(V_RD_UNCAPTURED, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.rd(b + 40, 0, 0, 0, 1'b0, 1'b0);
        run_out();
      end
      "rd_stray": begin
        expect_kind(V_RD_STRAY, 1);
        frames.read_enable[0][4*(b+20)+5] = 1'b1;
        frames.note(2 * (b + 22));
        run_out();
      end
      "collision": begin
        expect_kind(V_BUS_COLLISION, 1);
        t.ccds = 1;
        t.ccdl = 1;
        u_model.set_timing(t);
        frames.act(b + 20, 0, 0, 1);
        frames.act(b + 23, 0, 4, 1);
        frames.rd(b + 50, 0, 0, 0);
        frames.rd(b + 51, 0, 4, 0);
        run_out();
      end
      "wr_dpar": begin
        expect_kind(V_WR_DPAR, 1);
        frames.mrs(b, 0, 8'h20);
        frames.act(b + 20, 0, 0, 1);
        frames.wr(b + 40, 0, 0, 0, data);
        start = 4 * (b + 40 + 8);
        frames.write_lane[0][start+3].dpar_flip = 1'b1;
        run_out();
        for (longint index = 0; index < frame - 2; index++) begin
          logic [2:0] expected = '0;
          if (index == (start + 3) / UI_PER_CYCLE)
            expected[((start+3)%UI_PER_CYCLE)/UI_PER_CK] = 1'b1;
          if (derr_seen[0][index] !== expected)
            fail($sformatf(
                 "DERR %b for frame %0d, expected %b", derr_seen[0][index], index, expected));
        end
        if (u_model.backdoor_read(0, 0, 1, 0).data !== data)
          fail("DPAR error write stored wrong data");
      end
      "wr_dbi_rule": begin
        expect_kind(V_WR_DBI_RULE, 1);
        frames.mrs(b, 0, 8'h02);
        frames.act(b + 20, 0, 0, 1);
        frames.wr(b + 40, 0, 0, 0, data);
        start = 4 * (b + 40 + 8);
        frames.write_lane[0][start+2].dbi_flip = 4'b0100;
        run_out();
        if (u_model.backdoor_read(0, 0, 1, 0).data !== data) fail("DBI decode stored wrong data");
      end
      "wr_ecc": begin
        logic [15:0] good;
        logic [15:0] swapped;
        logic [15:0] flipped;
        logic [255:0] other = random_burst();
        expect_kind(V_WR_ECC, 2);
        u_model.set_host_ecc(HOST_ECC_ON);
        u_model.set_train_row(1, 1'b1, 7);
        frames.mrs(b, 0, 8'h02);
        frames.act(b + 20, 0, 0, 1);
        frames.act(b + 23, 1, 0, 7);
        good = rs_check::encode(data);
        frames.wr(b + 40, 0, 0, 0, data, good);

        // ECC0 and ECC1 exchanged, then one bit of ECC1 in UI 5
        swapped = rs_check::encode(other);
        for (int ui = 0; ui < BURST_UI; ui++) swapped[2*ui+:2] = {swapped[2*ui], swapped[2*ui+1]};
        if (swapped == rs_check::encode(other)) swapped[0] ^= 1'b1;
        frames.wr(b + 44, 0, 0, 1, other, swapped);
        flipped = good;
        flipped[11] ^= 1'b1;
        frames.wr(b + 48, 0, 0, 2, data, flipped);

        // The training row carries a pattern of its own on the ECC pins
        frames.wr(b + 42, 1, 0, 0, data, 16'h5A5A);
        run_out();
        if (u_model.backdoor_read(0, 0, 1, 0).ecc !== good) fail("ECC pins stored wrong");
      end
      "wr_ecc_off": begin
        expect_kind(V_WR_ECC, 2);
        u_model.set_host_ecc(HOST_ECC_OFF);
        u_model.set_train_row(0, 1'b1, 1);
        frames.act(b + 20, 0, 0, 1);
        frames.act(b + 23, 0, 4, 2);
        frames.wr(b + 40, 0, 0, 0, data, '0);
        frames.wr(b + 44, 0, 0, 1, data, 16'h0100);
        frames.wr(b + 48, 0, 4, 0, data, rs_check::encode(data) | 16'h0001);
        run_out();
      end
      "wr_ecc_update": begin
        logic [255:0] other = random_burst();
        expect_kind(V_WR_ECC, 2);
        u_model.set_host_ecc(HOST_ECC_ON);
        u_model.request_host_ecc(HOST_ECC_OFF);
        frames.act(b + 20, 0, 0, 1);

        // Code, then zero, then code again after the change was seen
        frames.wr(b + 40, 0, 0, 0, data, rs_check::encode(data));
        frames.wr(b + 44, 0, 0, 1, other, '0);
        frames.wr(b + 48, 0, 0, 2, data, rs_check::encode(data));

        // After the commit only zero passes
        frames.wr(b + 70, 0, 0, 3, other, '0);
        frames.wr(b + 74, 0, 0, 4, other, rs_check::encode(other));
        run_to_ck(b + 60);
        u_model.commit_host_ecc();
        run_out();
      end
      default: $fatal(1, "unknown data rule %s", rule);
    endcase
  endtask

  // The testbench's RS encoder and syndrome check against the reedsolo vectors
  task automatic case_rs_vectors();
    string path;
    string line;
    int file;
    int status;
    int position;
    int count[3];
    logic [8*RS_SYMBOLS-1:0] received;
    logic [8*DQ_BITS-1:0] message;
    logic [BURST_UI-1:0][DQ_BITS-1:0] dq;
    logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
    logic [7:0] magnitude;
    rs_check::rs_result_e result;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/rs_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    count = '{0, 0, 0};
    while ($fgets(line, file)) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h %h", status, received, message) != 3) continue;

      // Bit u of pin j's symbol is that pin in UI u
      magnitude = '0;
      for (int j = 0; j < RS_SYMBOLS; j++) begin
        magnitude ^= received[8*j+:8];
        for (int u = 0; u < BURST_UI; u++)
        if (j < DQ_BITS) dq[u][j] = received[8*j+u];
        else ecc[u][j-DQ_BITS] = received[8*j+u];
      end
      result = rs_check::classify(dq, ecc, position);
      case (status)
        0: begin
          if (result != rs_check::RS_CLEAN)
            fail($sformatf("clean vector %h: %s", received, result.name()));
          if (rs_check::encode(dq) !== ecc)
            fail($sformatf("clean vector %h: encoder gives %h", received, rs_check::encode(dq)));
        end
        1: begin
          if (result != rs_check::RS_CORRECTABLE)
            fail($sformatf("corrected vector %h: %s", received, result.name()));
          else if (position < DQ_BITS) received[8*position+:8] ^= magnitude;
          if (received[8*DQ_BITS-1:0] !== message)
            fail($sformatf("corrected vector: message %h, reedsolo gives %h",
                           received[8*DQ_BITS-1:0], message));
        end
        default: begin
          if (result != rs_check::RS_UNCORRECTABLE)
            fail($sformatf("uncorrectable vector %h: %s", received, result.name()));
        end
      endcase
      count[status]++;
    end
    $fclose(file);
    $display("rs_vectors: %0d clean, %0d corrected and %0d uncorrectable vectors", count[0],
             count[1], count[2]);
    if (count[0] == 0 || count[1] == 0 || count[2] == 0) fail("a kind of vector is missing");
  endtask

  // Read faults injected per burst; a burst takes the injections pending at
  // its first UI (CK of the RD + RL)
  task automatic case_inject();
    logic [255:0] data[5];
    logic [15:0] ecc[5];
    longint b = BASE;
    logic [255:0] seen;
    logic [15:0] seen_ecc;
    longint start;
    foreach (data[i]) begin
      data[i] = random_burst();
      ecc[i]  = 16'($urandom());
      u_model.backdoor_write(1, 2, 5, i, make_burst(data[i], ecc[i]));
    end
    frames.mrs(b, 0, 8'h10);
    frames.act(b + 20, 1, 2, 5);
    for (int i = 0; i < 5; i++) frames.rd(b + 41 + 4 * i, 1, 2, i);
    u_model.inject_read_pin(1, 5, PIN_FLIP, 1);
    run_to_ck(b + 41 + 16);
    u_model.inject_read_pin(1, 7, PIN_STUCK_1, 1);
    u_model.inject_read_pin(1, 33, PIN_STUCK_0, 1);
    run_to_ck(b + 45 + 16);
    u_model.inject_sev(1, 2'b10, 1);
    u_model.inject_read_dbi(1, 2, 1);
    run_to_ck(b + 49 + 16);
    u_model.inject_read_dpar(1, 1);
    run_out();

    // Single flipped pin
    start = read_start(b + 41);
    seen  = received_data(1, start, 1'b0);
    for (int ui = 0; ui < 8; ui++)
      if ((seen[32*ui+:32] ^ data[0][32*ui+:32]) !== 32'h20)
        fail($sformatf("flip: UI %0d %h", ui, seen[32*ui+:32]));
    if (received_ecc(1, start) !== ecc[0]) fail("flip: ECC pins changed");

    // Two stuck pins, DQ7 and ECC1
    start = read_start(b + 45);
    seen = received_data(1, start, 1'b0);
    seen_ecc = received_ecc(1, start);
    for (int ui = 0; ui < 8; ui++) begin
      logic [31:0] expected = data[1][32*ui+:32] | 32'h80;
      logic [ 1:0] expected_ecc = ecc[1][2*ui+:2] & 2'b01;
      if (seen[32*ui+:32] !== expected || seen_ecc[2*ui+:2] !== expected_ecc)
        fail($sformatf("stuck: UI %0d %h %b", ui, seen[32*ui+:32], seen_ecc[2*ui+:2]));
    end

    // SEV and a DBI pin fault, then a DPAR fault; DPAR was computed before
    // the faults, so both show as odd parity in UI 0
    start = read_start(b + 49);
    check_data("SEV burst", received_data(1, start, 1'b0), data[2]);
    for (int ui = 0; ui < 8; ui++) begin
      read_ui_t pins = received[1][start+ui];
      if (pins.sev !== 2'b10) fail($sformatf("SEV %b at UI %0d", pins.sev, ui));
      if (pins.dbi !== ((ui == 0) ? 4'b0100 : 4'b0000))
        fail($sformatf("DBI %b at UI %0d", pins.dbi, ui));
      if (^{pins.dq, pins.dbi, pins.ecc, pins.dpar} !== (ui == 0))
        fail($sformatf("DPAR at UI %0d", ui));
    end
    start = read_start(b + 53);
    check_data("DPAR burst", received_data(1, start, 1'b0), data[3]);
    for (int ui = 0; ui < 8; ui++) begin
      read_ui_t pins = received[1][start+ui];
      if (pins.sev !== 2'b00) fail($sformatf("SEV %b at UI %0d of the DPAR burst", pins.sev, ui));
      if (^{pins.dq, pins.dbi, pins.ecc, pins.dpar} !== (ui == 0))
        fail($sformatf("DPAR at UI %0d", ui));
    end
    start = read_start(b + 57);
    check_data("clean burst", received_data(1, start, 1'b0), data[4]);
    if (received_ecc(1, start) !== ecc[4]) fail("clean burst ECC differs");
  endtask

  // Separate read and write eyes per group: read codes of T2 and write codes
  // of T4 start off their eyes and move inside at CK 126. The host write
  // sent off its eye is flagged, and a write to the training row on the same
  // codes is not.
  task automatic case_deskew();
    logic [255:0] data[4];
    longint b = BASE;
    logic [31:0] group2 = 32'h0000_E0E0;
    logic [31:0] group4 = 32'h1818_0000;
    logic [255:0] seen;
    phy_delay_t delay = '0;
    foreach (data[i]) data[i] = random_burst();
    u_model.backdoor_write(0, 1, 9, 0, make_burst(data[0], '0));
    u_model.set_read_eye(0, 2, 40, 90);
    u_model.set_write_eye(0, 4, 10, 20);
    u_model.set_train_row(0, 1'b1, 5);
    expect_kind(V_WR_OFF_EYE, 1);
    delay.rd_code[2] = 30;
    delay.wr_code[4] = 30;
    delay_plan[0][0] = delay;
    delay.rd_code[2] = 60;
    delay.wr_code[4] = 15;
    delay_plan[0][(b+88)/3] = delay;
    frames.act(b + 20, 0, 1, 9);
    frames.act(b + 24, 0, 0, 5);
    frames.rd(b + 40, 0, 1, 0);
    frames.wr(b + 70, 0, 1, 1, data[1]);
    frames.wr(b + 74, 0, 0, 0, data[3]);
    frames.wr(b + 90, 0, 1, 2, data[2]);
    frames.rd(b + 120, 0, 1, 0);
    run_out();

    seen = received_data(0, read_start(b + 40), 1'b0);
    for (int ui = 0; ui < 8; ui++)
      if ((seen[32*ui+:32] ^ data[0][32*ui+:32]) !== group2)
        fail($sformatf("read eye: UI %0d differs by %h", ui, seen[32*ui+:32] ^ data[0][32*ui+:32]));
    check_data("read inside its eye", received_data(0, read_start(b + 120), 1'b0), data[0]);
    seen = u_model.backdoor_read(0, 1, 9, 1).data;
    for (int ui = 0; ui < 8; ui++)
      if ((seen[32*ui+:32] ^ data[1][32*ui+:32]) !== group4)
        fail($sformatf("write eye: UI %0d differs by %h", ui, seen[32*ui+:32] ^ data[1][32*ui+:32]
             ));
    if (u_model.backdoor_read(0, 1, 9, 2).data !== data[2])
      fail("write inside its eye stored wrong data");
    seen = u_model.backdoor_read(0, 0, 5, 0).data;
    for (int ui = 0; ui < 8; ui++)
      if ((seen[32*ui+:32] ^ data[3][32*ui+:32]) !== group4)
        fail($sformatf(
             "training write: UI %0d differs by %h", ui, seen[32*ui+:32] ^ data[3][32*ui+:32]));
  endtask

  // Off-eye reads received low with read DBI on: every group off its eye,
  // then T2 with the DBI2 pin, then DBI2 alone off an eye of its own. The device
  // still drives DBIac pins, which we mirror from the MRS reset.
  task automatic case_deskew_read_stuck();
    logic [255:0] data[3];
    logic [15:0] ecc[3];
    longint b = BASE;
    longint reads[3];
    logic [31:0] previous;
    logic [3:0] previous_dbi;
    phy_delay_t delay = '0;
    logic [31:0] low_dq[3];
    logic [3:0] low_dbi[3];
    logic [1:0] low_ecc[3];
    foreach (data[i]) begin
      data[i] = random_burst();
      ecc[i]  = 16'($urandom());
      u_model.backdoor_write(0, 1, 9, i, make_burst(data[i], ecc[i]));
    end
    u_model.set_read_eye_stuck(1'b1);
    for (int group = 0; group < 6; group++) u_model.set_read_eye(0, group, 40, 90);
    u_model.set_dbi_eye(0, 2, 0, 255, 70, 90);
    reads = '{b + 40, b + 80, b + 120};

    // Pins each read should lose
    low_dq  = '{32'hFFFF_FFFF, 32'h0000_E0E0, 32'h0};
    low_dbi = '{4'b1111, 4'b0111, 4'b0100};
    low_ecc = '{2'b11, 2'b00, 2'b00};
    foreach (delay.rd_code[group]) delay.rd_code[group] = 30;
    delay_plan[0][0] = delay;
    foreach (delay.rd_code[group]) delay.rd_code[group] = 60;
    delay.rd_code[2] = 30;
    delay_plan[0][(b+65)/3] = delay;
    delay.rd_code[2] = 60;
    delay_plan[0][(b+105)/3] = delay;

    frames.mrs(b, 0, 8'h01);
    frames.act(b + 20, 0, 1, 9);
    foreach (reads[i]) frames.rd(reads[i], 0, 1, i);
    frames.pre(2 * (b + 140), 0, 1);
    run_out();

    previous = '0;
    previous_dbi = '0;
    foreach (reads[i]) begin
      longint start = read_start(reads[i]);
      for (int ui = 0; ui < 8; ui++) begin
        logic [31:0] pins = data[i][32*ui+:32];
        logic [3:0] dbi = '0;
        logic [1:0] ecc_pins = ecc[i][2*ui+:2];
        for (int lane = 0; lane < 4; lane++) begin
          int changes = $countones(pins[8*lane+:8] ^ previous[8*lane+:8]);
          if (changes > 4 || (changes == 4 && previous_dbi[lane])) begin
            dbi[lane] = 1'b1;
            pins[8*lane+:8] = ~pins[8*lane+:8];
          end
        end
        previous = pins;
        previous_dbi = dbi;
        if (!received[0].exists(start + ui)) begin
          fail($sformatf("read %0d UI %0d not received", i, start + ui));
          continue;
        end
        if (received[0][start+ui].dq !== (pins & ~low_dq[i]) ||
            received[0][start+ui].dbi !== (dbi & ~low_dbi[i]) ||
            received[0][start+ui].ecc !== (ecc_pins & ~low_ecc[i]))
          fail($sformatf(
               "read %0d UI %0d: pins %h DBI %b ECC %b, want %h DBI %b ECC %b",
               i,
               ui,
               received[0][start+ui].dq,
               received[0][start+ui].dbi,
               received[0][start+ui].ecc,
               pins & ~low_dq[i],
               dbi & ~low_dbi[i],
               ecc_pins & ~low_ecc[i]
               ));
      end
    end
    if (received_data(0, read_start(reads[0]), 1'b1) === data[0])
      fail("every group off its eye, and DBI decode still gives the stored data");
  endtask

  // Phase detector sweep in WDQS-to-CK mode, one code per frame
  task automatic case_derr_wdqs();
    localparam int STEPS = 26;
    longint b = BASE;
    longint first = (b + 20) / 3;
    u_model.set_wdqs_edge(0, 100);
    u_model.set_wdqs_edge(1, 40);
    frames.mrs(b, 8, 8'h08);
    for (int step = 0; step < STEPS; step++) begin
      for (int pc = 0; pc < 2; pc++) begin
        phy_delay_t delay = '0;
        delay.wdqs_code = 8'(10 * step);
        delay.wdqs_run = (step == 5) ? 3'b010 : 3'b111;
        delay_plan[pc][first+step] = delay;
      end
    end
    for (int pc = 0; pc < 2; pc++) delay_plan[pc][first+STEPS] = '0;
    frames.mrs(b + 120, 8, 8'h00);
    run_out();
    foreach (derr_seen[pc, index]) begin
      logic early = (index >= first && index < first + STEPS) &&
          (10 * (index - first)) < ((pc == 0) ? 100 : 40);
      logic [2:0] expected = (index == first + 5) ? {1'b0, early, 1'b0} : {3{early}};
      if (derr_seen[pc][index] !== expected)
        fail($sformatf(
             "PC%0d frame %0d: DERR %b, expected %b", pc, index, derr_seen[pc][index], expected));
    end
  endtask

  // Random banks, rows and columns on both PCs with DBI and DPAR on, spaced
  // so that every timing is met, checked against a reference memory
  task automatic case_legal_random();
    localparam int OPERATIONS = 100;
    localparam longint PERIOD = 120;
    logic [255:0] reference[longint];
    logic [255:0] expected_read[$];
    longint read_pc[$];
    longint read_ck[$];
    int hits = 0;
    longint b = BASE;
    u_model.set_storage_init(1'b0, 1);
    frames.mrs(b, 0, 8'h33);
    for (int op = 0; op < OPERATIONS; op++) begin
      for (int pc = 0; pc < 2; pc++) begin
        longint start = b + 40 + PERIOD * op + 60 * pc;
        int bank = 9 * $urandom_range(7);
        int row = $urandom_range(3) << 12;
        bit auto_pre = $urandom_range(1);
        frames.act(start, pc, bank, row);
        for (int slot = 0; slot < 3; slot++) begin
          int col = $urandom_range(7) << 2;
          longint key = (longint'(pc) << 32) | (longint'(bank) << 20) | (longint'(row) << 5) | col;
          bit last = (slot == 2) && auto_pre;
          if ($urandom_range(1)) begin
            logic [255:0] data = random_burst();
            frames.wr(start + 20 + 20 * slot, pc, bank, col, data, '0, last);
            reference[key] = data;
          end else begin
            frames.rd(start + 20 + 20 * slot, pc, bank, col, last);
            expected_read.push_back(reference.exists(key) ? reference[key] : '0);
            hits += int'(reference.exists(key));
            read_pc.push_back(pc);
            read_ck.push_back(start + 20 + 20 * slot);
          end
        end
        if (!auto_pre) frames.pre(2 * (start + 93), pc, bank);
      end
    end
    run_out();
    $display("legal_random: %0d bursts written, %0d reads compared, %0d of them to written bursts",
             reference.size(), expected_read.size(), hits);
    foreach (expected_read[i])
      check_data($sformatf("read %0d of PC%0d at CK %0d", i, read_pc[i], read_ck[i]), received_data(
                 int'(read_pc[i]), read_start(read_ck[i]), 1'b1), expected_read[i]);
  endtask

  // Self-refresh freezes the refresh obligations and, when long enough,
  // clears RAA; a short one keeps it
  task automatic case_legal_self_refresh();
    timing_t t = default_timing();
    longint  b = BASE;
    t.refi = 1000;
    u_model.set_timing(t);
    u_model.set_device_rfm(1'b1, 1'b0);
    u_model.set_raasrf(100);
    act_pre_cycles(0, 3, b + 20, 1);
    frames.pde(b + 100, 1'b1);
    frames.pdx(b + 150);
    frames.pde(b + 600, 1'b1);
    frames.pdx(b + 2000);
    frames.note(2 * (b + 2900));
    run_to_ck(b + 160);
    if (u_model.raa_count(0, 3) != 1) fail("a self-refresh shorter than tRAASRF cleared RAA");
    run_to_ck(b + 2010);
    if (u_model.raa_count(0, 3) != 0) fail("a self-refresh of tRAASRF kept RAA");
    if (u_model.refresh_debt(0, 0) != 0) fail("obligations grew during self-refresh");
    // 578 CK of the first tREFI passed outside self-refresh, so the first
    // obligation falls 422 CK after the second exit, at CK 2462
    run_to_ck(2450);
    if (u_model.refresh_debt(0, 0) != 0) fail("obligation added early after self-refresh");
    run_out();
    if (u_model.refresh_debt(0, 0) != 1 || u_model.refresh_debt(1, 3) != 1)
      fail($sformatf("debt %0d after one tREFI outside self-refresh", u_model.refresh_debt(0, 0)));
  endtask

  // Small build: the SID pins are don't care, so bank 16 * s + b is bank b
  task automatic case_legal_small();
    logic [255:0] data = random_burst();
    longint b = BASE;
    if (SID_BITS != 0) $fatal(1, "legal_small needs SID_BITS 0");
    for (int ba = 0; ba < 16; ba++) frames.refpb(b + 12 * ba, 0, 16 * (ba % 4) + ba);
    frames.act(b + 200, 0, 50, 4);
    frames.wr(b + 220, 0, 2, 6, data);
    frames.rd(b + 240, 0, 34, 6);
    frames.rd(b + 244, 0, 18, 6);
    run_out();
    if (u_model.refresh_debt(0, 0) != -1)
      fail($sformatf("SID0 debt %0d", u_model.refresh_debt(0, 0)));
    if (u_model.refresh_round_mask(0, 0) != '0) fail("round not complete");
    check_data("bank 2 through SID pins 2", received_data(0, read_start(b + 240), 1'b0), data);
    check_data("bank 2 through SID pins 1", received_data(0, read_start(b + 244), 1'b0), data);
  endtask

  // Never-written bursts read zero or a seeded value
  task automatic case_storage_init();
    longint b = BASE;
    burst_t first;
    burst_t second;
    u_model.set_storage_init(1'b1, 7);
    first = u_model.backdoor_read(0, 3, 77, 4);
    u_model.set_storage_init(1'b1, 8);
    second = u_model.backdoor_read(0, 3, 77, 4);
    if (first.data === second.data) fail("two seeds gave the same content");
    if (first.data === '0) fail("random content is zero");
    frames.act(b + 20, 0, 3, 77);
    frames.rd(b + 40, 0, 3, 4);
    frames.rd(b + 44, 0, 3, 5);
    run_to_ck(b + 42);
    u_model.set_storage_init(1'b0, 8);
    run_out();
    check_data("random fill", received_data(0, read_start(b + 40), 1'b0), second.data);
    if (received_ecc(0, read_start(b + 40)) !== second.ecc) fail("random fill ECC differs");
    check_data("zero fill", received_data(0, read_start(b + 44), 1'b0), '0);
    if (u_model.backdoor_written(0, 3, 77, 4)) fail("a read marked the burst written");
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    foreach (expected_count[i]) expected_count[i] = 0;
    for (int pc = 0; pc < 2; pc++) phy_delay[pc] = '0;
    drive_frame(0, 1'b1);
    if (!$value$plusargs("CASE=%s", case_name)) $fatal(1, "no +CASE given");
    @(posedge clk);
    case (case_name)
      "legal_rw": case_legal_rw();
      "legal_dbi": case_legal_dbi();
      "legal_refresh": case_legal_refresh();
      "legal_rfm": case_legal_rfm();
      "pairing_legal": case_pairing_legal();
      "pairing_act": case_pairing("act");
      "pairing_preab": case_pairing("preab");
      "pairing_prepb": case_pairing("prepb");
      "pairing_refab": case_pairing("refab");
      "pairing_refpb": case_pairing("refpb");
      "pairing_rfmab": case_pairing("rfmab");
      "pairing_rfmpb": case_pairing("rfmpb");
      "pairing_pde": case_pairing("pde");
      "pairing_sre": case_pairing("sre");
      "pairing_pdx": case_pairing("pdx");
      "pairing_srx": case_pairing("srx");
      "tras_legal": case_tras(1'b1);
      "tras_early": case_tras(1'b0);
      "trp_rise_legal": case_trp(1'b0, 1'b1);
      "trp_rise_early": case_trp(1'b0, 1'b0);
      "trp_fall_legal": case_trp(1'b1, 1'b1);
      "trp_fall_early": case_trp(1'b1, 1'b0);
      "tfaw_legal": case_tfaw(1'b1);
      "tfaw_early": case_tfaw(1'b0);
      "rrefd_legal": case_rrefd("legal");
      "rrefd_act": case_rrefd("act");
      "rrefd_refpb": case_rrefd("refpb");
      "parity_enabled": case_ca_parity("enabled");
      "parity_tmod": case_ca_parity("tmod");
      "parity_off": case_ca_parity("off");
      "parity_disable": case_ca_parity("disable");
      "parity_txp": case_ca_parity("txp");
      "parity_txs": case_ca_parity("txs");
      "inject": case_inject();
      "deskew": case_deskew();
      "deskew_read_stuck": case_deskew_read_stuck();
      "derr_wdqs": case_derr_wdqs();
      "storage_init": case_storage_init();
      "rs_vectors": case_rs_vectors();
      "legal_small": case_legal_small();
      "legal_random": case_legal_random();
      "legal_self_refresh": case_legal_self_refresh();
      default: begin
        if (case_name.substr(0, 6) == "timing_")
          case_timing(case_name.substr(7, case_name.len() - 1));
        else if (case_name.substr(0, 5) == "state_")
          case_state(case_name.substr(6, case_name.len() - 1));
        else if (case_name.substr(0, 7) == "refresh_")
          case_refresh(case_name.substr(8, case_name.len() - 1));
        else if (case_name.substr(0, 4) == "data_")
          case_data(case_name.substr(5, case_name.len() - 1));
        else $fatal(1, "unknown case %s", case_name);
      end
    endcase
    check_counts();
    if (failures == 0) $display("TEST PASSED %s", case_name);
    else $error("TEST FAILED %s with %0d failures", case_name, failures);
    $finish;
  end

endmodule
