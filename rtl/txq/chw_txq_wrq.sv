// Write queue of the transaction queue
//
// Each entry is one 64 B line with its accumulated strobes, and its index is
// also its write-buffer row. Every inserted line is compared with every queued
// entry once: a write merges into the open entry of its line or gets a new
// entry that waits for the older one, and a read waits for the youngest entry
// of its line. A new entry also waits until the youngest queued read of its
// line has been picked, and the window keeps its bursts behind that read's.
// An entry whose strobes cover a 32 B half only partly reads that half first
// (RMW fill) and is written once every touched half is settled.
module chw_txq_wrq
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    localparam int INDEX_BITS  = $clog2(QUEUE_DEPTH),
    localparam int COUNT_BITS  = $clog2(QUEUE_DEPTH + 1),
    localparam int RANK_BITS   = 3
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic          [     AGE_BITS-1:0]      age_cap,
    input  logic                                   bg_aware,
    input  logic          [              1:0][1:0] bg_sel,
    // write insert
    input  logic                                   insert_valid,
    input  dram_line_t                             insert_line,
    input  logic          [AXI_STRB_BITS-1:0]      insert_strb,
    input  page_t                                  insert_page,
    output logic                                   insert_ready,
    // read insert compare
    input  logic                                   read_insert,
    input  dram_line_t                             read_line,
    output logic                                   read_wait_valid,
    output qidx_t                                  read_wait_index,
    // queued read that a new entry waits for, and the read queue's pick
    input  logic                                   prior_read_valid,
    input  qidx_t                                  prior_read_index,
    input  logic          [  QUEUE_DEPTH-1:0]      read_offered,
    input  logic                                   read_take,
    // insert result and settle reports
    output logic                                   resp_valid,
    output qidx_t                                  resp_row,
    output logic                                   resp_merged,
    output logic                                   resp_settled,
    output logic                                   settle_valid,
    output qidx_t                                  settle_row,
    output logic                                   settle_error,
    // RMW fill results
    input  logic                                   fill_valid,
    input  logic          [  QUEUE_DEPTH-1:0]      fill_onehot,
    input  qidx_t                                  fill_row,
    input  logic                                   fill_half,
    input  logic                                   fill_uncorrectable,
    // state changes
    input  bank_events_t                           bank_events,
    input  logic          [   CAND_PORTS-1:0]      written_valid,
    input  qidx_t         [   CAND_PORTS-1:0]      written_index,
    output logic          [  QUEUE_DEPTH-1:0]      retire,
    // pick rules
    input  logic                                   write_mode,
    input  logic                                   quiesce,
    input  logic                                   pick_stalled,
    input  logic          [    MAX_BANKS-1:0]      col_stop,
    input  logic          [    MAX_BANKS-1:0]      act_stop,
    input  logic          [    MAX_BANKS-1:0]      bank_ready,
    input  closing_refs_t                          closing,
    input  closing_refs_t                          touch_refs,
    input  logic          [ CLOSING_REFS-1:0]      touch_grant,
    input  bank_ref_t                              row_pending,
    input  logic          [       NUM_BG-1:0]      group_busy,
    input  logic          [ MAX_SID_BITS-1:0]      stream_sid,
    // column pick offer
    output logic                                   col_valid,
    output win_req_t                               col_req,
    output pick_class_t                            col_class,
    input  logic                                   col_take,
    // ACT offer
    output logic                                   act_valid,
    output bank_t                                  act_bank,
    output row_t                                   act_row,
    output logic                                   act_aged,
    input  logic                                   act_take,
    // oldest aged request
    output logic                                   starve_valid,
    output bank_t                                  starve_bank,
    output page_t                                  starve_page,
    // page policy inputs
    output logic          [  QUEUE_DEPTH-1:0]      entry_pending,
    output logic          [  QUEUE_DEPTH-1:0]      entry_hit,
    output logic          [  QUEUE_DEPTH-1:0]      entry_miss,
    output bank_t         [  QUEUE_DEPTH-1:0]      entry_bank,
    output logic          [   COUNT_BITS-1:0]      count
);

  // Entry state
  logic [QUEUE_DEPTH-1:0] valid_q;
  dram_line_t [QUEUE_DEPTH-1:0] line_q;
  logic [QUEUE_DEPTH-1:0][AXI_STRB_BITS-1:0] strb_q;
  logic [QUEUE_DEPTH-1:0] open_q;  // accepts merges, not yet picked for writing
  logic [QUEUE_DEPTH-1:0] failed_q;  // uncorrectable fill, dropped once its fills drain
  logic [QUEUE_DEPTH-1:0] tail_q;  // youngest entry of its line
  logic [QUEUE_DEPTH-1:0] promoted_q;  // a read waits for it
  logic [QUEUE_DEPTH-1:0] wait_valid_q;
  qidx_t [QUEUE_DEPTH-1:0] wait_index_q;
  logic [QUEUE_DEPTH-1:0] prior_read_valid_q;  // an older read of the line is queued
  qidx_t [QUEUE_DEPTH-1:0] prior_read_index_q;
  logic [QUEUE_DEPTH-1:0] prior_read_offered;
  logic [QUEUE_DEPTH-1:0][HALVES-1:0] fill_pending_q;
  logic [QUEUE_DEPTH-1:0][HALVES-1:0] fill_done_q;
  logic [QUEUE_DEPTH-1:0] settled_q;  // settled state as the port knows it
  page_t [QUEUE_DEPTH-1:0] page_q;
  logic [QUEUE_DEPTH-1:0][AGE_BITS-1:0] age_q;
  logic [QUEUE_DEPTH-1:0] aged_q;
  logic [QUEUE_DEPTH-1:0] col_stop_q;
  logic [QUEUE_DEPTH-1:0] act_stop_q;
  logic [QUEUE_DEPTH-1:0] ready_q;  // bank ready for this entry's next command
  logic [QUEUE_DEPTH-1:0][BG_BITS-1:0] group_q;
  logic [COUNT_BITS-1:0] count_q;

  // Per-entry view of the state
  logic [QUEUE_DEPTH-1:0][HALVES-1:0] touched;
  logic [QUEUE_DEPTH-1:0][HALVES-1:0] full;
  logic [QUEUE_DEPTH-1:0][HALVES-1:0] need_fill;
  logic [QUEUE_DEPTH-1:0] settled_now;
  logic [QUEUE_DEPTH-1:0] write_ready;
  logic [QUEUE_DEPTH-1:0] fill_ready;

  // Insert compare
  logic [QUEUE_DEPTH-1:0] write_match;
  logic [QUEUE_DEPTH-1:0] read_match;
  logic [QUEUE_DEPTH-1:0] open_now;
  logic [QUEUE_DEPTH-1:0] match_open;
  logic pick_closes_match;
  logic fill_closes_match;
  logic [QUEUE_DEPTH-1:0] settled_merged;
  logic [QUEUE_DEPTH-1:0] keeps_settled;
  logic [QUEUE_DEPTH-1:0] merge_open;
  logic [INDEX_BITS-1:0] fill_entry;
  logic fill_fails;
  logic fill_drop;
  logic fill_settles;
  logic fill_merged;
  logic settled_merge;
  logic settled_fresh;
  logic merge;
  logic alloc_valid;
  logic [QUEUE_DEPTH-1:0] alloc;
  logic [INDEX_BITS-1:0] free_index;
  logic free_found;
  logic [QUEUE_DEPTH-1:0] free;
  logic insert_wait_valid;
  qidx_t match_index;

  // Fill results
  logic [QUEUE_DEPTH-1:0] fill_here;
  logic [QUEUE_DEPTH-1:0] fail_now;
  logic [QUEUE_DEPTH-1:0] drop;
  logic [QUEUE_DEPTH-1:0] written;

  // Pick
  logic insert_col_stop;
  logic insert_act_stop;
  logic insert_bank_ready;
  logic [BG_BITS-1:0] insert_group;
  logic [QUEUE_DEPTH-1:0] copy_ready;
  logic [QUEUE_DEPTH-1:0][CLOSING_REFS-1:0] copy_touch;
  logic [QUEUE_DEPTH-1:0] col_base;
  logic [QUEUE_DEPTH-1:0] act_base;
  logic [QUEUE_DEPTH-1:0] group_free;
  logic [2:0][QUEUE_DEPTH-1:0] age_request;
  logic [2:0][QUEUE_DEPTH-1:0] age_grant;
  logic [2:0][QUEUE_DEPTH-1:0][RANK_BITS-1:0] age_rank;
  logic [QUEUE_DEPTH-1:0] entry_aged;
  logic [QUEUE_DEPTH-1:0] taken;

  logic [QUEUE_DEPTH-1:0] col_request;
  logic [QUEUE_DEPTH-1:0] act_request;
  logic [QUEUE_DEPTH-1:0] col_offer;
  bank_t [QUEUE_DEPTH-1:0] line_bank;
  row_t [QUEUE_DEPTH-1:0] line_row;

  // Next state used by the reports
  logic [QUEUE_DEPTH-1:0][AXI_STRB_BITS-1:0] strb_next;
  logic [QUEUE_DEPTH-1:0][HALVES-1:0] fill_done_next;
  logic [QUEUE_DEPTH-1:0] settled_next;

  // Strobe summary per 32 B half
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int h = 0; h < HALVES; h++) begin
        touched[i][h] = |strb_q[i][h*HALF_BYTES+:HALF_BYTES];
        full[i][h] = &strb_q[i][h*HALF_BYTES+:HALF_BYTES];
        need_fill[i][h] = touched[i][h] && !full[i][h] && !fill_done_q[i][h] &&
            !fill_pending_q[i][h];
      end
      settled_now[i] = &(~touched[i] | full[i] | fill_done_q[i]);
      write_ready[i] = valid_q[i] && open_q[i] && !wait_valid_q[i] && !prior_read_valid_q[i] &&
          settled_now[i] &&
          (fill_pending_q[i] == '0);
      // No fill pick in the cycle a fill returns, which may drop the entry
      fill_ready[i] = valid_q[i] && open_q[i] && !wait_valid_q[i] && !prior_read_valid_q[i] &&
          (need_fill[i] != '0) && !fill_here[i];
    end
  end

  // The read take comes late, so it meets the offered read last
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      prior_read_offered[i] = read_offered[prior_read_index_q[i][INDEX_BITS-1:0]];
    end
  end

  // Retirement: last WR granted, or dropped after an uncorrectable fill
  always_comb begin
    written = '0;
    for (int k = 0; k < CAND_PORTS; k++) begin
      if (written_valid[k]) written[written_index[k][INDEX_BITS-1:0]] = 1'b1;
    end
    fill_here = fill_onehot;
    fail_now = fill_fails ? fill_here : '0;
    drop = fill_drop ? fill_here : '0;
    retire = written | drop;
  end

  // Bank lookups for the line at the insert port, which the free entry takes
  always_comb begin
    insert_col_stop = col_stop[insert_line.bank];
    insert_act_stop = act_stop[insert_line.bank];
    insert_bank_ready = bank_ready[insert_line.bank];
    insert_group = bank_group(insert_line.bank[BA_BITS-1:0], bg_sel);
  end

  // Copy of the bank readiness for the next cycle. A bank that one of our
  // own commands changes in this cycle is not ready in the next, and the
  // grant, which comes late, only clears the copy. Grants of other sources
  // are checked on the offers in the next cycle.
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      copy_ready[i] = free[i] ? insert_bank_ready : bank_ready[line_q[i].bank];
      copy_touch[i] = bank_refs_match(free[i] ? insert_line.bank : line_q[i].bank, touch_refs);
    end
  end

  // Column and ACT eligibility from registered state
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic mode_ok;
      logic request;
      mode_ok = write_mode || promoted_q[i] || aged_q[i];
      request = fill_ready[i] || (write_ready[i] && mode_ok);
      // Taken from this cycle's window, so that the offer prefers a bank
      // group that is free when it is picked
      group_free[i] = !group_busy[group_q[i]] &&
          (line_q[i].bank[BANK_BITS-1:BA_BITS] == stream_sid);
      col_base[i] = request && page_q[i].hit && !col_stop_q[i] && !bank_in(line_q[i].bank, closing);
      act_base[i] = request && !page_q[i].open && !act_stop_q[i] &&
          !(row_pending.valid && row_pending.bank == line_q[i].bank);
    end
  end

  // Offers ranked as in the read queue
  always_comb begin
    age_request = {entry_aged, act_request, col_request};
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      age_rank[0][i] = {age_q[i] == '1, aged_q[i], bg_aware && group_free[i]};
      age_rank[1][i] = {2'b00, aged_q[i]};
      age_rank[2][i] = '0;
    end
  end

  chw_age_matrix #(
      .DEPTH(QUEUE_DEPTH),
      .PORTS(3),
      .RANK_BITS(RANK_BITS)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(free_found),
      .insert_index(free_index),
      .request     (age_request),
      .rank        (age_rank),
      .grant       (age_grant)
  );

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      line_bank[i] = line_q[i].bank;
      line_row[i]  = line_q[i].row;
    end
  end

  chw_txq_offer #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_offer (
      .clk        (clk),
      .rst_n      (rst_n),
      .bg_aware   (bg_aware),
      .quiesce    (quiesce),
      .pick_stalled(pick_stalled),
      .bank_events(bank_events),
      .entry_bank (line_bank),
      .entry_row  (line_row),
      .entry_ready(ready_q),
      .entry_aged (aged_q),
      .group_free (group_free),
      .col_base   (col_base),
      .act_base   (act_base),
      .col_request(col_request),
      .act_request(act_request),
      .col_grant  (age_grant[0]),
      .act_grant  (age_grant[1]),
      .col_valid  (col_valid),
      .col_entry  (col_offer),
      .col_class  (col_class),
      .act_valid  (act_valid),
      .act_bank   (act_bank),
      .act_row    (act_row),
      .act_aged   (act_aged),
      .act_take   (act_take)
  );

  // Column request as the pick sees it. The bursts and the kind are taken
  // from the entry as it is now, so a merge or a fill since the offer was
  // made is included.
  always_comb begin
    col_req = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (col_offer[i]) begin
        col_req.line   = col_req.line | line_q[i];
        col_req.index  = col_req.index | qidx_t'(i);
        col_req.bursts = col_req.bursts | (fill_ready[i] ? need_fill[i] : touched[i]);
        if (!fill_ready[i]) col_req.kind = KIND_WRITE;
      end
    end
    if (col_req.kind != KIND_WRITE) col_req.kind = KIND_FILL;
    starve_valid = |entry_aged;
    starve_bank  = '0;
    starve_page  = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (age_grant[2][i]) begin
        starve_bank = starve_bank | line_q[i].bank;
        starve_page = starve_page | page_q[i];
      end
    end
  end

  assign taken = col_take ? col_offer : '0;

  chw_txq_free #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_q (valid_q),
      .allocate(alloc_valid),
      .found_q (free_found),
      .index_q (free_index),
      .onehot_q(free)
  );

  // Insert compare against the youngest entry of each line. An entry picked
  // for writing in this cycle is already closed, so a write to its line that
  // arrives now gets a new entry instead of merging after the pick. The pick
  // is the only late term here and is compared by index at the very end.
  always_comb begin
    match_index = '0;
    read_wait_index = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      write_match[i] = valid_q[i] && tail_q[i] && !retire[i] && (line_q[i] == insert_line);
      read_match[i] = valid_q[i] && tail_q[i] && !retire[i] && (line_q[i] == read_line);
      merge_open[i] = open_q[i] && keeps_settled[i];
      match_open[i] = write_match[i] && merge_open[i] && !fail_now[i];
      open_now[i] = open_q[i] && !fail_now[i] && !(taken[i] && !fill_ready[i]);
      if (write_match[i]) match_index = match_index | qidx_t'(i);
      if (read_match[i]) read_wait_index = read_wait_index | qidx_t'(i);
    end
    pick_closes_match = |(taken & write_match & ~fill_ready);
    fill_closes_match = fill_valid && fill_fails && (fill_row == match_index);
    merge = |(write_match & merge_open) && !fill_closes_match && !pick_closes_match;
    insert_wait_valid = |write_match && !merge;
    read_wait_valid = |read_match;
    alloc_valid = insert_valid && !merge && (insert_strb != '0);
    alloc = '0;
    alloc[free_index] = alloc_valid;
  end

  assign insert_ready = free_found;

  // Settled state after a merge. Writes in a settled entry may have been
  // answered already, so a write that would leave one of its halves partly
  // written gets a new entry instead: a failed fill could no longer answer
  // those writes with SLVERR.
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      fill_done_next[i] = free[i] ? '0 : fill_done_q[i];
      if (fill_here[i] && !fill_uncorrectable) fill_done_next[i][fill_half] = 1'b1;
      settled_merged[i] = 1'b1;
      for (int h = 0; h < HALVES; h++) begin
        if (((strb_q[i][h*HALF_BYTES+:HALF_BYTES] | insert_strb[h*HALF_BYTES+:HALF_BYTES]) != '1) &&
            (strb_q[i][h*HALF_BYTES+:HALF_BYTES] | insert_strb[h*HALF_BYTES+:HALF_BYTES]) != '0 &&
            !fill_done_next[i][h]) begin
          settled_merged[i] = 1'b0;
        end
      end
      keeps_settled[i] = !settled_q[i] || settled_merged[i];
    end
  end

  // Next strobes and settled state. The free entry takes every inserted
  // line's strobes and the matching open entry ORs them in before the merge
  // is final, which keeps the pick out of these paths. Both are harmless when
  // the merge does not happen: the free entry stays invalid, and an entry
  // closed by this cycle's pick never reads its strobes again.
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (insert_valid && free[i]) strb_next[i] = insert_strb;
      else if (insert_valid && match_open[i]) strb_next[i] = strb_q[i] | insert_strb;
      else strb_next[i] = strb_q[i];
      settled_next[i] = 1'b1;
      for (int h = 0; h < HALVES; h++) begin
        if ((strb_next[i][h*HALF_BYTES+:HALF_BYTES] != '0) &&
            (strb_next[i][h*HALF_BYTES+:HALF_BYTES] != '1) && !fill_done_next[i][h]) begin
          settled_next[i] = 1'b0;
        end
      end
    end
    settled_merge = |(write_match & settled_merged);
    settled_fresh = 1'b1;
    for (int h = 0; h < HALVES; h++) begin
      if (insert_strb[h*HALF_BYTES+:HALF_BYTES] != '0 &&
          insert_strb[h*HALF_BYTES+:HALF_BYTES] != '1) begin
        settled_fresh = 1'b0;
      end
    end
  end

  // The entry a fill belongs to
  always_comb begin
    fill_entry = fill_row[INDEX_BITS-1:0];
    fill_fails = fill_uncorrectable && !full[fill_entry][fill_half];
    fill_drop = fill_valid && valid_q[fill_entry] && (failed_q[fill_entry] || fill_fails) &&
        ((fill_pending_q[fill_entry] & ~(HALVES'(1) << fill_half)) == '0);
    fill_settles = valid_q[fill_entry] && !settled_q[fill_entry] && !failed_q[fill_entry] &&
        !fill_fails && &(~touched[fill_entry] | full[fill_entry] | fill_done_q[fill_entry] |
                         (fill_uncorrectable ? '0 : (HALVES'(1) << fill_half)));
    fill_merged = insert_valid && |(write_match & merge_open) && (match_index == fill_row);
  end

  // Entries. As in the read queue, the free entry follows the insert port
  // every cycle and only its control flops wait for the allocation.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    logic [AGE_BITS-1:0] age_next;
    logic [  HALVES-1:0] fill_return;

    always_comb begin
      if (free[i]) age_next = '0;
      else if (age_q[i] != '1) age_next = age_q[i] + 1'b1;
      else age_next = age_q[i];
      fill_return = fill_here[i] ? (HALVES'(1) << fill_half) : '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i] <= 1'b0;
        strb_q[i] <= '0;
        open_q[i] <= 1'b0;
        failed_q[i] <= 1'b0;
        tail_q[i] <= 1'b0;
        promoted_q[i] <= 1'b0;
        wait_valid_q[i] <= 1'b0;
        wait_index_q[i] <= '0;
        prior_read_valid_q[i] <= 1'b0;
        prior_read_index_q[i] <= '0;
        fill_pending_q[i] <= '0;
        fill_done_q[i] <= '0;
        settled_q[i] <= 1'b0;
        page_q[i] <= '0;
        age_q[i] <= '0;
        aged_q[i] <= 1'b0;
        col_stop_q[i] <= 1'b0;
        act_stop_q[i] <= 1'b0;
        ready_q[i] <= 1'b0;
        group_q[i] <= '0;
      end else begin
        col_stop_q[i] <= free[i] ? insert_col_stop : col_stop[line_q[i].bank];
        act_stop_q[i] <= free[i] ? insert_act_stop : act_stop[line_q[i].bank];
        ready_q[i] <= copy_ready[i] && !(|(copy_touch[i] & touch_grant));
        group_q[i] <= free[i] ? insert_group : bank_group(line_q[i].bank[BA_BITS-1:0], bg_sel);
        if (alloc[i] || retire[i]) valid_q[i] <= alloc[i];
        strb_q[i] <= strb_next[i];
        fill_done_q[i] <= fill_done_next[i];
        settled_q[i] <= settled_next[i];

        if (alloc[i]) begin
          open_q[i] <= 1'b1;
          failed_q[i] <= 1'b0;
          tail_q[i] <= 1'b1;
          promoted_q[i] <= 1'b0;
          wait_valid_q[i] <= insert_wait_valid;
          wait_index_q[i] <= match_index;
          prior_read_valid_q[i] <= prior_read_valid;
          prior_read_index_q[i] <= prior_read_index;
          fill_pending_q[i] <= '0;
        end else begin
          if (!open_now[i]) open_q[i] <= 1'b0;
          if (fail_now[i]) failed_q[i] <= 1'b1;
          if (alloc_valid && insert_wait_valid && write_match[i]) tail_q[i] <= 1'b0;
          if (read_insert && read_match[i]) promoted_q[i] <= 1'b1;
          if (wait_valid_q[i] && retire[wait_index_q[i][INDEX_BITS-1:0]]) begin
            wait_valid_q[i] <= 1'b0;
          end
          if (prior_read_valid_q[i] && read_take && prior_read_offered[i]) begin
            prior_read_valid_q[i] <= 1'b0;
          end
          if (taken[i] && fill_ready[i]) begin
            fill_pending_q[i] <= (fill_pending_q[i] | need_fill[i]) & ~fill_return;
          end else begin
            fill_pending_q[i] <= fill_pending_q[i] & ~fill_return;
          end
        end

        if (free[i]) page_q[i] <= insert_page;
        else page_q[i] <= apply_bank_events(page_q[i], line_q[i].bank, line_q[i].row, bank_events);
        age_q[i]  <= age_next;
        aged_q[i] <= (age_next >= age_cap);
      end
    end

    // The line is data; the free entry follows the insert port
    always_ff @(posedge clk) begin
      if (free[i]) line_q[i] <= insert_line;
    end

    assign entry_pending[i] = valid_q[i] && open_q[i];
    assign entry_hit[i] = entry_pending[i] && page_q[i].hit;
    assign entry_miss[i] = entry_pending[i] && page_q[i].open && !page_q[i].hit;
    assign entry_aged[i] = aged_q[i] && (fill_ready[i] || write_ready[i]);
    assign entry_bank[i] = line_q[i].bank;
  end

  // Insert result and settle report, one cycle after the handshake or fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
      resp_row <= '0;
      resp_merged <= 1'b0;
      resp_settled <= 1'b0;
      settle_valid <= 1'b0;
      settle_row <= '0;
      settle_error <= 1'b0;
    end else begin
      resp_valid <= insert_valid;
      if (insert_valid) begin
        resp_row <= merge ? match_index : qidx_t'(free_index);
        resp_merged <= merge;
        resp_settled <= merge ? settled_merge : settled_fresh;
      end
      settle_valid <= 1'b0;
      if (fill_valid) begin
        settle_row   <= fill_row;
        settle_error <= fill_drop;
        settle_valid <= fill_drop || (fill_settles && !fill_merged);
      end
    end
  end

  // Occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else begin
      count_q <= count_q + COUNT_BITS'(alloc_valid) - COUNT_BITS'(written_valid[0]) -
          COUNT_BITS'(written_valid[1]) - COUNT_BITS'(|drop);
    end
  end

  assign count = count_q;

endmodule
