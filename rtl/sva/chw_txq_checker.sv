// Bound checker for chw_txq
module chw_txq_checker
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    parameter  int SID_BITS    = 2,
    localparam int INDEX_BITS  = $clog2(QUEUE_DEPTH),
    localparam int COUNT_BITS  = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input timing_t                              timing,
    input logic                                 active,
    input logic                                 write_insert,
    input logic                                 read_insert,
    input logic                                 wr_ready,
    input logic                                 rd_ready,
    input logic                                 resp_valid,
    input logic                                 resp_merged,
    input logic                                 settle_valid,
    input qidx_t                                settle_row,
    input logic                                 fill_valid,
    input qidx_t                                fill_row,
    input logic                                 fill_half,
    input logic                                 stage_valid,
    input win_t                                 stage_slot,
    input col_cand_t    [  CAND_PORTS-1:0]      col_cand,
    input logic         [  CAND_PORTS-1:0]      col_grant,
    input row_cand_t                            row_cand,
    input logic                                 row_grant,
    input row_grant_t                           pc_row_grant,
    input logic         [   MAX_BANKS-1:0]      bank_hold,
    input logic         [   MAX_BANKS-1:0]      act_block,
    input logic                                 quiesce,
    input logic                                 idle,
    input logic         [ QUEUE_DEPTH-1:0]      read_bank_zero,
    input logic         [ QUEUE_DEPTH-1:0]      write_bank_zero,
    input logic         [ QUEUE_DEPTH-1:0]      read_marked,
    input logic         [ QUEUE_DEPTH-1:0]      write_marked,
    input logic                                 bank_wait,
    input logic                                 pick_valid,
    input win_req_t                             pick_req,
    input logic         [WINDOW_DEPTH-1:0]      slot_valid,
    input win_req_t     [WINDOW_DEPTH-1:0]      slot_req,
    input logic         [WINDOW_DEPTH-1:0]      slot_offered,
    input logic         [WINDOW_DEPTH-1:0]      slot_blocked,
    input logic         [   MAX_BANKS-1:0]      bank_open,
    input logic         [ QUEUE_DEPTH-1:0]      read_valid,
    input logic         [  COUNT_BITS-1:0]      read_count,
    input logic         [ QUEUE_DEPTH-1:0]      write_valid,
    input logic         [  COUNT_BITS-1:0]      write_count,
    input logic         [ QUEUE_DEPTH-1:0]      write_open,
    input logic         [ QUEUE_DEPTH-1:0]      write_settled,
    input logic         [ QUEUE_DEPTH-1:0]      write_match,
    input logic         [ QUEUE_DEPTH-1:0]      read_match,
    input logic         [ QUEUE_DEPTH-1:0][1:0] fill_pending,
    input logic         [ QUEUE_DEPTH-1:0]      write_retire,
    input timer_ready_t                         ready,
    input logic                                 read_take,
    input logic                                 write_take,
    input logic                                 bypass_take,
    input logic         [   MAX_BANKS-1:0]      read_bank_ready,
    input logic         [   MAX_BANKS-1:0]      write_bank_ready,
    input logic         [ QUEUE_DEPTH-1:0]      read_starve,
    input logic         [ QUEUE_DEPTH-1:0]      write_starve,
    input logic                                 read_offer_valid,
    input logic         [ QUEUE_DEPTH-1:0]      read_offer,
    input logic                                 write_offer_valid,
    input logic         [ QUEUE_DEPTH-1:0]      write_offer,
    input logic                                 read_offer_eligible,
    input logic         [ QUEUE_DEPTH-1:0]      read_col_grant,
    input logic         [ QUEUE_DEPTH-1:0][2:0] read_col_rank,
    input logic         [ QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] read_older,
    input logic                                 write_offer_eligible,
    input logic         [ QUEUE_DEPTH-1:0]      write_col_grant,
    input logic         [ QUEUE_DEPTH-1:0][2:0] write_col_rank,
    input logic         [ QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] write_older,
    input logic                                 bg_aware,
    input logic                                 read_act_offer_valid,
    input logic         [ QUEUE_DEPTH-1:0]      read_act_offer,
    input logic                                 write_act_offer_valid,
    input logic         [ QUEUE_DEPTH-1:0]      write_act_offer,
    input logic                                 read_act_valid,
    input bank_t                                read_act_bank,
    input logic                                 read_act_take,
    input logic                                 write_act_valid,
    input bank_t                                write_act_bank,
    input logic                                 write_act_take,
    input bank_ref_t    [ PRE_CHOICES-1:0]      pre_choices,
    input logic                                 bypass_valid,
    input bank_t                                bypass_bank,
    input logic         [   MAX_BANKS-1:0]      cand_pre_mask,
    input logic         [ QUEUE_DEPTH-1:0]      fill_onehot,
    input logic                                 read_col_offer,
    input pick_class_t                          read_col_class,
    input logic                                 write_col_offer,
    input pick_class_t                          write_col_class,
    input logic                                 read_act_aged,
    input logic                                 write_act_aged,
    input logic                                 read_aged,
    input logic                                 write_aged
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Refresh inputs of the previous cycle
  logic [MAX_BANKS-1:0] bank_hold_q;
  logic [MAX_BANKS-1:0] act_block_q;

  always_ff @(posedge clk) begin
    bank_hold_q <= bank_hold;
    act_block_q <= act_block;
  end

  // Insert handshakes and reports
  a_resp_after_insert :
  assert property (write_insert |=> resp_valid);
  a_resp_only_after_insert :
  assert property (!write_insert |=> !resp_valid);
  // The free entry is chosen a cycle ahead, so an entry freed in the
  // previous cycle is not offered yet
  a_write_ready_full :
  assert property (!wr_ready && active |-> &(write_valid | $past(write_valid)));
  a_read_ready_full :
  assert property (!rd_ready && active |-> &(read_valid | $past(read_valid)));
  a_settle_after_fill :
  assert property (settle_valid |-> $past(fill_valid) && $past(fill_row) == settle_row);
  a_fill_expected :
  assert property (fill_valid |->
      write_valid[fill_row[INDEX_BITS-1:0]] && fill_pending[fill_row[INDEX_BITS-1:0]][fill_half]);

  // Queue occupancy
  a_read_count :
  assert property (read_count == COUNT_BITS'($countones(read_valid)));
  a_write_count :
  assert property (write_count == COUNT_BITS'($countones(write_valid)));

  // One youngest entry per line
  a_write_match_single :
  assert property (write_insert |-> $onehot0(write_match));
  a_read_match_single :
  assert property (read_insert |-> $onehot0(read_match));
  a_merge_into_open :
  assert property (write_insert && |(write_match & write_open) |=> resp_merged);

  // A settled entry stays settled until it retires
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_settled
    a_settled_kept :
    assert property (write_valid[i] && write_settled[i] && !write_retire[i] |=> write_settled[i]);
  end

  // Candidates are not offered again once granted
  for (genvar k = 0; k < CAND_PORTS; k++) begin : g_cand
    a_col_not_regranted :
    assert property (col_cand[k].valid && col_grant[k] |=> col_cand[k] != $past(col_cand[k]));
  end
  a_row_not_regranted :
  assert property (row_cand.valid && row_grant |=> row_cand != $past(row_cand));

  // Row commands match the bank state
  a_act_to_closed :
  assert property (row_cand.valid && row_cand.req.cmd == ROW_ACT |-> !bank_open[row_cand.req.bank]);
  a_pre_to_open :
  assert property (row_cand.valid && row_cand.req.cmd == ROW_PREPB |-> bank_open[row_cand.req.bank]);
  a_act_not_held :
  assert property (row_cand.valid && row_cand.req.cmd == ROW_ACT |->
      !bank_hold_q[row_cand.req.bank] && !act_block_q[row_cand.req.bank]);

  // Bank interlock
  a_pre_without_window :
  assert property (row_cand.valid && row_cand.req.cmd == ROW_PREPB |->
      !(col_cand[0].valid && col_cand[0].req.bank == row_cand.req.bank) &&
      !(col_cand[1].valid && col_cand[1].req.bank == row_cand.req.bank));
  a_pick_not_closing :
  assert property (pick_valid |->
      !(row_cand.valid && row_cand.req.cmd == ROW_PREPB && row_cand.req.bank == pick_req.line.bank) &&
      !(col_cand[0].valid && col_cand[0].req.auto_pre && col_cand[0].req.bank == pick_req.line.bank) &&
      !(col_cand[1].valid && col_cand[1].req.auto_pre && col_cand[1].req.bank == pick_req.line.bank));
  // A hold stops every pick, the bypass included, from the cycle after it
  // rises through the cycle after it falls
  a_pick_not_held :
  assert property (pick_valid |-> !bank_hold_q[pick_req.line.bank]);
  for (genvar k = 0; k < CAND_PORTS; k++) begin : g_auto_pre
    a_auto_pre_alone :
    assert property (col_cand[k].valid && col_cand[k].req.auto_pre |->
        !(col_cand[1-k].valid && col_cand[1-k].req.bank == col_cand[k].req.bank));
  end

  // Offer registers hold one queued entry each
  a_read_offer_onehot :
  assert property ($onehot0(read_offer) && (read_offer_valid == (read_offer != '0)));
  a_write_offer_onehot :
  assert property ($onehot0(write_offer) && (write_offer_valid == (write_offer != '0)));
  a_read_act_offer_onehot :
  assert property ($onehot0(read_act_offer) && (read_act_offer_valid == (read_act_offer != '0)));
  a_write_act_offer_onehot :
  assert property ($onehot0(write_act_offer) && (write_act_offer_valid == (write_act_offer != '0)));
  a_read_offer_queued :
  assert property (read_offer_valid |-> |(read_offer & read_valid));
  a_write_offer_queued :
  assert property (write_offer_valid |-> |(write_offer & write_valid));

  // An ACT taken into the row candidate is not offered again while its grant
  // is on the way
  a_read_act_not_repeated :
  assert property (read_act_take |=> !(read_act_valid && read_act_bank == $past(read_act_bank)));
  a_write_act_not_repeated :
  assert property (write_act_take |=>
      !(write_act_valid && write_act_bank == $past(write_act_bank)));

  // The bypass yields to every registered PRE choice of its bank, so the
  // row candidate never depends on the insert port
  for (genvar c = 0; c < PRE_CHOICES; c++) begin : g_bypass_pre
    a_bypass_not_pre_choice :
    assert property (bypass_valid |->
        !(pre_choices[c].valid && pre_choices[c].bank == bypass_bank));
  end

  // Registered copies that stand in for decodes on long paths
  a_cand_pre_mask :
  assert property (cand_pre_mask == ((row_cand.valid && row_cand.req.cmd == ROW_PREPB) ?
      (MAX_BANKS'(1) << row_cand.req.bank) : '0));
  a_fill_onehot :
  assert property (fill_onehot == (fill_valid ?
      (QUEUE_DEPTH'(1) << fill_row[INDEX_BITS-1:0]) : '0));

  // While the window is full or the queue quiesced, no column offer can be
  // taken. P1 must then choose the held entry again or one that outranks it
  // in the age matrix, so that no cadence of takes keeps meeting the next
  // best entry.
  logic pick_blocked;

  // Only the highest held and the highest granted entry decide, so each is
  // found from the top rather than by a scan of every pair
  function automatic logic kept_or_outranked(
      input logic [QUEUE_DEPTH-1:0] held, input logic [QUEUE_DEPTH-1:0] grant,
      input logic [QUEUE_DEPTH-1:0][2:0] rank,
      input logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older);
    int i;
    int j;
    if (held == '0 || grant == '0) return 1'b0;
    for (i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (held[i]) break;
    end
    for (j = QUEUE_DEPTH - 1; j >= 0; j--) begin
      if (grant[j]) break;
    end
    if (i < 0 || j < 0) return 1'b0;
    return (j == i) || (rank[j] > rank[i]) || (rank[j] == rank[i] && older[j][i]);
  endfunction

  assign pick_blocked = (&slot_valid) || quiesce;

  a_read_offer_kept_blocked :
  assert property (read_offer_eligible && pick_blocked |->
      kept_or_outranked(read_offer, read_col_grant, read_col_rank, read_older));
  a_write_offer_kept_blocked :
  assert property (write_offer_eligible && pick_blocked |->
      kept_or_outranked(write_offer, write_col_grant, write_col_rank, write_older));

  // A taken offer is not offered again, so the window can refill every cycle
  a_read_offer_not_repeated :
  assert property (read_take |=> !(read_offer_valid && read_offer == $past(read_offer)));
  a_write_offer_not_repeated :
  assert property (write_take |=> !(write_offer_valid && write_offer == $past(write_offer)));

  // A granted row command's bank is not the next candidate's, and no PRE
  // follows an auto-precharge granted to its bank in the previous cycle
  logic row_granted_q;
  bank_t row_bank_q;
  logic [CAND_PORTS-1:0] auto_pre_granted_q;
  bank_t [CAND_PORTS-1:0] col_bank_q;
  logic picked_q;
  bank_t pick_bank_q;
  logic row_pre;

  always_ff @(posedge clk) begin
    row_granted_q <= row_cand.valid && row_grant;
    row_bank_q <= row_cand.req.bank;
    for (int k = 0; k < CAND_PORTS; k++) begin
      auto_pre_granted_q[k] <= col_cand[k].valid && col_grant[k] && col_cand[k].req.auto_pre;
      col_bank_q[k] <= col_cand[k].req.bank;
    end
    picked_q <= pick_valid;
    pick_bank_q <= pick_req.line.bank;
  end

  assign row_pre = row_cand.valid && row_cand.req.cmd == ROW_PREPB;

  a_row_bank_not_repeated :
  assert property (row_granted_q |-> !(row_cand.valid && row_cand.req.bank == row_bank_q));
  for (genvar k = 0; k < CAND_PORTS; k++) begin : g_pre_after_auto_pre
    a_pre_not_after_auto_pre :
    assert property (auto_pre_granted_q[k] |-> !(row_pre && row_cand.req.bank == col_bank_q[k]));
  end

  // The interlock is decided from registers on both sides: a PRE at the
  // grant stage never names a bank picked in the previous cycle or held in
  // the window
  a_pre_not_after_pick :
  assert property (picked_q |-> !(row_pre && row_cand.req.bank == pick_bank_q));
  for (genvar s = 0; s < WINDOW_DEPTH; s++) begin : g_pre_slot
    a_pre_not_in_window :
    assert property (row_pre && slot_valid[s] |-> slot_req[s].line.bank != row_cand.req.bank);
  end

  // A register that loads a request while the other one keeps its own
  // loads only a request that can follow it 2 CK later, or the oldest
  // waiting slot once that has been passed SLOT_PASS_LIMIT times. The load
  // was decided in the previous cycle, so it is judged by that cycle's
  // BG_AWARE, which may be written under traffic.
  logic [CAND_PORTS-1:0] cand_busy_q;
  logic [CAND_PORTS-1:0] cand_loaded;
  logic [CAND_PORTS-1:0] cand_follows;
  logic [CAND_PORTS-1:0] cand_valid_q;
  logic [CAND_PORTS-1:0] cand_done_q;
  logic                  bg_aware_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_busy_q  <= '0;
      cand_valid_q <= '0;
      cand_done_q  <= '0;
      bg_aware_q   <= 1'b0;
    end else begin
      bg_aware_q <= bg_aware;
      for (int k = 0; k < CAND_PORTS; k++) begin
        cand_valid_q[k] <= col_cand[k].valid;
        cand_done_q[k]  <= col_cand[k].valid && col_grant[k] && col_cand[k].last;
        cand_busy_q[k]  <= col_cand[1-k].valid && !(col_grant[1-k] && col_cand[1-k].last);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < CAND_PORTS; k++) begin
      cand_loaded[k] = col_cand[k].valid && (!cand_valid_q[k] || cand_done_q[k]);
      cand_follows[k] = (col_cand[k].req.bank[BANK_BITS-1:BA_BITS] ==
                         col_cand[1-k].req.bank[BANK_BITS-1:BA_BITS]) &&
          (!bg_aware_q || bank_group(col_cand[k].req.bank[BA_BITS-1:0], timing.bg_sel) !=
          bank_group(col_cand[1-k].req.bank[BA_BITS-1:0], timing.bg_sel));
    end
  end

  // Pick order of the window slots, kept here from the valid bits, because
  // a slot becomes valid only at its pick and one slot is picked per cycle
  localparam int SLOT_PASS_LIMIT = WINDOW_DEPTH - 1;
  localparam int CAND_PASS_LIMIT = 3;
  logic [WINDOW_DEPTH-1:0] slot_valid_q;
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] slot_before;  // [s][t]: s picked before t
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] slot_before_q;
  logic [WINDOW_DEPTH-1:0] slot_waiting;
  logic [WINDOW_DEPTH-1:0] slot_oldest;
  logic [WINDOW_DEPTH-1:0] slot_oldest_q;
  logic [WINDOW_DEPTH-1:0] slot_due;
  logic slot_due_q;
  logic [WINDOW_DEPTH-1:0] slot_loaded;
  int slot_passes[WINDOW_DEPTH];
  int slot_passes_q[WINDOW_DEPTH];
  int cand_passes[CAND_PORTS];
  int cand_passes_q[CAND_PORTS];

  always_comb begin
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      for (int t = 0; t < WINDOW_DEPTH; t++) begin
        slot_before[s][t] = slot_before_q[s][t];
        if (slot_valid[t] && !slot_valid_q[t]) slot_before[s][t] = slot_valid[s] && s != t;
        if (slot_valid[s] && !slot_valid_q[s]) slot_before[s][t] = 1'b0;
      end
    end
    slot_waiting = slot_valid & ~slot_offered & ~slot_blocked;
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      slot_oldest[s] = slot_waiting[s];
      for (int t = 0; t < WINDOW_DEPTH; t++) begin
        if (slot_waiting[t] && slot_before[t][s]) slot_oldest[s] = 1'b0;
      end
    end

    // Loads seen now were decided in the previous cycle
    slot_loaded = '0;
    for (int k = 0; k < CAND_PORTS; k++) begin
      if (cand_loaded[k]) slot_loaded[col_cand[k].win_slot] = 1'b1;
    end
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      slot_passes[s] = (slot_valid[s] && !slot_valid_q[s]) ? 0 : slot_passes_q[s];
      for (int k = 0; k < CAND_PORTS; k++) begin
        if (slot_oldest_q[s] && !slot_loaded[s] && cand_loaded[k]) slot_passes[s]++;
      end
      slot_due[s] = slot_waiting[s] && slot_passes[s] >= SLOT_PASS_LIMIT;
    end

    for (int k = 0; k < CAND_PORTS; k++) begin
      cand_passes[k] = (cand_loaded[k] || !col_cand[k].valid) ? 0 : cand_passes_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= '0;
      slot_before_q <= '0;
      slot_oldest_q <= '0;
      slot_due_q    <= 1'b0;
      for (int s = 0; s < WINDOW_DEPTH; s++) slot_passes_q[s] <= 0;
      for (int k = 0; k < CAND_PORTS; k++) cand_passes_q[k] <= 0;
    end else begin
      slot_valid_q  <= slot_valid;
      slot_before_q <= slot_before;
      slot_oldest_q <= slot_oldest;
      slot_due_q    <= |slot_due;
      for (int s = 0; s < WINDOW_DEPTH; s++) slot_passes_q[s] <= slot_passes[s];
      for (int k = 0; k < CAND_PORTS; k++) begin
        cand_passes_q[k] <= cand_passes[k] + int'(col_cand[k].valid && !col_grant[k] &&
                                                  col_cand[1-k].valid && col_grant[1-k] &&
                                                  col_cand[1-k].last);
      end
    end
  end

  for (genvar k = 0; k < CAND_PORTS; k++) begin : g_cand_partner
    a_cand_loaded_partner :
    assert property (cand_loaded[k] && cand_busy_q[k] |->
        cand_follows[k] || (slot_due_q && slot_oldest_q[col_cand[k].win_slot]));
    // Once a waiting slot is due, a register beside a busy one loads
    // only the oldest waiting slot
    a_cand_loaded_due :
    assert property (cand_loaded[k] && cand_busy_q[k] && slot_due_q |->
        slot_oldest_q[col_cand[k].win_slot]);
    // The other register finishes at most CAND_PASS_LIMIT requests while a
    // request waits in this one without a grant
    a_cand_passed :
    assert property (cand_passes[k] <= CAND_PASS_LIMIT);
  end

  // The oldest waiting slot is passed by at most SLOT_PASS_LIMIT loads, and
  // once a slot is due no load leaves the oldest waiting slot behind
  a_due_takes_oldest :
  assert property (slot_due_q && |cand_loaded |-> |(slot_loaded & slot_oldest_q));
  for (genvar s = 0; s < WINDOW_DEPTH; s++) begin : g_slot_passed
    a_oldest_slot_passed :
    assert property (slot_passes[s] <= SLOT_PASS_LIMIT);
  end

  // Window contents
  for (genvar s = 0; s < WINDOW_DEPTH; s++) begin : g_slot
    for (genvar t = s + 1; t < WINDOW_DEPTH; t++) begin : g_other
      a_no_duplicate :
      assert property (slot_valid[s] && slot_valid[t] |->
          !(slot_req[s].index == slot_req[t].index &&
            ((slot_req[s].kind == KIND_READ) == (slot_req[t].kind == KIND_READ)) &&
            ((slot_req[s].bursts & slot_req[t].bursts) != '0)));
    end
  end
  for (genvar s = 0; s < WINDOW_DEPTH; s++) begin : g_slot_entry
    a_entry_outlives_slot :
    assert property (slot_valid[s] && slot_req[s].kind != KIND_READ |->
        !write_retire[slot_req[s].index[INDEX_BITS-1:0]]);
  end
  a_stage_is_write :
  assert property (stage_valid |-> slot_valid[stage_slot] && slot_req[stage_slot].kind == KIND_WRITE);
  a_pick_not_empty :
  assert property (pick_valid |-> pick_req.bursts != '0);
  a_write_pick_without_fill :
  assert property (pick_valid && pick_req.kind == KIND_WRITE |->
      fill_pending[pick_req.index[INDEX_BITS-1:0]] == '0);

  // Commands follow the bank timer's readiness. A row candidate was chosen
  // in the previous cycle, and a queued request copied its bank's readiness
  // one cycle before it was picked.
  timer_ready_t ready_q;
  logic [MAX_BANKS-1:0] read_bank_ready_q;
  logic [MAX_BANKS-1:0] write_bank_ready_q;

  always_ff @(posedge clk) begin
    ready_q <= ready;
    read_bank_ready_q <= read_bank_ready;
    write_bank_ready_q <= write_bank_ready;
  end

  a_pre_was_ready :
  assert property (row_cand.valid && row_cand.req.cmd == ROW_PREPB |->
      ready_q.pre[row_cand.req.bank]);
  a_act_was_ready :
  assert property (row_cand.valid && row_cand.req.cmd == ROW_ACT |-> ready_q.pc_act);
  a_read_pick_ready :
  assert property (read_take |-> read_bank_ready_q[pick_req.line.bank]);
  a_write_pick_ready :
  assert property (write_take |-> write_bank_ready_q[pick_req.line.bank]);
  a_bypass_pick_ready :
  assert property (bypass_take |-> ready.rd[pick_req.line.bank]);

  // Wait of the oldest aged request
  // W is the specification's bound without a tREFI charge: the urgent REFpb
  // rounds of both PCs, one REFpb of the request's bank, closing the bank
  // after its last column command and opening it again, one tFAW, the window
  // draining with one bus turnaround, and the pipeline. A wait that meets a
  // bank at RAAMMT or an all-bank refresh takes W_RAA, which adds one tREFI,
  // the relief and its pipeline. Each tREFI charge in the wait can add R, one
  // more round per SID or one more REFab, so the check allows
  // ceil((W + R) x tREFI / (tREFI - 3R)) and is off where 3R reaches tREFI,
  // because no bound is stated there. The count runs while the queue may
  // pick and the other queue is empty.
  localparam int SIDS = 1 << SID_BITS;
  localparam int BANKS_PER_ROUND = 16;
  localparam int PIPELINE_CYCLES = 16;
  localparam int RELIEF_PIPELINE_CYCLES = 8;
  localparam int REFAB_PIPELINE_CYCLES = 8;

  function automatic int cycles_of_ck(input int ck);
    return (ck + 2) / 3;
  endfunction

  function automatic int larger(input int first, input int second);
    return (first > second) ? first : second;
  endfunction

  // Bound with the charges that fit in it, or 0 where there is none
  function automatic int with_charges(input int base, input int charge, input int refi_ck);
    longint total;
    if (refi_ck <= 3 * charge) return 0;
    total = longint'(base + charge) * refi_ck;
    return int'((total + refi_ck - 3 * charge - 1) / (refi_ck - 3 * charge));
  endfunction

  int rounds;
  int round_gap;
  int rcd_ck;
  int close_h;
  int write_close_h;
  int drain_ck;
  int plain_wait;
  int relief_wait;
  int charge_wait;
  int relief_ck;
  int starve_bound;
  int relief_bound;
  int read_wait_q;
  int write_wait_q;
  logic [QUEUE_DEPTH-1:0] read_starve_q;
  logic [QUEUE_DEPTH-1:0] write_starve_q;
  logic read_counted;
  logic write_counted;
  logic relief_now;
  logic read_relief_q;
  logic write_relief_q;
  logic bounded;
  int all_bank_wait_q;

  always_comb begin
    // Gap after each round but the last, less the other PC's two REFpb in it
    round_gap = int'(timing.rfcpb) - 2 * int'(timing.rrefd);
    if (round_gap < 0) round_gap = 0;
    rounds = 2 * BANKS_PER_ROUND * SIDS * cycles_of_ck(int'(timing.rrefd)) +
        cycles_of_ck((SIDS - 1) * round_gap);
    rcd_ck = larger(int'(timing.rcdrd), int'(timing.rcdwr));
    write_close_h = 2 * (int'(timing.wl) + 2) + int'(timing.wr_h);
    close_h = larger(larger(int'(timing.ras_h), int'(timing.rtp_h)), write_close_h);
    drain_ck = 2 * WINDOW_DEPTH * larger(int'(timing.ccds), int'(timing.ccdl)) +
        larger(int'(timing.rtw), int'(timing.wl) + 2 + int'(timing.wtrl));
    plain_wait = rounds + cycles_of_ck(int'(timing.rfcpb)) +
        (larger(close_h + int'(timing.rp_h), 2 * int'(timing.rc)) + 2 * rcd_ck + 5) / 6 +
        cycles_of_ck(int'(timing.faw)) +
        cycles_of_ck(drain_ck) + PIPELINE_CYCLES;
    // Serve and close the last row opened, then one REFab, or an RFMpb for
    // every bank of the PC in turn, with the other PC's RFMpb taking every
    // second tRREFD slot of the channel
    relief_ck = rcd_ck + (larger(int'(timing.ras_h), write_close_h) + 1) / 2 +
        (int'(timing.rp_h) + 1) / 2 + larger(
        int'(timing.rfcab),
        2 * int'(timing.rfcpb) + 2 * BANKS_PER_ROUND * SIDS * int'(timing.rrefd));
    relief_wait = plain_wait + cycles_of_ck(int'(timing.refi)) + cycles_of_ck(relief_ck) +
        RELIEF_PIPELINE_CYCLES;
    // One charge: a round per SID with its own bank's REFpb, or a REFab
    charge_wait = rounds + cycles_of_ck(int'(timing.rfcpb)) +
        (larger(int'(timing.ras_h), write_close_h) + int'(timing.rp_h) +
        2 * int'(timing.rfcab) + 5) / 6 + REFAB_PIPELINE_CYCLES;
    starve_bound = with_charges(plain_wait, charge_wait, int'(timing.refi));
    relief_bound = with_charges(relief_wait, charge_wait, int'(timing.refi));
    bounded = (starve_bound != 0);
    relief_now = act_block != '0 || all_bank_wait_q != 0;
    read_counted = !quiesce && write_count == '0;
    write_counted = !quiesce && read_count == '0;
  end

  // ceil(tRFCab / 3) cycles after the broadcast of a REFab or RFMab
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) all_bank_wait_q <= 0;
    else if (pc_row_grant.valid && pc_row_grant.req.cmd inside {ROW_REFAB, ROW_RFMAB})
      all_bank_wait_q <= cycles_of_ck(int'(timing.rfcab));
    else if (all_bank_wait_q != 0) all_bank_wait_q <= all_bank_wait_q - 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= 0;
      write_wait_q <= 0;
      read_starve_q <= '0;
      write_starve_q <= '0;
      read_relief_q <= 1'b0;
      write_relief_q <= 1'b0;
    end else begin
      read_starve_q  <= read_starve;
      write_starve_q <= write_starve;
      if (read_starve == '0 || read_starve != read_starve_q) begin
        read_wait_q   <= 0;
        read_relief_q <= relief_now;
      end else if (read_counted) begin
        read_wait_q   <= read_wait_q + 1;
        read_relief_q <= read_relief_q || relief_now;
      end
      if (write_starve == '0 || write_starve != write_starve_q) begin
        write_wait_q   <= 0;
        write_relief_q <= relief_now;
      end else if (write_counted) begin
        write_wait_q   <= write_wait_q + 1;
        write_relief_q <= write_relief_q || relief_now;
      end
    end
  end

  a_read_starve_bound :
  assert property (bounded |->
      read_wait_q <= (read_relief_q || relief_now ? relief_bound : starve_bound));
  a_write_starve_bound :
  assert property (bounded |->
      write_wait_q <= (write_relief_q || relief_now ? relief_bound : starve_bound));

  // Turns between aged reads and aged writes. A tie between an aged read
  // and an aged write, at the column pick or at the ACT, that one queue
  // loses is not lost by it again until it has taken an aged request or has
  // none left.
  logic col_tie;
  logic act_tie;
  logic read_lost_col_q;
  logic write_lost_col_q;
  logic read_lost_act_q;
  logic write_lost_act_q;

  assign col_tie = read_col_offer && write_col_offer && read_col_class.aged &&
      write_col_class.aged && read_col_class == write_col_class;
  assign act_tie = read_act_valid && write_act_valid && read_act_aged && write_act_aged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_lost_col_q  <= 1'b0;
      write_lost_col_q <= 1'b0;
      read_lost_act_q  <= 1'b0;
      write_lost_act_q <= 1'b0;
    end else begin
      if ((read_take && read_col_class.aged) || !read_aged) read_lost_col_q <= 1'b0;
      else if (col_tie && write_take) read_lost_col_q <= 1'b1;
      if ((write_take && write_col_class.aged) || !write_aged) write_lost_col_q <= 1'b0;
      else if (col_tie && read_take) write_lost_col_q <= 1'b1;
      if ((read_act_take && read_act_aged) || !read_aged) read_lost_act_q <= 1'b0;
      else if (act_tie && write_act_take) read_lost_act_q <= 1'b1;
      if ((write_act_take && write_act_aged) || !write_aged) write_lost_act_q <= 1'b0;
      else if (act_tie && read_act_take) write_lost_act_q <= 1'b1;
    end
  end

  a_aged_read_col_turn :
  assert property (col_tie && write_take |-> !read_lost_col_q);
  a_aged_write_col_turn :
  assert property (col_tie && read_take |-> !write_lost_col_q);
  a_aged_read_act_turn :
  assert property (act_tie && write_act_take |-> !read_lost_act_q);
  a_aged_write_act_turn :
  assert property (act_tie && read_act_take |-> !write_lost_act_q);

  // A row grant of another source that is not a bank command (power-down or
  // self-refresh entry or exit) finds every bank closed and the queue
  // quiesced. The queue turns no event from such a grant.
  a_power_grant_closed :
  assert property (pc_row_grant.valid && !(pc_row_grant.req.cmd inside {ROW_ACT, ROW_PREPB,
      ROW_PREAB, ROW_REFPB, ROW_REFAB, ROW_RFMPB, ROW_RFMAB}) |-> bank_open == '0 && quiesce);

  // Quiesce
  a_quiesce_no_pick :
  assert property (quiesce |-> !pick_valid);
  a_idle_empty :
  assert property (idle |-> slot_valid == '0 && !col_cand[0].valid && !col_cand[1].valid);

  // Marks of bank 0 requests for training. A mark sits only on a queued
  // request to bank 0 and appears only under a hold, and the training wait
  // follows the marks a cycle later.
  logic [QUEUE_DEPTH-1:0] read_zero_before;
  logic [QUEUE_DEPTH-1:0] write_zero_before;
  logic [QUEUE_DEPTH-1:0] read_marked_before;
  logic [QUEUE_DEPTH-1:0] write_marked_before;
  logic quiesce_before;

  always_ff @(posedge clk) begin
    read_zero_before <= read_bank_zero;
    write_zero_before <= write_bank_zero;
    read_marked_before <= read_marked;
    write_marked_before <= write_marked;
    quiesce_before <= quiesce;
  end

  a_mark_bank_zero :
  assert property ((read_marked & ~read_zero_before) == '0 &&
      (write_marked & ~write_zero_before) == '0);
  a_mark_under_hold :
  assert property ((read_marked & ~read_marked_before) != '0 ||
      (write_marked & ~write_marked_before) != '0 |-> quiesce_before);
  a_bank_wait_marks :
  assert property (bank_wait == (read_marked_before != '0 || write_marked_before != '0));

endmodule

bind chw_txq chw_txq_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .SID_BITS   (SID_BITS)
) u_chw_txq_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .timing               (cfg_timing),
    .active               (active_q),
    .write_insert         (write_insert),
    .read_insert          (read_insert),
    .wr_ready             (txq_axi_wr_ready),
    .rd_ready             (txq_axi_rd_ready),
    .resp_valid           (txq_axi_wr_resp_valid),
    .resp_merged          (txq_axi_wr_resp_merged),
    .settle_valid         (txq_axi_settle_valid),
    .settle_row           (txq_axi_settle_row),
    .fill_valid           (fill_valid_q),
    .fill_row             (fill_row_q),
    .fill_half            (fill_half_q),
    .stage_valid          (txq_wdp_stage_valid),
    .stage_slot           (txq_wdp_stage_slot),
    .col_cand             (txq_pack_col_cand),
    .col_grant            (pack_txq_col_grant),
    .row_cand             (txq_pack_row_cand),
    .row_grant            (pack_txq_row_grant),
    .pc_row_grant         (pack_pc_grants.row),
    .bank_hold            (refresh_txq_bank_hold),
    .act_block            (refresh_txq_act_block),
    .quiesce              (recfg_txq_quiesce),
    .idle                 (txq_recfg_idle),
    .read_bank_zero       (read_bank_zero),
    .write_bank_zero      (write_bank_zero),
    .read_marked          (read_marked_q),
    .write_marked         (write_marked_q),
    .bank_wait            (txq_train_bank_wait),
    .pick_valid           (pick_valid),
    .pick_req             (pick_req),
    .slot_valid           (u_window.slot_valid_q),
    .slot_req             (u_window.slot_req_q),
    .slot_offered         (u_window.slot_offered_q),
    .slot_blocked         (u_window.slot_blocked_q),
    .bank_open            (u_bank.bank_open_q),
    .read_valid           (u_rdq.valid_q),
    .read_count           (u_rdq.count),
    .write_valid          (u_wrq.valid_q),
    .write_count          (u_wrq.count),
    .write_open           (u_wrq.open_now & u_wrq.keeps_settled),
    .write_settled        (u_wrq.settled_q),
    .write_match          (u_wrq.write_match),
    .read_match           (u_wrq.read_match),
    .fill_pending         (u_wrq.fill_pending_q),
    .write_retire         (u_wrq.retire),
    .ready                (pack_txq_ready),
    .read_take            (read_take),
    .write_take           (write_take),
    .bypass_take          (bypass_take),
    .read_bank_ready      (read_bank_ready),
    .write_bank_ready     (write_bank_ready),
    .read_starve          (u_rdq.starve_valid ? u_rdq.age_grant[2] : '0),
    .write_starve         (u_wrq.starve_valid ? u_wrq.age_grant[2] : '0),
    .read_offer_valid     (u_rdq.u_offer.col_offer_valid_q),
    .read_offer           (u_rdq.u_offer.col_offer_q),
    .write_offer_valid    (u_wrq.u_offer.col_offer_valid_q),
    .write_offer          (u_wrq.u_offer.col_offer_q),
    .read_offer_eligible  (u_rdq.u_offer.col_valid),
    .read_col_grant       (u_rdq.age_grant[0]),
    .read_col_rank        (u_rdq.age_rank[0]),
    .read_older           (u_rdq.u_age.older),
    .write_offer_eligible (u_wrq.u_offer.col_valid),
    .write_col_grant      (u_wrq.age_grant[0]),
    .write_col_rank       (u_wrq.age_rank[0]),
    .write_older          (u_wrq.u_age.older),
    .bg_aware             (sched_q.bg_aware),
    .read_act_offer_valid (u_rdq.u_offer.act_offer_valid_q),
    .read_act_offer       (u_rdq.u_offer.act_offer_q),
    .write_act_offer_valid(u_wrq.u_offer.act_offer_valid_q),
    .write_act_offer      (u_wrq.u_offer.act_offer_q),
    .read_act_valid       (read_act_valid),
    .read_act_bank        (read_act_bank),
    .read_act_take        (read_act_take),
    .write_act_valid      (write_act_valid),
    .write_act_bank       (write_act_bank),
    .write_act_take       (write_act_take),
    .pre_choices          (pre_choices),
    .bypass_valid         (bypass_valid),
    .bypass_bank          (axi_txq_rd_line.bank),
    .cand_pre_mask        (u_page.cand_pre_mask_q),
    .fill_onehot          (fill_onehot_q),
    .read_col_offer       (read_col_offer),
    .read_col_class       (read_col_class),
    .write_col_offer      (write_col_offer),
    .write_col_class      (write_col_class),
    .read_act_aged        (read_act_aged),
    .write_act_aged       (write_act_aged),
    .read_aged            (read_starve_valid),
    .write_aged           (write_starve_valid)
);
