// chw_rdp against a device and PHY model: RL placement of the read enables,
// read DBIac with its reset events, DPAR, SEV, RS decode and tag routing,
// with the ECC pins of training reads
module tb_rdp;

  import chw_pkg::*;
  import dp_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 60000;
  localparam int PHY_RD_LATENCY = 2;
  localparam int EVENT_LATENCY = 3;
  localparam int EVENT_DEPTH = 4;
  localparam int ROB_LATENCY = PHY_RD_LATENCY + 2;
  localparam int PHASE_CYCLES = 400;
  localparam int NUM_PHASES = 12;
  localparam int RL_SET[NUM_PHASES] = '{16, 17, 18, 4, 5, 6, 7, 31, 63, 16, 17, 18};
  localparam int STORM_PHASE = NUM_PHASES - 1;
  localparam int BANKS = MAX_BANKS;
  localparam int ROWS = 64;
  localparam int READ_CLASSES = 6;

  typedef int class_counts_t[READ_CLASSES];

  typedef struct {
    read_tag_t tag;
    dram_line_t line;
    int vector;
    bit wrong_dbi;
    bit dbi_unchecked;
    bit wrong_dpar;
    logic [SEV_BITS-1:0] sev;
    longint last_ui;
  } burst_t;

  typedef struct {
    logic [DQ_BITS-1:0] dq;
    logic [DBI_BITS-1:0] dbi;
    logic [ECC_BITS-1:0] ecc;
    logic [SEV_BITS-1:0] sev;
    logic dpar;
  } bus_ui_t;

  typedef struct {
    bit open;
    bit has_half[2];
    burst_dq_t data[2];
    line_halves_t poison;
    int bursts_left;
    logic first_half;
    longint last_cycle;
  } line_model_t;

  typedef struct {
    qidx_t index;
    logic half;
    burst_dq_t data;
    burst_ecc_t ecc;
    bit flag;
  } half_expect_t;

  logic clk;
  logic rst_n;
  timing_t cfg_timing;
  dp_cfg_t cfg_dp;
  pc_grants_t pack_pc_grants;
  logic [UI_PER_CYCLE-1:0] phy_rd_en;
  phy_rd_t phy_rd;
  logic rdp_axi_rob_valid;
  qidx_t rdp_axi_rob_row;
  logic [AXI_DATA_BITS-1:0] rdp_axi_rob_data;
  line_halves_t rdp_axi_rob_poison;
  logic rdp_fill_valid;
  qidx_t rdp_fill_row;
  logic rdp_fill_half;
  logic [BURST_BYTES*8-1:0] rdp_fill_data;
  logic rdp_fill_uncorrectable;
  logic rdp_train_valid;
  qidx_t rdp_train_index;
  logic [BURST_BYTES*8-1:0] rdp_train_data;
  burst_ecc_t rdp_train_ecc;
  logic rdp_train_error;
  logic dbi_state_reset;
  rd_events_t rdp_csr_events;
  logic rdp_busy;

  vector_t vectors[$];
  dbi_model device_dbi;
  bit after_training;  // the last burst on the bus was a training read
  bit device_reset_pending;
  row_t open_row[BANKS];
  line_model_t lines[ROWS];
  int open_lines[$];
  bit enable_expected[longint];
  bus_ui_t bus[longint];
  rd_events_t event_arrivals[longint][$];
  rd_events_t event_queue[$];
  int merged_reports;
  int double_counts;
  int events_expected[READ_CLASSES];
  int events_seen[READ_CLASSES];
  int two_lines_in_cycle;
  half_expect_t fill_expected[$];
  half_expect_t train_expected[$];
  int cycle;
  int rl;
  int errors;
  int bursts;
  int rob_lines;
  int fills;
  int trains;
  int double_finish_cycles;
  int rob_pairs_in_cycle;
  int corrected_seen;
  int uncorrectable_seen;
  int dbi_events;
  int dpar_events;
  int sev_events;
  int turnaround_resets;
  int max_completion_count;
  int one_half_poisoned;
  int next_rmw_index;
  int pressure_step;
  int resets;
  int max_half_count;
  bit pressure;
  bit storm;
  int storm_step;

  chw_rdp #(
      .SID_BITS(2)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_timing            (cfg_timing),
      .cfg_dp                (cfg_dp),
      .pack_pc_grants        (pack_pc_grants),
      .phy_rd_en             (phy_rd_en),
      .phy_rd                (phy_rd),
      .rdp_axi_rob_valid     (rdp_axi_rob_valid),
      .rdp_axi_rob_row       (rdp_axi_rob_row),
      .rdp_axi_rob_data      (rdp_axi_rob_data),
      .rdp_axi_rob_poison    (rdp_axi_rob_poison),
      .rdp_fill_valid        (rdp_fill_valid),
      .rdp_fill_row          (rdp_fill_row),
      .rdp_fill_half         (rdp_fill_half),
      .rdp_fill_data         (rdp_fill_data),
      .rdp_fill_uncorrectable(rdp_fill_uncorrectable),
      .rdp_train_valid       (rdp_train_valid),
      .rdp_train_index       (rdp_train_index),
      .rdp_train_data        (rdp_train_data),
      .rdp_train_ecc         (rdp_train_ecc),
      .rdp_train_error       (rdp_train_error),
      .dbi_state_reset       (dbi_state_reset),
      .rdp_csr_events        (rdp_csr_events),
      .rdp_busy              (rdp_busy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  // What the device returns for a burst, decoded as the decoder should
  function automatic burst_dq_t expected_data(input burst_t burst);
    if (burst.tag.dest == TAG_TRAIN || !cfg_dp.ecc) return vectors[burst.vector].dq;
    return vectors[burst.vector].message;
  endfunction

  function automatic bit expected_uncorrectable(input burst_t burst);
    return cfg_dp.ecc && burst.tag.dest != TAG_TRAIN && vectors[burst.vector].status == 2;
  endfunction

  function automatic bit expected_corrected(input burst_t burst);
    return cfg_dp.ecc && burst.tag.dest != TAG_TRAIN && vectors[burst.vector].status == 1;
  endfunction

  // Device: bursts leave in command order from CK 3 (b + 1) + c + RL, with
  // DBIac over the bus and its resets, DPAR and SEV
  function automatic void device_read(input col_grant_t grant, input bit dbi_reset);
    burst_t burst;
    longint start_ui;
    vector_t vector;
    int wrong_ui;
    burst.tag = grant.tag;
    burst.line = '{
        row: open_row[grant.req.bank],
        bank: grant.req.bank,
        col_pair: grant.req.col[COL_BITS-1:1]
    };
    burst.vector = $urandom_range(0, vectors.size() - 1);
    if ($urandom_range(0, 1) == 0) burst.vector = $urandom_range(0, 49);
    burst.wrong_dbi = cfg_dp.rd_dbi && ($urandom_range(0, 19) == 0);
    burst.wrong_dpar = cfg_dp.rd_dpar && ($urandom_range(0, 19) == 0);
    burst.sev = ($urandom_range(0, 15) == 0) ? SEV_BITS'($urandom_range(1, 3)) : '0;
    vector = vectors[burst.vector];
    start_ui = (longint'(CK_PER_CYCLE) * (cycle + 1) + grant.slot + rl) * UI_PER_CK;
    burst.last_ui = start_ui + BURST_UI - 1;
    wrong_ui = $urandom_range(0, BURST_UI - 1);

    // After a training read the first UI of a host read that does not start
    // from a cleared state goes unchecked
    burst.dbi_unchecked = burst.wrong_dbi && wrong_ui == 0 && after_training && !dbi_reset &&
        grant.tag.dest != TAG_TRAIN;
    after_training = grant.tag.dest == TAG_TRAIN;

    if (dbi_reset) device_dbi.clear();
    for (int ui = 0; ui < BURST_UI; ui++) begin
      bus_ui_t pins;
      logic [DBI_BITS-1:0] wrong_lanes;
      wrong_lanes = (burst.wrong_dbi && ui == wrong_ui) ? DBI_BITS'(1 << $urandom_range(0, 3)) : '0;
      device_dbi.encode(vector.dq[ui], cfg_dp.rd_dbi, pins.dq, pins.dbi, wrong_lanes);
      if (!cfg_dp.rd_dbi) pins.dbi = DBI_BITS'($urandom);
      pins.ecc = vector.ecc[ui];
      pins.sev = (ui == wrong_ui) ? burst.sev : '0;
      pins.dpar = (^pins.dq) ^ (cfg_dp.rd_dbi && (^pins.dbi)) ^ (^pins.ecc)
          ^ (burst.wrong_dpar && ui == wrong_ui);
      if (bus.exists(start_ui + ui))
        $fatal(1, "testbench placed two bursts on UI %0d", start_ui + ui);
      bus[start_ui+ui] = pins;
      enable_expected[start_ui+ui] = 1'b1;
    end
    expect_burst(burst);
    bursts++;
  endfunction

  // Class counts are thermometer coded in the report
  function automatic event_count_t count_code(input int count);
    return (count >= 2) ? 2'b11 : event_count_t'(count);
  endfunction

  function automatic class_counts_t report_counts(input rd_events_t report);
    class_counts_t counts;
    counts[0] = $countones(report.ecc_corrected);
    counts[1] = $countones(report.ecc_uncorrectable);
    counts[2] = $countones(report.rmw_uncorrectable);
    counts[3] = $countones(report.dpar_error);
    counts[4] = $countones(report.dbi_error);
    counts[5] = $countones(report.sev_reported);
    return counts;
  endfunction

  // A report lost to a controller reset is not expected at the output
  function automatic void drop_report(input rd_events_t report);
    class_counts_t counts;
    counts = report_counts(report);
    foreach (counts[c]) events_expected[c] -= counts[c];
  endfunction

  // Two reports of one cycle in one entry, the first naming the line
  function automatic rd_events_t merge_reports(input rd_events_t first, input rd_events_t second);
    rd_events_t merged;
    class_counts_t first_counts;
    class_counts_t second_counts;
    first_counts = report_counts(first);
    second_counts = report_counts(second);
    merged = first;
    merged.ecc_corrected = count_code(first_counts[0] + second_counts[0]);
    merged.ecc_uncorrectable = count_code(first_counts[1] + second_counts[1]);
    merged.rmw_uncorrectable = count_code(first_counts[2] + second_counts[2]);
    merged.dpar_error = count_code(first_counts[3] + second_counts[3]);
    merged.dbi_error = count_code(first_counts[4] + second_counts[4]);
    merged.sev_reported = count_code(first_counts[5] + second_counts[5]);
    if (first_counts[5] == 0) merged.sev_code = second.sev_code;
    return merged;
  endfunction

  // Outputs that the burst must produce
  function automatic void expect_burst(input burst_t burst);
    longint event_cycle;
    bit logged;
    rd_events_t burst_events;
    burst_dq_t data;
    data = expected_data(burst);

    case (burst.tag.dest)
      TAG_ROB: begin
        int row;
        row = int'(burst.tag.index);
        lines[row].has_half[burst.tag.half] = 1'b1;
        lines[row].data[burst.tag.half] = data;
        lines[row].poison[burst.tag.half] = expected_uncorrectable(burst);
        if (burst.last_ui / UI_PER_CYCLE > lines[row].last_cycle) begin
          lines[row].last_cycle = burst.last_ui / UI_PER_CYCLE;
        end
      end
      TAG_RMW:
      fill_expected.push_back('{burst.tag.index, burst.tag.half, data, '0,
                              expected_uncorrectable(burst)});
      default: begin
        train_expected.push_back(
            '{burst.tag.index, burst.tag.half, data, vectors[burst.vector].ecc,
            (cfg_dp.ecc && vectors[burst.vector].status != 0) || burst.wrong_dbi || burst.wrong_dpar
            });
      end
    endcase

    // Events merge per cycle, the earlier burst naming the line
    logged = burst.tag.dest != TAG_TRAIN;
    burst_events = '0;
    if (logged) begin
      burst_events.ecc_corrected = count_code(expected_corrected(burst));
      burst_events.ecc_uncorrectable =
          count_code(burst.tag.dest == TAG_ROB && expected_uncorrectable(burst));
      burst_events.rmw_uncorrectable =
          count_code(burst.tag.dest == TAG_RMW && expected_uncorrectable(burst));
      burst_events.dpar_error = count_code(burst.wrong_dpar);
      burst_events.dbi_error = count_code(burst.wrong_dbi && !burst.dbi_unchecked);
      burst_events.sev_reported = count_code(burst.sev != 0);
      burst_events.sev_code = burst.sev;
    end
    begin
      class_counts_t counts;
      counts = report_counts(burst_events);
      foreach (counts[c]) events_expected[c] += counts[c];
    end
    // One report per burst with an error, queued in the cycle before it can
    // first show
    if (burst_events != '0) begin
      burst_events.line = burst.line;
      event_cycle = burst.last_ui / UI_PER_CYCLE + PHY_RD_LATENCY + EVENT_LATENCY - 1;
      event_arrivals[event_cycle].push_back(burst_events);
    end
  endfunction

  // Checks of the cycle's outputs
  task automatic check_outputs();
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      longint index;
      bit want;
      index = longint'(cycle) * UI_PER_CYCLE + ui;
      want  = enable_expected.exists(index);
      if (want) enable_expected.delete(index);
      if (phy_rd_en[ui] !== want) begin
        errors++;
        $error("cycle %0d UI %0d: read enable %b, expected %b (RL %0d)", cycle, ui, phy_rd_en[ui],
               want, rl);
      end
    end

    if (rdp_axi_rob_valid) begin
      int row;
      row = int'(rdp_axi_rob_row);
      rob_lines++;
      if (!lines[row].open || !lines[row].has_half[0] || !lines[row].has_half[1]
          || lines[row].bursts_left != 0) begin
        errors++;
        $error("cycle %0d: ROB write of row %0d before both halves were read", cycle, row);
      end else if (rdp_axi_rob_data !== {lines[row].data[1], lines[row].data[0]}
                   || rdp_axi_rob_poison !== lines[row].poison) begin
        errors++;
        $error("cycle %0d: ROB row %0d data or poison (%b, expected %b) wrong", cycle, row,
               rdp_axi_rob_poison, lines[row].poison);
      end
      if ($countones(lines[row].poison) == 1) one_half_poisoned++;
      // A line reaches the ROB when its decode ends, one cycle later when
      // another line of the same cycle went first
      if (cycle - lines[row].last_cycle < ROB_LATENCY
          || cycle - lines[row].last_cycle > ROB_LATENCY + 1) begin
        errors++;
        $error("cycle %0d: ROB row %0d written %0d cycles after its last UI", cycle, row,
               cycle - lines[row].last_cycle);
      end
      lines[row].open = 1'b0;
    end

    if (rdp_fill_valid) begin
      half_expect_t want;
      fills++;
      if (fill_expected.size() == 0) begin
        errors++;
        $error("cycle %0d: unexpected RMW fill", cycle);
      end else begin
        want = fill_expected.pop_front();
        if (rdp_fill_row !== want.index || rdp_fill_half !== want.half
            || rdp_fill_data !== want.data || rdp_fill_uncorrectable !== want.flag) begin
          errors++;
          $error(
              "cycle %0d: RMW fill row %0d half %b uncorrectable %b, expected row %0d half %b %b",
              cycle, rdp_fill_row, rdp_fill_half, rdp_fill_uncorrectable, want.index, want.half,
              want.flag);
        end
      end
    end

    if (rdp_train_valid) begin
      half_expect_t want;
      trains++;
      if (train_expected.size() == 0) begin
        errors++;
        $error("cycle %0d: unexpected training read", cycle);
      end else begin
        want = train_expected.pop_front();
        if (rdp_train_index !== want.index || rdp_train_data !== want.data
            || rdp_train_ecc !== want.ecc || rdp_train_error !== want.flag) begin
          errors++;
          $error("cycle %0d: training read %0d ECC %h error %b, expected %0d ECC %h error %b",
                 cycle, rdp_train_index, rdp_train_ecc, rdp_train_error, want.index, want.ecc,
                 want.flag);
        end
      end
    end

    begin
      rd_events_t want;
      bit room_for_two;
      want = (event_queue.size() != 0) ? event_queue[0] : '0;
      if (rdp_csr_events !== want) begin
        errors++;
        $error("cycle %0d: events %p, expected %p", cycle, rdp_csr_events, want);
      end

      // Reports leave one per cycle; two that find no room are merged
      room_for_two = event_queue.size() + (event_queue.size() != 0) <= EVENT_DEPTH - 2;
      if (event_queue.size() != 0) void'(event_queue.pop_front());
      if (event_arrivals.exists(cycle)) begin
        if (event_arrivals[cycle].size() == 2 && !room_for_two) begin
          event_queue.push_back(merge_reports(event_arrivals[cycle][0], event_arrivals[cycle][1]));
          merged_reports++;
        end else begin
          for (int i = 0; i < event_arrivals[cycle].size(); i++) begin
            event_queue.push_back(event_arrivals[cycle][i]);
          end
        end
        event_arrivals.delete(cycle);
      end
      begin
        class_counts_t counts;
        counts = report_counts(rdp_csr_events);
        foreach (counts[c]) begin
          events_seen[c] += counts[c];
          if (counts[c] > 1) double_counts++;
        end
        if (counts[0] != 0) corrected_seen++;
        if (counts[1] != 0 || counts[2] != 0) uncorrectable_seen++;
        if (counts[3] != 0) dpar_events++;
        if (counts[4] != 0) dbi_events++;
        if (counts[5] != 0) sev_events++;
      end
    end

    if (u_dut.u_route.completion_push == 2'b11) two_lines_in_cycle++;
    if (u_dut.u_route.half_count > max_half_count) max_half_count = u_dut.u_route.half_count;
    if (u_dut.u_route.completion_count > max_completion_count) begin
      max_completion_count = u_dut.u_route.completion_count;
    end
    if (u_dut.u_capture.burst_valid == 2'b11) begin
      double_finish_cycles++;
      if (u_dut.u_capture.burst_info[0].tag.dest == TAG_ROB
          && u_dut.u_capture.burst_info[1].tag.dest == TAG_ROB) begin
        rob_pairs_in_cycle++;
      end
    end
  endtask

  // PHY: returns the device's UI exactly PHY_RD_LATENCY cycles after the frame
  task automatic drive_phy();
    phy_rd = '0;
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      longint index;
      index = longint'(cycle - PHY_RD_LATENCY) * UI_PER_CYCLE + ui;
      if (bus.exists(index)) begin
        phy_rd.valid[ui] = 1'b1;
        phy_rd.dq[ui] = bus[index].dq;
        phy_rd.dbi[ui] = bus[index].dbi;
        phy_rd.ecc[ui] = bus[index].ecc;
        phy_rd.sev[ui] = bus[index].sev;
        phy_rd.dpar[ui] = bus[index].dpar;
        bus.delete(index);
      end
    end
  endtask

  // Read tag for the next burst: ROB line halves interleaved over up to four
  // open lines as the window does, RMW fills and training reads. Under
  // pressure the pattern is A0 B0 C0 D0 A1 B1 C1 D1, which ends four lines in
  // a row.
  function automatic bit next_tag(output read_tag_t tag);
    int choice;
    int row;
    bit open_new;
    tag = '0;
    choice = storm ? 0 : $urandom_range(0, 99);
    if (!pressure && choice < 12) begin
      tag = '{dest: TAG_RMW, index: qidx_t'(next_rmw_index), half: 1'($urandom)};
      next_rmw_index++;
      return 1'b1;
    end
    if (!pressure && choice < 16) begin
      tag = '{dest: TAG_TRAIN, index: qidx_t'($urandom), half: 1'($urandom)};
      return 1'b1;
    end

    if (pressure) begin
      open_new = (pressure_step < WINDOW_DEPTH);
      pressure_step = (pressure_step + 1) % (2 * WINDOW_DEPTH);
    end else begin
      open_new = (open_lines.size() == 0) ||
          (open_lines.size() < WINDOW_DEPTH && $urandom_range(0, 1) == 1);
    end

    if (open_new) begin
      row = $urandom_range(0, ROWS - 1);
      for (int tries = 0; tries < ROWS && lines[row].open; tries++) row = (row + 1) % ROWS;
      if (lines[row].open) return 1'b0;
      lines[row] = '{
          open: 1'b1,
          has_half: '{1'b0, 1'b0},
          data: '{'0, '0},
          poison: '0,
          bursts_left: 1,
          first_half: 1'($urandom),
          last_cycle: 0
      };
      open_lines.push_back(row);
      tag = '{dest: TAG_ROB, index: qidx_t'(row), half: lines[row].first_half};
      return 1'b1;
    end

    if (open_lines.size() == 0) return 1'b0;
    begin
      int pick;
      pick = pressure ? 0 : $urandom_range(0, open_lines.size() - 1);
      row  = open_lines[pick];
      open_lines.delete(pick);
      lines[row].bursts_left = 0;
      tag = '{dest: TAG_ROB, index: qidx_t'(row), half: !lines[row].first_half};
    end
    return 1'b1;
  endfunction

  // One cycle of grants. This PC owns the column slots on even CK.
  task automatic drive_grants(input bit traffic, input int read_percent);
    int granted;
    pack_pc_grants = '0;
    dbi_state_reset = 1'b0;
    granted = 0;

    // Reset events for the device DBIac state reach the next read
    if (traffic && $urandom_range(0, 199) == 0) begin
      dbi_state_reset = 1'b1;
      device_reset_pending = 1'b1;
    end

    // Row activations give the line address of later reads
    if (traffic && $urandom_range(0, 9) == 0) begin
      int bank;
      bank = $urandom_range(0, BANKS - 1);
      pack_pc_grants.row.valid = 1'b1;
      pack_pc_grants.row.req.cmd = ROW_ACT;
      pack_pc_grants.row.req.bank = bank_t'(bank);
      pack_pc_grants.row.req.row = row_t'($urandom);
    end

    for (int c = 0; c < CK_PER_CYCLE; c++) begin
      int choice;
      if (((CK_PER_CYCLE * (cycle + 1) + c) % 2) != 0) continue;
      choice = $urandom_range(0, 99);

      // A storm reads for every write-queue entry, two halves each, at the
      // full rate; the entries then take the bus for their writes
      if (storm) begin
        storm_step = (storm_step + 1) % (4 * MAX_QUEUE_DEPTH);
        choice = (storm_step < 2 * MAX_QUEUE_DEPTH) ? 0 : 99;
      end
      if (traffic && (pressure || (choice < read_percent))) begin
        read_tag_t  tag;
        col_grant_t grant;
        grant = '0;
        if (!next_tag(tag)) continue;
        grant.valid = 1'b1;
        grant.req.cmd = COL_RD;
        grant.slot = cslot_t'(c);
        grant.tag = tag;
        do begin
          grant.req.bank = bank_t'($urandom_range(0, BANKS - 1));
        end while (pack_pc_grants.row.valid && grant.req.bank == pack_pc_grants.row.req.bank);
        grant.req.col = col_t'($urandom);
        pack_pc_grants.col[granted] = grant;
        granted++;
        device_read(grant, device_reset_pending);
        device_reset_pending = 1'b0;
      end else if (traffic && !pressure && choice > 96) begin
        pack_pc_grants.col[granted].valid = 1'b1;
        pack_pc_grants.col[granted].req.cmd = COL_WR;
        pack_pc_grants.col[granted].slot = cslot_t'(c);
        granted++;
        device_reset_pending = 1'b1;
        turnaround_resets++;
      end
    end

    if (granted == 2 && $urandom_range(0, 1) == 1) begin
      col_grant_t swap;
      swap = pack_pc_grants.col[0];
      pack_pc_grants.col[0] = pack_pc_grants.col[1];
      pack_pc_grants.col[1] = swap;
    end

    // Activations are visible to reads from the next cycle on
    if (pack_pc_grants.row.valid)
      open_row[pack_pc_grants.row.req.bank] = pack_pc_grants.row.req.row;
  endtask

  task automatic step(input bit traffic, input int read_percent);
    @(negedge clk);
    check_outputs();
    drive_phy();
    drive_grants(traffic, read_percent);
  endtask

  // Controller reset under traffic. RESET_n goes low with it, so the device
  // stops driving and its DBIac state clears; reads in flight are dropped.
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    pack_pc_grants = '0;
    dbi_state_reset = 1'b0;
    phy_rd = '0;
    bus.delete();
    enable_expected.delete();
    foreach (event_arrivals[arrival]) begin
      foreach (event_arrivals[arrival][i]) drop_report(event_arrivals[arrival][i]);
    end
    foreach (event_queue[i]) drop_report(event_queue[i]);
    event_arrivals.delete();
    event_queue.delete();
    fill_expected.delete();
    train_expected.delete();
    open_lines.delete();
    pressure_step = 0;
    foreach (lines[row]) lines[row].open = 1'b0;
    device_dbi.clear();
    device_reset_pending = 1'b1;
    after_training = 1'b0;
    resets++;
    @(negedge clk);
    rst_n = 1'b1;

    // A read in the first cycle after the reset
    drive_phy();
    drive_grants(1'b1, 100);
  endtask

  task automatic run_phase(input int latency, input int read_percent, input bit with_pressure,
                           input bit with_reset);
    rl = latency;
    cfg_timing.rl = CK_TIMER_BITS'(latency);
    cfg_dp.rd_dbi = $urandom_range(0, 3) != 0;
    cfg_dp.rd_dpar = $urandom_range(0, 3) != 0;
    cfg_dp.ecc = $urandom_range(0, 4) != 0;
    pressure = with_pressure;
    pressure_step = 0;

    // The MRS that sets the new options resets the read DBIac state
    @(negedge clk);
    check_outputs();
    drive_phy();
    pack_pc_grants = '0;
    dbi_state_reset = 1'b1;
    device_reset_pending = 1'b1;
    $display("phase RL %0d dbi %b dpar %b ecc %b pressure %b at cycle %0d", latency, cfg_dp.rd_dbi,
             cfg_dp.rd_dpar, cfg_dp.ecc, with_pressure, cycle);
    for (int i = 0; i < PHASE_CYCLES; i++) begin
      if (with_reset && i == PHASE_CYCLES / 2) reset_in_traffic();
      else step(1'b1, read_percent);
    end

    // Close open lines, then drain
    pressure = 1'b0;
    while (open_lines.size() != 0) begin
      @(negedge clk);
      check_outputs();
      drive_phy();
      drive_grants(1'b0, 0);
      for (int c = 0; c < CK_PER_CYCLE && open_lines.size() != 0; c++) begin
        if (((CK_PER_CYCLE * (cycle + 1) + c) % 2) == 0) begin
          col_grant_t grant;
          int row;
          row = open_lines.pop_front();
          lines[row].bursts_left = 0;
          grant = '0;
          grant.valid = 1'b1;
          grant.req.cmd = COL_RD;
          grant.req.bank = bank_t'($urandom_range(0, BANKS - 1));
          grant.slot = cslot_t'(c);
          grant.tag = '{dest: TAG_ROB, index: qidx_t'(row), half: !lines[row].first_half};
          pack_pc_grants.col[0] = grant;
          device_read(grant, device_reset_pending);
          device_reset_pending = 1'b0;
          break;
        end
      end
    end
    do step(1'b0, 0); while (rdp_busy || bus.size() != 0 || enable_expected.size() != 0);
    repeat (EVENT_LATENCY + 2) step(1'b0, 0);

    for (int row = 0; row < ROWS; row++) begin
      if (lines[row].open) begin
        errors++;
        $error("ROB row %0d never written", row);
        lines[row].open = 1'b0;
      end
    end
    if (fill_expected.size() != 0 || train_expected.size() != 0 || event_arrivals.size() != 0
        || event_queue.size() != 0) begin
      errors++;
      $error("missing outputs: %0d fills, %0d training reads, %0d event reports",
             fill_expected.size(), train_expected.size(),
             event_arrivals.size() + event_queue.size());
      fill_expected.delete();
      train_expected.delete();
      event_arrivals.delete();
      event_queue.delete();
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    bursts = 0;
    rob_lines = 0;
    fills = 0;
    trains = 0;
    double_finish_cycles = 0;
    rob_pairs_in_cycle = 0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    dbi_events = 0;
    dpar_events = 0;
    sev_events = 0;
    turnaround_resets = 0;
    max_completion_count = 0;
    one_half_poisoned = 0;
    next_rmw_index = 0;
    resets = 0;
    merged_reports = 0;
    double_counts = 0;
    foreach (events_expected[c]) begin
      events_expected[c] = 0;
      events_seen[c] = 0;
    end
    two_lines_in_cycle = 0;
    max_half_count = 0;
    storm = 1'b0;
    storm_step = 0;
    pressure = 1'b0;
    device_dbi = new();
    device_reset_pending = 1'b1;
    load_vectors("dv/tests/cases/rs_vectors.txt", vectors);
    foreach (lines[row]) lines[row].open = 1'b0;
    foreach (open_row[bank]) open_row[bank] = '0;
    cfg_timing = '0;
    cfg_dp = '0;
    pack_pc_grants = '0;
    phy_rd = '0;
    dbi_state_reset = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every bank gets a row before the first read
    for (int bank = 0; bank < BANKS; bank++) begin
      @(negedge clk);
      pack_pc_grants = '0;
      pack_pc_grants.row.valid = 1'b1;
      pack_pc_grants.row.req.cmd = ROW_ACT;
      pack_pc_grants.row.req.bank = bank_t'(bank);
      pack_pc_grants.row.req.row = row_t'($urandom);
      open_row[bank] = pack_pc_grants.row.req.row;
    end

    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      // The last phase reads for RMW fills only, at the full bus rate
      storm = (phase == STORM_PHASE);
      run_phase(RL_SET[phase], (phase % 2 == 0) ? 95 : 60, phase % 3 == 1, phase % 4 == 2);
    end

    // Every burst with an error is counted once in its class
    foreach (events_expected[c]) begin
      if (events_seen[c] != events_expected[c]) begin
        errors++;
        $error("event class %0d: %0d bursts reported, %0d expected", c, events_seen[c],
               events_expected[c]);
      end
    end

    if (double_finish_cycles == 0 || rob_pairs_in_cycle == 0 || two_lines_in_cycle == 0
        || max_completion_count < 1
        || corrected_seen == 0 || uncorrectable_seen == 0 || dbi_events == 0 || dpar_events == 0
        || sev_events == 0 || fills == 0 || trains == 0 || resets == 0
        || max_half_count < 40 || merged_reports == 0 || double_counts == 0
        || one_half_poisoned == 0) begin
      errors++;
      $error(
          "coverage: %0d double finishes (%0d ROB, %0d two lines), completion queue max %0d, events %0d %0d %0d %0d %0d, %0d fills, %0d training reads, %0d resets, RMW queue max %0d, %0d merged reports, %0d counts of two, %0d lines with one poisoned half",
          double_finish_cycles, rob_pairs_in_cycle, two_lines_in_cycle, max_completion_count,
          corrected_seen, uncorrectable_seen, dbi_events, dpar_events, sev_events, fills, trains,
          resets, max_half_count, merged_reports, double_counts, one_half_poisoned);
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: %0d bursts, %0d ROB lines, %0d fills, %0d training reads, %0d double finishes, %0d with two lines, completion queue max %0d, RMW queue max %0d, %0d merged event reports, %0d counts of two, %0d ECC_CORR events",
          bursts, rob_lines, fills, trains, double_finish_cycles, two_lines_in_cycle,
          max_completion_count, max_half_count, merged_reports, double_counts, events_seen[0]);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
