// chw_wdp against a bus-order model of WL placement, DBIac, ECC and DPAR,
// with training pattern bursts among the queue's writes
module tb_wdp;

  import chw_pkg::*;
  import dp_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 40000;
  localparam int ROWS = 64;
  localparam int PHASE_CYCLES = 400;
  localparam int WL_SET[10] = '{4, 5, 6, 7, 8, 9, 16, 17, 18, 31};

  typedef struct {
    logic [DQ_BITS-1:0]  dq;
    logic [ECC_BITS-1:0] ecc;
    bit                  train;
  } ui_expect_t;

  typedef struct {
    bit busy;
    int row;
    int stage_cycle;
    int bursts_left;
    bit half_done[2];
  } slot_model_t;

  logic clk;
  logic rst_n;
  timing_t cfg_timing;
  dp_cfg_t cfg_dp;
  logic txq_wdp_stage_valid;
  win_t txq_wdp_stage_slot;
  qidx_t txq_wdp_stage_row;
  logic wdp_axi_wbuf_rd_en;
  qidx_t wdp_axi_wbuf_rd_row;
  logic [AXI_DATA_BITS-1:0] axi_wdp_wbuf_rd_data;
  pc_grants_t pack_pc_grants;
  logic dram_reset_n;
  phy_wr_t phy_wr;
  logic wdp_busy;

  codeword_t words[$];
  int row_word[ROWS][2];
  slot_model_t slots[WINDOW_DEPTH];
  ui_expect_t expected[longint];
  dbi_model model;
  int cycle;
  int errors;
  int bursts_granted;
  int ui_seen;
  int ui_dropped;
  int double_grant_cycles;
  int spill_bursts;
  int resets;
  int train_bursts;
  int wl;

  chw_wdp u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_timing          (cfg_timing),
      .cfg_dp              (cfg_dp),
      .txq_wdp_stage_valid (txq_wdp_stage_valid),
      .txq_wdp_stage_slot  (txq_wdp_stage_slot),
      .txq_wdp_stage_row   (txq_wdp_stage_row),
      .wdp_axi_wbuf_rd_en  (wdp_axi_wbuf_rd_en),
      .wdp_axi_wbuf_rd_row (wdp_axi_wbuf_rd_row),
      .axi_wdp_wbuf_rd_data(axi_wdp_wbuf_rd_data),
      .pack_pc_grants      (pack_pc_grants),
      .dram_reset_n        (dram_reset_n),
      .phy_wr              (phy_wr),
      .wdp_busy            (wdp_busy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  // Write buffer, one cycle read latency
  always @(posedge clk) begin
    if (wdp_axi_wbuf_rd_en) begin
      int row;
      row = int'(wdp_axi_wbuf_rd_row);
      for (int half = 0; half < 2; half++) begin
        axi_wdp_wbuf_rd_data[half*256+:256] <= words[row_word[row][half]].dq;
      end
    end
  end

  // Pins against the model, UI by UI in bus order
  task automatic check_frame();
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      longint index;
      index = longint'(cycle) * UI_PER_CYCLE + ui;
      if (expected.exists(index)) begin
        logic [DQ_BITS-1:0] pins;
        logic [DBI_BITS-1:0] dbi;
        logic [ECC_BITS-1:0] ecc;
        logic dpar;
        model.encode(expected[index].dq, cfg_dp.wr_dbi, pins, dbi);
        ecc  = cfg_dp.ecc ? expected[index].ecc : '0;
        dpar = cfg_dp.wr_dpar && ((^pins) ^ (^dbi) ^ (^ecc));
        expected.delete(index);
        ui_seen++;
        if (phy_wr.valid[ui] !== 1'b1 || phy_wr.dq[ui] !== pins || phy_wr.dbi[ui] !== dbi
            || phy_wr.ecc[ui] !== ecc || phy_wr.dpar[ui] !== dpar) begin
          errors++;
          $error(
              "cycle %0d UI %0d: valid %b dq %h dbi %h ecc %h dpar %b, expected dq %h dbi %h ecc %h dpar %b",
              cycle, ui, phy_wr.valid[ui], phy_wr.dq[ui], phy_wr.dbi[ui], phy_wr.ecc[ui],
              phy_wr.dpar[ui], pins, dbi, ecc, dpar);
        end
      end else if (phy_wr.valid[ui] !== 1'b0 || phy_wr.dq[ui] !== '0 || phy_wr.dbi[ui] !== '0) begin
        errors++;
        $error("cycle %0d UI %0d: unexpected write data (valid %b)", cycle, ui, phy_wr.valid[ui]);
      end
    end
  endtask

  // Grant one burst of a window slot in column slot c of this broadcast
  function automatic col_grant_t grant_burst(input int slot, input int column_slot);
    col_grant_t grant;
    int half;
    int start_ck;
    codeword_t word;
    grant = '0;
    half = slots[slot].half_done[0] ?
        1 : (slots[slot].half_done[1] ? 0 : int'($urandom_range(0, 1)));
    slots[slot].half_done[half] = 1'b1;
    slots[slot].bursts_left--;
    grant.valid = 1'b1;
    grant.req.cmd = COL_WR;
    grant.req.col = col_t'({$urandom_range(0, 15), half[0]});
    grant.slot = cslot_t'(column_slot);
    grant.win_slot = win_t'(slot);
    grant.last = (slots[slot].bursts_left == 0);
    if (grant.last) slots[slot].busy = 1'b0;

    // The burst starts at CK 3 (b + 1) + c + WL
    start_ck = CK_PER_CYCLE * (cycle + 1) + column_slot + wl;
    word = words[row_word[slots[slot].row][half]];
    for (int ui = 0; ui < BURST_UI; ui++) begin
      longint index;
      index = longint'(start_ck) * UI_PER_CK + ui;
      if (expected.exists(index)) $fatal(1, "testbench placed two bursts on UI %0d", index);
      expected[index] = '{word.dq[ui], word.ecc[ui], 1'b0};
    end
    if ((column_slot + wl) % CK_PER_CYCLE == 2) spill_bursts++;
    bursts_granted++;
    return grant;
  endfunction

  // A training WR: pattern A (tag half 0) has bytes 00, 0F, FF repeating
  // over the UI on DQ and (ui + pin) & 1 on ECC pin 32..33, pattern B the
  // inverse
  function automatic col_grant_t grant_train(input int column_slot);
    col_grant_t grant;
    int start_ck;
    bit pattern_b;
    pattern_b = 1'($urandom_range(0, 1));
    grant = '0;
    grant.valid = 1'b1;
    grant.req.cmd = COL_WR;
    grant.req.col = col_t'({$urandom_range(0, 15), pattern_b});
    grant.slot = cslot_t'(column_slot);
    grant.win_slot = win_t'($urandom_range(0, WINDOW_DEPTH - 1));
    grant.tag.dest = TAG_TRAIN;
    grant.tag.index = qidx_t'($urandom_range(0, 63));
    grant.tag.half = pattern_b;
    start_ck = CK_PER_CYCLE * (cycle + 1) + column_slot + wl;
    for (int ui = 0; ui < BURST_UI; ui++) begin
      longint index;
      logic [DQ_BITS-1:0] dq;
      logic [ECC_BITS-1:0] ecc;
      index = longint'(start_ck) * UI_PER_CK + ui;
      if (expected.exists(index)) $fatal(1, "testbench placed two bursts on UI %0d", index);
      case (ui % 3)
        0: dq = 32'h0000_0000;
        1: dq = 32'h0f0f_0f0f;
        default: dq = 32'hffff_ffff;
      endcase
      ecc = (ui % 2 == 0) ? 2'b10 : 2'b01;
      if (pattern_b) begin
        dq  = ~dq;
        ecc = ~ecc;
      end
      expected[index] = '{dq, ecc, 1'b1};
    end
    if ((column_slot + wl) % CK_PER_CYCLE == 2) spill_bursts++;
    bursts_granted++;
    train_bursts++;
    return grant;
  endfunction

  // One cycle of the txq and slot_pack stand-in
  task automatic drive_cycle(input bit traffic, input int grant_percent);
    int granted;
    txq_wdp_stage_valid = 1'b0;
    pack_pc_grants = '0;
    granted = 0;

    // This PC owns the column slots on even CK of the frame
    for (int c = 0; c < CK_PER_CYCLE; c++) begin
      if (((CK_PER_CYCLE * (cycle + 1) + c) % 2) != 0) continue;
      if (traffic && $urandom_range(0, 99) < grant_percent) begin
        int candidates[$];
        for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
          if (slots[slot].busy && slots[slot].stage_cycle < cycle && slots[slot].bursts_left > 0) begin
            candidates.push_back(slot);
          end
        end
        if (candidates.size() != 0) begin
          int pick;
          pick = candidates[$urandom_range(0, candidates.size()-1)];
          pack_pc_grants.col[granted] = grant_burst(pick, c);
          granted++;
        end else if ($urandom_range(0, 3) == 0) begin
          pack_pc_grants.col[granted] = grant_train(c);
          granted++;
        end else if ($urandom_range(0, 3) == 0) begin
          pack_pc_grants.col[granted] = '0;
          pack_pc_grants.col[granted].valid = 1'b1;
          pack_pc_grants.col[granted].req.cmd = COL_RD;
          pack_pc_grants.col[granted].slot = cslot_t'(c);
          granted++;
        end
      end
    end
    if (granted == 2) begin
      double_grant_cycles++;
      if ($urandom_range(0, 1) == 1) begin
        col_grant_t swap;
        swap = pack_pc_grants.col[0];
        pack_pc_grants.col[0] = pack_pc_grants.col[1];
        pack_pc_grants.col[1] = swap;
      end
    end

    // A slot may be staged again from the broadcast of its last burst on
    if (traffic && $urandom_range(0, 2) != 0) begin
      for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
        if (!slots[slot].busy) begin
          slots[slot].busy = 1'b1;
          slots[slot].row = $urandom_range(0, ROWS - 1);
          slots[slot].stage_cycle = cycle;
          slots[slot].bursts_left = ($urandom_range(0, 4) == 0) ? 1 : 2;
          slots[slot].half_done = '{1'b0, 1'b0};
          txq_wdp_stage_valid = 1'b1;
          txq_wdp_stage_slot = win_t'(slot);
          txq_wdp_stage_row = qidx_t'(slots[slot].row);
          break;
        end
      end
    end
  endtask

  // Controller reset under traffic: bursts in flight and staged data are
  // dropped and the write DBIac state clears
  task automatic reset_in_traffic();
    @(negedge clk);
    check_frame();
    rst_n = 1'b0;
    txq_wdp_stage_valid = 1'b0;
    pack_pc_grants = '0;
    ui_dropped += expected.size();
    expected.delete();
    foreach (slots[slot]) slots[slot].busy = 1'b0;
    model.clear();
    resets++;
    @(negedge clk);
    rst_n = 1'b1;

    // Staging in the first cycle after the reset
    drive_cycle(1'b1, 100);
  endtask

  task automatic run_phase(input int latency, input int grant_percent, input bit with_reset);
    wl = latency;
    cfg_timing.wl = CK_TIMER_BITS'(latency);
    cfg_dp.wr_dbi = $urandom_range(0, 3) != 0;
    cfg_dp.wr_dpar = $urandom_range(0, 1);
    cfg_dp.ecc = $urandom_range(0, 3) != 0;
    for (int i = 0; i < PHASE_CYCLES; i++) begin
      if (with_reset && i == PHASE_CYCLES / 2) begin
        reset_in_traffic();
      end else begin
        @(negedge clk);
        check_frame();
        drive_cycle(1'b1, grant_percent);
      end
    end

    // Finish open requests, then drain
    while (slots[0].busy || slots[1].busy || slots[2].busy || slots[3].busy) begin
      @(negedge clk);
      check_frame();
      drive_cycle(1'b0, 100);
      for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
        if (slots[slot].busy && slots[slot].bursts_left > 0) begin
          for (int c = 0; c < CK_PER_CYCLE; c++) begin
            if (((CK_PER_CYCLE * (cycle + 1) + c) % 2) == 0 && !pack_pc_grants.col[0].valid
                && slots[slot].stage_cycle < cycle) begin
              pack_pc_grants.col[0] = grant_burst(slot, c);
              break;
            end
          end
        end
      end
    end
    do begin
      @(negedge clk);
      check_frame();
      drive_cycle(1'b0, 0);
    end while (wdp_busy || expected.size() != 0);
    repeat (3) begin
      @(negedge clk);
      check_frame();
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    bursts_granted = 0;
    ui_seen = 0;
    ui_dropped = 0;
    double_grant_cycles = 0;
    spill_bursts = 0;
    resets = 0;
    train_bursts = 0;
    model = new();
    load_codewords("dv/tests/cases/rs_vectors.txt", words);
    for (int row = 0; row < ROWS; row++) begin
      for (int half = 0; half < 2; half++)
      row_word[row][half] = $urandom_range(0, words.size() - 1);
    end
    foreach (slots[slot])
    slots[slot] = '{
        busy: 1'b0,
        row: 0,
        stage_cycle: 0,
        bursts_left: 0,
        half_done: '{1'b0, 1'b0}
    };
    cfg_timing = '0;
    cfg_dp = '0;
    txq_wdp_stage_valid = 1'b0;
    txq_wdp_stage_slot = '0;
    txq_wdp_stage_row = '0;
    pack_pc_grants = '0;
    dram_reset_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    dram_reset_n = 1'b1;

    foreach (WL_SET[i]) begin
      run_phase(WL_SET[i], (i % 3 == 0) ? 100 : 70, i % 4 == 2);

      // DRAM reset clears the write DBI state
      if (i % 4 == 1) begin
        @(negedge clk);
        dram_reset_n = 1'b0;
        model.clear();
        @(negedge clk);
        dram_reset_n = 1'b1;
      end
    end

    if (resets == 0) begin
      errors++;
      $error("coverage: no reset under traffic");
    end
    if (ui_seen + ui_dropped != bursts_granted * BURST_UI) begin
      errors++;
      $error("%0d bursts granted, %0d UI driven and %0d dropped by reset", bursts_granted, ui_seen,
             ui_dropped);
    end
    if (train_bursts == 0) begin
      errors++;
      $error("coverage: no training burst");
    end
    if (double_grant_cycles == 0 || spill_bursts == 0) begin
      errors++;
      $error("coverage: %0d double grants, %0d bursts across a frame", double_grant_cycles,
             spill_bursts);
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d bursts (%0d training), %0d double grants, %0d across a frame",
               bursts_granted, train_bursts, double_grant_cycles, spill_bursts);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
