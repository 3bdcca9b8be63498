// Bound checker for chw_rdp
module chw_rdp_checker
  import chw_pkg::*;
  import chw_dp_pkg::*;
#(
    parameter int LINE_POSITIONS = MAX_RL + 1
) (
    // The checker takes whole structs and looks at a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input timing_t cfg_timing,
    input pc_grants_t pack_pc_grants,
    input logic [UI_PER_CYCLE-1:0] phy_rd_en,
    input phy_rd_t phy_rd,
    input logic [LINE_POSITIONS-1:0] start_line_q,
    input logic [1:0] tag_push,
    input rd_tag_entry_t [1:0] tag_push_data,
    input logic [1:0] tag_pop,
    input logic [1:0] tag_head_valid,
    input logic [1:0] completion_push,
    input logic [$clog2(COMPLETION_DEPTH+1)-1:0] completion_count,
    input logic [1:0] route_is_rob,
    input logic [1:0] route_allocate,
    input logic [1:0][ASSEMBLY_ENTRIES-1:0] route_allocate_entry,
    input logic [1:0][ASSEMBLY_ENTRIES-1:0] route_hit,
    input logic [1:0] half_push,
    input logic [$clog2(HALF_QUEUE_DEPTH+1)-1:0] half_count,
    input logic route_fill_valid,
    input logic rdp_fill_valid,
    input rd_events_t [1:0] route_lane_events,
    input logic [1:0] route_event_push,
    input rd_events_t [1:0] route_event_push_data,
    input logic [$clog2(EVENT_DEPTH+1)-1:0] route_event_count,
    input rd_events_t rdp_csr_events,
    input logic [1:0] route_burst_valid,
    input rd_burst_info_t [1:0] route_burst_info,
    input logic [1:0] route_burst_uncorrectable,
    input logic rdp_axi_rob_valid,
    input qidx_t rdp_axi_rob_row,
    input line_halves_t rdp_axi_rob_poison
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int READ_CLASSES = 6;

  typedef int class_counts_t[READ_CLASSES];

  // Bursts counted in one report, per class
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

  function automatic bit single_burst(input rd_events_t report);
    class_counts_t counts;
    counts = report_counts(report);
    foreach (counts[c]) if (counts[c] > 1) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit thermometer(input rd_events_t report);
    return (report.ecc_corrected != 2'b10) && (report.ecc_uncorrectable != 2'b10)
        && (report.rmw_uncorrectable != 2'b10) && (report.dpar_error != 2'b10)
        && (report.dbi_error != 2'b10) && (report.sev_reported != 2'b10);
  endfunction

  int   completion_push_count;
  logic srx_grant;
  logic srx_seen_q;

  // SRX resets the device's DBIac state, and both PCs see its grant
  assign srx_grant = pack_pc_grants.row.valid && (pack_pc_grants.row.req.cmd == ROW_SRX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) srx_seen_q <= 1'b0;
    else if (srx_grant) srx_seen_q <= 1'b1;
    else if (|tag_push) srx_seen_q <= 1'b0;
  end

  a_first_read_after_srx_resets_dbi :
  assert property (@(posedge clk) disable iff (!rst_n)
      srx_seen_q && tag_push[0] |-> tag_push_data[0].dbi_reset)
  else $error("first read after SRX checked against the DBIac state from before self-refresh");

  assign completion_push_count = int'(completion_push[0]) + int'(completion_push[1]);

  for (genvar i = 0; i < 2; i++) begin : g_lane
    a_read_latency_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_pc_grants.col[i].valid && (pack_pc_grants.col[i].req.cmd == COL_RD)
        |-> (cfg_timing.rl >= CK_TIMER_BITS'(MIN_LATENCY))
            && (cfg_timing.rl <= CK_TIMER_BITS'(MAX_RL)));

    a_captured_burst_has_tag :
    assert property (@(posedge clk) disable iff (!rst_n) tag_pop[i] |-> tag_head_valid[i])
    else $error("read burst captured with no tag queued");

    a_assembly_entry_found :
    assert property (@(posedge clk) disable iff (!rst_n) route_allocate[i] |-> $onehot(
        route_allocate_entry[i]
    ))
    else $error("ROB half with no free assembly entry");

    a_assembly_single_hit :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(route_hit[i]));
  end

  // Fills leave one cycle after the route gives them
  a_fill_registered :
  assert property (@(posedge clk) disable iff (!rst_n) rdp_fill_valid == $past(route_fill_valid));

  // The ROB takes one line a cycle and the queue in front holds two
  a_completion_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(completion_count) + completion_push_count
      - int'(completion_count != '0 || completion_push_count != 0)
      <= COMPLETION_DEPTH)
  else $error("completion queue overflow");

  // RMW and training halves leave one per cycle
  a_half_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(half_count) + int'(half_push[0]) + int'(half_push[1]) - int'(half_count != '0)
      <= HALF_QUEUE_DEPTH)
  else $error("RMW and training queue overflow");

  // Read bursts never overlap on the bus
  a_bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (start_line_q & (start_line_q >> 1)) == '0);

  // Data comes back where the enables were raised, in whole CK lanes
  a_phy_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 (phy_rd.valid == $past(phy_rd_en, 2)))
  else
    $error(
        "read data valids %h differ from the enables %h two cycles earlier",
        phy_rd.valid,
        $past(
            phy_rd_en, 2
        )
    );

  for (genvar lane = 0; lane < CK_PER_CYCLE; lane++) begin : g_ck
    a_lane_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        (phy_rd.valid[lane*UI_PER_CK+:UI_PER_CK] == '0)
        || (phy_rd.valid[lane*UI_PER_CK+:UI_PER_CK] == '1));
  end

  // Event reports. Every burst's report is counted once from the lanes
  // through the event queue to the register block.
  class_counts_t lane_counts;
  class_counts_t push_counts;
  class_counts_t pop_counts;
  longint pushed_total_q[READ_CLASSES];
  longint popped_total_q[READ_CLASSES];

  always_comb begin
    class_counts_t lane0;
    class_counts_t lane1;
    class_counts_t entry0;
    class_counts_t entry1;
    lane0 = report_counts(route_lane_events[0]);
    lane1 = report_counts(route_lane_events[1]);
    entry0 = report_counts(route_event_push_data[0]);
    entry1 = report_counts(route_event_push_data[1]);
    pop_counts = report_counts(rdp_csr_events);
    for (int c = 0; c < READ_CLASSES; c++) begin
      lane_counts[c] = lane0[c] + lane1[c];
      push_counts[c] = route_event_push[0] ? entry0[c] : 0;
      if (route_event_push[1]) push_counts[c] += entry1[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    for (int c = 0; c < READ_CLASSES; c++) begin
      if (!rst_n) begin
        pushed_total_q[c] <= 0;
        popped_total_q[c] <= 0;
      end else begin
        pushed_total_q[c] <= pushed_total_q[c] + longint'(push_counts[c]);
        popped_total_q[c] <= popped_total_q[c] + longint'(pop_counts[c]);
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_event_lane
    a_lane_one_report :
    assert property (@(posedge clk) disable iff (!rst_n) single_burst(route_lane_events[i]))
    else $error("read burst reported more than once in a class");

    a_event_entry_code :
    assert property (@(posedge clk) disable iff (!rst_n) route_event_push[i] |-> thermometer(
        route_event_push_data[i]
    ))
    else $error("event queue entry with a count that is not thermometer coded");
  end

  a_event_output_code :
  assert property (@(posedge clk) disable iff (!rst_n) thermometer(rdp_csr_events))
  else $error("event report with a count that is not thermometer coded");

  for (genvar c = 0; c < READ_CLASSES; c++) begin : g_event_class
    a_event_push_exact :
    assert property (@(posedge clk) disable iff (!rst_n) push_counts[c] == lane_counts[c])
    else $error("class %0d: event reports pushed differ from the bursts reported", c);

    a_event_no_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n)
        popped_total_q[c] + longint'(pop_counts[c]) <= pushed_total_q[c])
    else $error("class %0d: more reports left the event queue than entered it", c);

    a_event_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n)
        (route_event_count == '0) |-> (popped_total_q[c] == pushed_total_q[c]))
    else $error("class %0d: event queue empty with reports pushed and not passed on", c);
  end

  a_rob_halves_only_to_rob :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((route_allocate | {|route_hit[1], |route_hit[0]}) & ~route_is_rob) == '0);

  // Each half of a line leaves for the ROB with its own burst's poison. Both
  // halves of a row arrive before the row leaves, and the row is not used
  // again until the ROB has read it.
  line_halves_t half_poison_q[2**QIDX_BITS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (route_is_rob[i]) begin
        half_poison_q[route_burst_info[i].tag.index][route_burst_info[i].tag.half] <=
            route_burst_uncorrectable[i];
      end
    end
  end

  // A line that completes in the cycle its last burst arrives leaves at once
  line_halves_t rob_poison_expected;

  always_comb begin
    rob_poison_expected = half_poison_q[rdp_axi_rob_row];
    for (int i = 0; i < 2; i++) begin
      if (route_is_rob[i] && (route_burst_info[i].tag.index == rdp_axi_rob_row)) begin
        rob_poison_expected[route_burst_info[i].tag.half] = route_burst_uncorrectable[i];
      end
    end
  end

  a_rob_poison_per_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdp_axi_rob_valid |-> rdp_axi_rob_poison == rob_poison_expected)
  else $error("ROB row %0d leaves with poison %b, its bursts were %b", rdp_axi_rob_row,
              rdp_axi_rob_poison, rob_poison_expected);

endmodule

bind chw_rdp chw_rdp_checker #(
    .LINE_POSITIONS(LINE_POSITIONS)
) u_chw_rdp_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_timing           (cfg_timing),
    .pack_pc_grants       (pack_pc_grants),
    .phy_rd_en            (phy_rd_en),
    .phy_rd               (phy_rd),
    .start_line_q         (start_line_q),
    .tag_push             (tag_push),
    .tag_push_data        (tag_push_data),
    .tag_pop              (tag_pop),
    .tag_head_valid       (tag_head_valid),
    .completion_push      (u_route.completion_push),
    .completion_count     (u_route.completion_count),
    .route_is_rob         (u_route.is_rob),
    .route_allocate       (u_route.allocate),
    .route_allocate_entry (u_route.allocate_entry),
    .route_hit            (u_route.hit),
    .half_push            (u_route.half_push),
    .half_count           (u_route.half_count),
    .route_fill_valid     (route_fill_valid),
    .rdp_fill_valid       (rdp_fill_valid),
    .route_lane_events    (u_route.lane_events),
    .route_event_push     (u_route.event_push),
    .route_event_push_data(u_route.event_push_data),
    .route_event_count    (u_route.event_count),
    .rdp_csr_events       (rdp_csr_events),
    .route_burst_valid    (u_route.burst_valid),
    .route_burst_info     (u_route.burst_info),
    .route_burst_uncorrectable(u_route.burst_uncorrectable),
    .rdp_axi_rob_valid    (rdp_axi_rob_valid),
    .rdp_axi_rob_row      (rdp_axi_rob_row),
    .rdp_axi_rob_poison   (rdp_axi_rob_poison)
);
