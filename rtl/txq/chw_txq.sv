// Per-PC transaction queue and scheduler
//
// Read and write lines from the AXI port wait in content-addressed queues
// that resolve read-after-write, write merging and RMW fills at insert. Each
// queue registers its best column offer and ACT offer, and the page policy
// registers its PRE choices. In the next cycle one offer is picked FR-FCFS
// into a four-slot column issue window, which offers two bursts per cycle to
// the command packer, and the row candidate is selected among the registered
// ACT offers and PRE choices.
module chw_txq
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter int QUEUE_DEPTH = 64,
    parameter int SID_BITS    = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  sched_cfg_t                       cfg_sched,
    // Only the bank-group select of the timing set is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t                          cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    // read insert
    input  logic                             axi_txq_rd_valid,
    output logic                             txq_axi_rd_ready,
    input  dram_line_t                       axi_txq_rd_line,
    input  qidx_t                            axi_txq_rd_rob_row,
    // write insert
    input  logic                             axi_txq_wr_valid,
    output logic                             txq_axi_wr_ready,
    input  dram_line_t                       axi_txq_wr_line,
    input  logic         [AXI_STRB_BITS-1:0] axi_txq_wr_strb,
    output logic                             txq_axi_wr_resp_valid,
    output qidx_t                            txq_axi_wr_resp_row,
    output logic                             txq_axi_wr_resp_merged,
    output logic                             txq_axi_wr_resp_settled,
    output logic                             txq_axi_settle_valid,
    output qidx_t                            txq_axi_settle_row,
    output logic                             txq_axi_settle_error,
    // RMW fill results
    input  logic                             rdp_txq_fill_valid,
    input  qidx_t                            rdp_txq_fill_row,
    input  logic                             rdp_txq_fill_half,
    input  logic                             rdp_txq_fill_uncorrectable,
    // write data staging
    output logic                             txq_wdp_stage_valid,
    output win_t                             txq_wdp_stage_slot,
    output qidx_t                            txq_wdp_stage_row,
    // candidates and grants
    output col_cand_t    [              1:0] txq_pack_col_cand,
    output row_cand_t                        txq_pack_row_cand,
    input  logic         [              1:0] pack_txq_col_grant,
    input  logic                             pack_txq_row_grant,
    input  pc_grants_t                       pack_pc_grants,
    input  timer_ready_t                     pack_txq_ready,
    // refresh
    input  logic         [    MAX_BANKS-1:0] refresh_txq_bank_hold,
    input  logic         [    MAX_BANKS-1:0] refresh_txq_act_block,
    output logic         [    MAX_BANKS-1:0] txq_refresh_bank_demand,
    // reconfiguration
    input  logic                             recfg_txq_quiesce,
    output logic                             txq_recfg_idle,
    // training
    output logic                             txq_train_bank_wait
);

  localparam int INDEX_BITS = $clog2(QUEUE_DEPTH);
  localparam int COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  // Handshakes
  logic active_q;
  logic read_insert;
  logic write_insert;

  // Bank state
  bank_events_t bank_events;
  logic [MAX_BANKS-1:0] bank_open_q;
  logic [MAX_BANKS-1:0] bank_open_now;
  logic [MAX_BANKS-1:0] bank_unserved;
  logic read_hit_now;
  page_t read_page_next;
  page_t write_page_next;

  // Queues
  logic read_ready;
  logic write_ready;
  logic read_wait_valid;
  qidx_t read_wait_index;
  logic read_queued;
  logic prior_read_valid;
  qidx_t prior_read_index;
  logic [QUEUE_DEPTH-1:0] read_offered;
  logic [QUEUE_DEPTH-1:0] write_retire;
  logic [COUNT_BITS-1:0] read_count;
  logic [COUNT_BITS-1:0] write_count;
  logic read_col_valid;
  win_req_t read_col_req;
  pick_class_t read_col_class;
  logic write_col_valid;
  win_req_t write_col_req;
  pick_class_t write_col_class;
  logic read_act_valid;
  bank_t read_act_bank;
  row_t read_act_row;
  logic read_act_aged;
  logic read_act_take;
  logic write_act_valid;
  bank_t write_act_bank;
  row_t write_act_row;
  logic write_act_aged;
  logic write_act_take;
  logic [QUEUE_DEPTH-1:0] read_pending;
  logic [QUEUE_DEPTH-1:0] read_hit;
  logic [QUEUE_DEPTH-1:0] read_miss;
  logic read_starve_valid;
  bank_t read_starve_bank;
  page_t read_starve_page;
  logic write_starve_valid;
  bank_t write_starve_bank;
  page_t write_starve_page;
  bank_t [QUEUE_DEPTH-1:0] read_bank;
  logic [QUEUE_DEPTH-1:0] write_pending;
  logic [QUEUE_DEPTH-1:0] write_hit;
  logic [QUEUE_DEPTH-1:0] write_miss;
  bank_t [QUEUE_DEPTH-1:0] write_bank;

  // Scheduling registers, taken one cycle late
  sched_cfg_t sched_q;
  logic [1:0][1:0] bg_sel_q;

  // RMW fill results, registered at the input
  logic fill_valid_q;
  logic [QUEUE_DEPTH-1:0] fill_onehot_q;
  qidx_t fill_row_q;
  logic fill_half_q;
  logic fill_uncorrectable_q;

  // Our own commands that change a bank, and their grants
  closing_refs_t touch_refs;
  logic [CLOSING_REFS-1:0] touch_grant;

  // Column offers that no grant of the previous cycle made stale
  logic read_col_offer;
  logic write_col_offer;

  // Bank readiness for each queue's next command: the column command on an
  // open bank, ACT on a closed one
  logic [MAX_BANKS-1:0] read_bank_ready;
  logic [MAX_BANKS-1:0] write_bank_ready;

  // Pick
  logic write_mode_q;
  logic write_mode_next;
  logic bypass_valid;
  win_req_t bypass_req;
  logic pick_valid;
  win_req_t pick_req;
  logic read_take;
  logic write_take;
  logic bypass_take;
  bank_ref_t [CAND_PORTS-1:0] pick_refs;
  bank_ref_t [PRE_CHOICES-1:0] pre_choices;

  // Window and page policy
  logic window_ready;
  logic pick_stalled;
  logic [CAND_PORTS-1:0] written_valid;
  qidx_t [CAND_PORTS-1:0] written_index;
  logic [MAX_BANKS-1:0] window_bank_busy;
  logic [NUM_BG-1:0] window_group_busy;
  logic [MAX_SID_BITS-1:0] window_stream_sid;
  logic [MAX_BANKS-1:0] col_stop;
  logic [MAX_BANKS-1:0] col_stop_q;
  logic [MAX_BANKS-1:0] act_stop;
  closing_refs_t closing;
  bank_ref_t row_pending;
  logic [MAX_BANKS-1:0] close_allowed;
  col_cand_t [CAND_PORTS-1:0] col_cand_q;
  row_cand_t row_cand_q;

  // No insert is accepted while reset is asserted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // The scheduling fields are policy only and reach deep into the pick, so
  // a change takes effect one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q  <= '0;
      bg_sel_q <= '0;
    end else begin
      sched_q  <= cfg_sched;
      bg_sel_q <= cfg_timing.bg_sel;
    end
  end

  // The fill result comes late from the read decoder and reaches most of the
  // write queue's state, so it is taken one cycle later. The entry stays
  // unsettled for that cycle, which only delays its write response. Its
  // entry is decoded before the register, because it reaches every entry's
  // fill eligibility and through it the offers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q  <= 1'b0;
      fill_onehot_q <= '0;
    end else begin
      fill_valid_q <= rdp_txq_fill_valid;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        fill_onehot_q[i] <= rdp_txq_fill_valid && rdp_txq_fill_row[INDEX_BITS-1:0] == INDEX_BITS'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rdp_txq_fill_valid) begin
      fill_row_q <= rdp_txq_fill_row;
      fill_half_q <= rdp_txq_fill_half;
      fill_uncorrectable_q <= rdp_txq_fill_uncorrectable;
    end
  end

  assign read_insert = axi_txq_rd_valid && txq_axi_rd_ready;
  assign write_insert = axi_txq_wr_valid && txq_axi_wr_ready;
  assign txq_axi_rd_ready = read_ready && active_q;
  assign txq_axi_wr_ready = write_ready && active_q;

  chw_txq_bank #(
      .SID_BITS(SID_BITS)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .pack_pc_grants (pack_pc_grants),
      .read_bank      (axi_txq_rd_line.bank),
      .read_row       (axi_txq_rd_line.row),
      .write_bank     (axi_txq_wr_line.bank),
      .write_row      (axi_txq_wr_line.row),
      .bank_events    (bank_events),
      .bank_open_q    (bank_open_q),
      .bank_open_now  (bank_open_now),
      .bank_unserved  (bank_unserved),
      .read_hit_now   (read_hit_now),
      .read_page_next (read_page_next),
      .write_page_next(write_page_next)
  );

  // The registered open state is enough: a bank whose state changed in the
  // previous cycle is not ready for anything
  assign read_bank_ready = (bank_open_q & pack_txq_ready.rd) | (~bank_open_q & pack_txq_ready.act);
  assign write_bank_ready = (bank_open_q & pack_txq_ready.rd & pack_txq_ready.wr) |
      (~bank_open_q & pack_txq_ready.act);

  // Every row command of ours changes its bank, a column command only with
  // auto-precharge
  always_comb begin
    touch_refs[0].valid = row_cand_q.valid;
    touch_refs[0].bank  = row_cand_q.req.bank;
    for (int k = 0; k < CAND_PORTS; k++) begin
      touch_refs[1+k].valid = col_cand_q[k].valid && col_cand_q[k].req.auto_pre;
      touch_refs[1+k].bank  = col_cand_q[k].req.bank;
    end
    touch_grant = {pack_txq_col_grant, pack_txq_row_grant};
  end

  chw_txq_rdq #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_rdq (
      .clk              (clk),
      .rst_n            (rst_n),
      .age_cap          (sched_q.age_cap),
      .bg_aware         (sched_q.bg_aware),
      .bg_sel           (bg_sel_q),
      .insert_valid     (read_insert && !bypass_take),
      .insert_line      (axi_txq_rd_line),
      .insert_rob_row   (axi_txq_rd_rob_row),
      .insert_wait_valid(read_wait_valid),
      .insert_wait_index(read_wait_index),
      .insert_page      (read_page_next),
      .insert_ready     (read_ready),
      .insert_queued    (read_queued),
      .write_insert     (write_insert),
      .write_line       (axi_txq_wr_line),
      .write_wait_valid (prior_read_valid),
      .write_wait_index (prior_read_index),
      .bank_events      (bank_events),
      .write_retire     (write_retire),
      .write_mode       (write_mode_q),
      .quiesce          (recfg_txq_quiesce),
      .pick_stalled     (pick_stalled),
      .col_stop         (col_stop),
      .act_stop         (act_stop),
      .bank_ready       (read_bank_ready),
      .closing          (closing),
      .touch_refs       (touch_refs),
      .touch_grant      (touch_grant),
      .row_pending      (row_pending),
      .group_busy       (window_group_busy),
      .stream_sid       (window_stream_sid),
      .col_valid        (read_col_valid),
      .col_req          (read_col_req),
      .col_class        (read_col_class),
      .col_take         (read_take),
      .act_valid        (read_act_valid),
      .act_bank         (read_act_bank),
      .act_row          (read_act_row),
      .act_aged         (read_act_aged),
      .act_take         (read_act_take),
      .entry_offered    (read_offered),
      .entry_pending    (read_pending),
      .entry_hit        (read_hit),
      .entry_miss       (read_miss),
      .starve_valid     (read_starve_valid),
      .starve_bank      (read_starve_bank),
      .starve_page      (read_starve_page),
      .entry_bank       (read_bank),
      .count            (read_count)
  );

  chw_txq_wrq #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_wrq (
      .clk               (clk),
      .rst_n             (rst_n),
      .age_cap           (sched_q.age_cap),
      .bg_aware          (sched_q.bg_aware),
      .bg_sel            (bg_sel_q),
      .insert_valid      (write_insert),
      .insert_line       (axi_txq_wr_line),
      .insert_strb       (axi_txq_wr_strb),
      .insert_page       (write_page_next),
      .insert_ready      (write_ready),
      .read_insert       (read_insert),
      .read_line         (axi_txq_rd_line),
      .read_wait_valid   (read_wait_valid),
      .read_wait_index   (read_wait_index),
      .prior_read_valid  (prior_read_valid),
      .prior_read_index  (prior_read_index),
      .read_offered      (read_offered),
      .read_take         (read_take),
      .resp_valid        (txq_axi_wr_resp_valid),
      .resp_row          (txq_axi_wr_resp_row),
      .resp_merged       (txq_axi_wr_resp_merged),
      .resp_settled      (txq_axi_wr_resp_settled),
      .settle_valid      (txq_axi_settle_valid),
      .settle_row        (txq_axi_settle_row),
      .settle_error      (txq_axi_settle_error),
      .fill_valid        (fill_valid_q),
      .fill_onehot       (fill_onehot_q),
      .fill_row          (fill_row_q),
      .fill_half         (fill_half_q),
      .fill_uncorrectable(fill_uncorrectable_q),
      .bank_events       (bank_events),
      .written_valid     (written_valid),
      .written_index     (written_index),
      .retire            (write_retire),
      .write_mode        (write_mode_q),
      .quiesce           (recfg_txq_quiesce),
      .pick_stalled      (pick_stalled),
      .col_stop          (col_stop),
      .act_stop          (act_stop),
      .bank_ready        (write_bank_ready),
      .closing           (closing),
      .touch_refs        (touch_refs),
      .touch_grant       (touch_grant),
      .row_pending       (row_pending),
      .group_busy        (window_group_busy),
      .stream_sid        (window_stream_sid),
      .col_valid         (write_col_valid),
      .col_req           (write_col_req),
      .col_class         (write_col_class),
      .col_take          (write_take),
      .act_valid         (write_act_valid),
      .act_bank          (write_act_bank),
      .act_row           (write_act_row),
      .act_aged          (write_act_aged),
      .act_take          (write_act_take),
      .entry_pending     (write_pending),
      .entry_hit         (write_hit),
      .entry_miss        (write_miss),
      .starve_valid      (write_starve_valid),
      .starve_bank       (write_starve_bank),
      .starve_page       (write_starve_page),
      .entry_bank        (write_bank),
      .count             (write_count)
  );

  // A column offer whose bank a grant of the previous cycle changed sits
  // out this cycle. The entries' readiness copies know only our own grants,
  // so this catches commands of other sources, and it is checked on the
  // registered offer's bank to keep the grant broadcast out of the age
  // matrices. The ACT offers are checked in the same way in their queues.
  assign read_col_offer  = read_col_valid && !bank_touched(read_col_req.line.bank, bank_events);
  assign write_col_offer = write_col_valid && !bank_touched(write_col_req.line.bank, bank_events);

  // The bypass takes the stop mask a cycle late, as the queued entries do,
  // so that a refresh hold stops every pick in the same cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) col_stop_q <= '0;
    else col_stop_q <= col_stop;
  end

  // Insert-to-pick bypass for a read that hits an open row while nothing
  // else is ready, so an idle page-hit read is picked in its insert cycle.
  // A read of a line that is still queued as a read or a write waits its turn.
  // It yields to a registered PRE choice of its bank, which the row
  // candidate may take in this cycle. The row candidate then never waits
  // for the insert port.
  always_comb begin
    logic pre_chosen;
    pre_chosen = 1'b0;
    for (int c = 0; c < PRE_CHOICES; c++) begin
      pre_chosen |= pre_choices[c].valid && pre_choices[c].bank == axi_txq_rd_line.bank;
    end
    bypass_valid = read_insert && !read_wait_valid && read_hit_now && !write_mode_q &&
        !read_queued && pack_txq_ready.rd[axi_txq_rd_line.bank] &&
        !col_stop_q[axi_txq_rd_line.bank] && !bank_in(axi_txq_rd_line.bank, closing) &&
        !pre_chosen;
    bypass_req.kind = KIND_READ;
    bypass_req.line = axi_txq_rd_line;
    bypass_req.index = axi_txq_rd_rob_row;
    bypass_req.bursts = 2'b11;
  end

  // No pick can be taken in this cycle, so the queues keep their column
  // offers in the next choice. Both terms come from registers.
  assign pick_stalled = !window_ready || recfg_txq_quiesce;

  // Banks of the column offers, which no PRE may be chosen for
  always_comb begin
    pick_refs[0].valid = read_col_offer;
    pick_refs[0].bank  = read_col_req.line.bank;
    pick_refs[1].valid = write_col_offer;
    pick_refs[1].bank  = write_col_req.line.bank;
  end

  chw_txq_pick #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_high_wm     (sched_q.wr_high_wm),
      .wr_low_wm      (sched_q.wr_low_wm),
      .quiesce        (recfg_txq_quiesce),
      .read_count     (read_count),
      .write_count    (write_count),
      .read_aged      (read_starve_valid),
      .write_aged     (write_starve_valid),
      .write_mode_q   (write_mode_q),
      .write_mode_next(write_mode_next),
      .read_valid     (read_col_offer),
      .read_req       (read_col_req),
      .read_class     (read_col_class),
      .write_valid    (write_col_offer),
      .write_req      (write_col_req),
      .write_class    (write_col_class),
      .bypass_valid   (bypass_valid),
      .bypass_req     (bypass_req),
      .window_ready   (window_ready),
      .pick_valid     (pick_valid),
      .pick_req       (pick_req),
      .read_take      (read_take),
      .write_take     (write_take),
      .bypass_take    (bypass_take)
  );

  chw_txq_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .bg_aware       (sched_q.bg_aware),
      .bg_sel         (bg_sel_q),
      .pick_valid     (pick_valid),
      .pick_req       (pick_req),
      .pick_ready     (window_ready),
      .close_allowed  (close_allowed),
      .cand_q         (col_cand_q),
      .cand_grant     (pack_txq_col_grant),
      .stage_valid_q  (txq_wdp_stage_valid),
      .stage_slot_q   (txq_wdp_stage_slot),
      .stage_row_q    (txq_wdp_stage_row),
      .written_valid_q(written_valid),
      .written_index_q(written_index),
      .bank_busy      (window_bank_busy),
      .group_busy     (window_group_busy),
      .stream_sid     (window_stream_sid),
      .idle_q         (txq_recfg_idle)
  );

  chw_txq_page #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SID_BITS   (SID_BITS)
  ) u_page (
      .clk               (clk),
      .rst_n             (rst_n),
      .idle_close        (sched_q.idle_close),
      .read_count        (read_count),
      .write_count       (write_count),
      .read_pending      (read_pending),
      .read_hit          (read_hit),
      .read_miss         (read_miss),
      .read_bank         (read_bank),
      .write_pending     (write_pending),
      .write_hit         (write_hit),
      .write_miss        (write_miss),
      .read_starve_valid (read_starve_valid),
      .read_starve_bank  (read_starve_bank),
      .read_starve_page  (read_starve_page),
      .write_starve_valid(write_starve_valid),
      .write_starve_bank (write_starve_bank),
      .write_starve_page (write_starve_page),
      .write_bank        (write_bank),
      .window_bank_busy  (window_bank_busy),
      .bank_open_q       (bank_open_q),
      .bank_open_now     (bank_open_now),
      .bank_unserved     (bank_unserved),
      .pre_ready         (pack_txq_ready.pre),
      .pc_act_ready      (pack_txq_ready.pc_act),
      .pc_act_next_ready (pack_txq_ready.pc_act_next),
      .refresh_hold      (refresh_txq_bank_hold),
      .refresh_act_block (refresh_txq_act_block),
      .quiesce           (recfg_txq_quiesce),
      .write_mode_next   (write_mode_next),
      .read_act_valid    (read_act_valid),
      .read_act_bank     (read_act_bank),
      .read_act_row      (read_act_row),
      .read_act_aged     (read_act_aged),
      .write_act_valid   (write_act_valid),
      .write_act_bank    (write_act_bank),
      .write_act_row     (write_act_row),
      .write_act_aged    (write_act_aged),
      .read_act_take     (read_act_take),
      .write_act_take    (write_act_take),
      .pick_refs         (pick_refs),
      .pre_choices       (pre_choices),
      .bank_events       (bank_events),
      .col_cand_q        (col_cand_q),
      .row_cand_q        (row_cand_q),
      .row_grant         (pack_txq_row_grant),
      .col_stop          (col_stop),
      .act_stop          (act_stop),
      .closing           (closing),
      .row_pending       (row_pending),
      .close_allowed     (close_allowed),
      .demand_q          (txq_refresh_bank_demand)
  );

  // Requests to bank 0 queued under a hold are marked until their pick. A
  // training window closes whatever row we open in bank 0, so the next window
  // waits for the marks to clear and the queue gets its turn there.
  logic [QUEUE_DEPTH-1:0] read_bank_zero;
  logic [QUEUE_DEPTH-1:0] write_bank_zero;
  logic [QUEUE_DEPTH-1:0] read_marked_q;
  logic [QUEUE_DEPTH-1:0] write_marked_q;
  logic bank_wait_q;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      read_bank_zero[i]  = read_pending[i] && (read_bank[i] == '0);
      write_bank_zero[i] = write_pending[i] && (write_bank[i] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_marked_q <= '0;
      write_marked_q <= '0;
      bank_wait_q <= 1'b0;
    end else begin
      read_marked_q <= read_bank_zero & (read_marked_q | {QUEUE_DEPTH{recfg_txq_quiesce}});
      write_marked_q <= write_bank_zero & (write_marked_q | {QUEUE_DEPTH{recfg_txq_quiesce}});
      bank_wait_q <= (read_marked_q != '0) || (write_marked_q != '0);
    end
  end

  assign txq_train_bank_wait = bank_wait_q;

  assign txq_pack_col_cand = col_cand_q;
  assign txq_pack_row_cand = row_cand_q;

endmodule
