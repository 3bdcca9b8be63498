// Read queue of the transaction queue
//
// Each entry holds one 64 B read line, its ROB row and, when it matched a
// queued write at insert, the write entry it waits for. A read also waits for
// the youngest older read of its line until that one is picked, so the reads
// of a line enter the column issue window in insertion order. Entries keep
// their own page state and age, and an age matrix chooses the best column pick
// and the best ACT of the queue into offer registers, from which the window
// and the row candidate select in the next cycle. An entry leaves the queue
// when it is picked into the column issue window.
module chw_txq_rdq
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    localparam int INDEX_BITS  = $clog2(QUEUE_DEPTH),
    localparam int COUNT_BITS  = $clog2(QUEUE_DEPTH + 1),
    localparam int RANK_BITS   = 3
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic          [    AGE_BITS-1:0]      age_cap,
    input  logic                                  bg_aware,
    input  logic          [             1:0][1:0] bg_sel,
    // insert
    input  logic                                  insert_valid,
    input  dram_line_t                            insert_line,
    input  qidx_t                                 insert_rob_row,
    input  logic                                  insert_wait_valid,
    input  qidx_t                                 insert_wait_index,
    input  page_t                                 insert_page,
    output logic                                  insert_ready,
    output logic                                  insert_queued,
    // write insert compare
    input  logic                                  write_insert,
    input  dram_line_t                            write_line,
    output logic                                  write_wait_valid,
    output qidx_t                                 write_wait_index,
    // state changes
    input  bank_events_t                          bank_events,
    input  logic          [ QUEUE_DEPTH-1:0]      write_retire,
    // pick rules
    input  logic                                  write_mode,
    input  logic                                  quiesce,
    input  logic                                  pick_stalled,
    input  logic          [   MAX_BANKS-1:0]      col_stop,
    input  logic          [   MAX_BANKS-1:0]      act_stop,
    input  logic          [   MAX_BANKS-1:0]      bank_ready,
    input  closing_refs_t                         closing,
    input  closing_refs_t                         touch_refs,
    input  logic          [CLOSING_REFS-1:0]      touch_grant,
    input  bank_ref_t                             row_pending,
    input  logic          [      NUM_BG-1:0]      group_busy,
    input  logic          [MAX_SID_BITS-1:0]      stream_sid,
    // column pick offer
    output logic                                  col_valid,
    output win_req_t                              col_req,
    output pick_class_t                           col_class,
    input  logic                                  col_take,
    // ACT offer
    output logic                                  act_valid,
    output bank_t                                 act_bank,
    output row_t                                  act_row,
    output logic                                  act_aged,
    input  logic                                  act_take,
    // oldest aged request
    output logic                                  starve_valid,
    output bank_t                                 starve_bank,
    output page_t                                 starve_page,
    // entry in the column offer
    output logic          [ QUEUE_DEPTH-1:0]      entry_offered,
    // page policy inputs
    output logic          [ QUEUE_DEPTH-1:0]      entry_pending,
    output logic          [ QUEUE_DEPTH-1:0]      entry_hit,
    output logic          [ QUEUE_DEPTH-1:0]      entry_miss,
    output bank_t         [ QUEUE_DEPTH-1:0]      entry_bank,
    output logic          [  COUNT_BITS-1:0]      count
);

  logic [QUEUE_DEPTH-1:0] valid_q;
  dram_line_t [QUEUE_DEPTH-1:0] line_q;
  qidx_t [QUEUE_DEPTH-1:0] rob_row_q;
  logic [QUEUE_DEPTH-1:0] wait_valid_q;
  qidx_t [QUEUE_DEPTH-1:0] wait_index_q;
  logic [QUEUE_DEPTH-1:0] tail_q;  // youngest queued read of its line
  logic [QUEUE_DEPTH-1:0] prior_valid_q;  // an older read of the line is queued
  logic [QUEUE_DEPTH-1:0][INDEX_BITS-1:0] prior_index_q;
  logic [QUEUE_DEPTH-1:0] promoted_q;  // a write waits for it
  page_t [QUEUE_DEPTH-1:0] page_q;
  logic [QUEUE_DEPTH-1:0][AGE_BITS-1:0] age_q;
  logic [QUEUE_DEPTH-1:0] aged_q;
  logic [QUEUE_DEPTH-1:0] col_stop_q;
  logic [QUEUE_DEPTH-1:0] act_stop_q;
  logic [QUEUE_DEPTH-1:0] ready_q;  // bank ready for this entry's next command
  logic [QUEUE_DEPTH-1:0][BG_BITS-1:0] group_q;
  logic [COUNT_BITS-1:0] count_q;

  logic insert_col_stop;
  logic insert_act_stop;
  logic insert_bank_ready;
  logic [BG_BITS-1:0] insert_group;
  logic [INDEX_BITS-1:0] free_index;
  logic free_found;
  logic [QUEUE_DEPTH-1:0] free;
  logic [QUEUE_DEPTH-1:0] alloc;
  logic [QUEUE_DEPTH-1:0] ready;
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

  // Insert compares
  logic [QUEUE_DEPTH-1:0] read_match;
  logic [QUEUE_DEPTH-1:0] write_match;
  logic [QUEUE_DEPTH-1:0] write_line_match;
  logic [INDEX_BITS-1:0] read_match_index;
  logic insert_prior_valid;
  logic [QUEUE_DEPTH-1:0] prior_offered;

  logic [QUEUE_DEPTH-1:0] col_request;
  logic [QUEUE_DEPTH-1:0] act_request;
  logic [QUEUE_DEPTH-1:0] col_offer;
  bank_t [QUEUE_DEPTH-1:0] line_bank;
  row_t [QUEUE_DEPTH-1:0] line_row;

  chw_txq_free #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_q (valid_q),
      .allocate(insert_valid),
      .found_q (free_found),
      .index_q (free_index),
      .onehot_q(free)
  );

  always_comb begin
    alloc = '0;
    alloc[free_index] = insert_valid && free_found;
  end

  assign insert_ready = free_found;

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

  // Eligibility from registered state
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      ready[i] = valid_q[i] && !wait_valid_q[i] && !prior_valid_q[i] &&
          (!write_mode || aged_q[i] || promoted_q[i]);
      // Taken from this cycle's window, so that the offer prefers a bank
      // group that is free when it is picked
      group_free[i] = !group_busy[group_q[i]] &&
          (line_q[i].bank[BANK_BITS-1:BA_BITS] == stream_sid);
      col_base[i] = ready[i] && page_q[i].hit && !col_stop_q[i] &&
          !bank_in(line_q[i].bank, closing);
      act_base[i] = ready[i] && !page_q[i].open && !act_stop_q[i] &&
          !(row_pending.valid && row_pending.bank == line_q[i].bank);
    end
  end

  // Column offer: ready first, then aged, then a free bank group, then the
  // oldest. ACT offer: ready first, then aged, then the oldest.
  always_comb begin
    age_request = {entry_aged, act_request, col_request};
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      // Aged requests still prefer a free bank group, and only one that has
      // waited the longest time the age counter holds goes first regardless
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

  // Column request as the pick sees it, and the oldest aged request
  always_comb begin
    col_req = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (col_offer[i]) begin
        col_req.line  = col_req.line | line_q[i];
        col_req.index = col_req.index | rob_row_q[i];
      end
    end
    col_req.kind   = KIND_READ;
    col_req.bursts = 2'b11;
    starve_valid   = |entry_aged;
    starve_bank    = '0;
    starve_page    = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (age_grant[2][i]) begin
        starve_bank = starve_bank | line_q[i].bank;
        starve_page = starve_page | page_q[i];
      end
    end
  end

  assign taken = col_take ? col_offer : '0;
  assign entry_offered = col_offer;

  // Insert compares against the youngest queued read of each line. A read
  // picked in this cycle has left the queue, and the window orders it from
  // there. The take comes late, so it is applied last to the offered entry.
  always_comb begin
    read_match_index = '0;
    write_wait_index = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      read_match[i] = valid_q[i] && tail_q[i] && (line_q[i] == insert_line);
      write_line_match[i] = valid_q[i] && (line_q[i] == write_line);
      write_match[i] = write_line_match[i] && tail_q[i];
      if (read_match[i]) read_match_index = read_match_index | INDEX_BITS'(i);
      if (write_match[i]) write_wait_index = write_wait_index | qidx_t'(i);
    end
    insert_queued = |read_match;
    insert_prior_valid = |read_match && !(col_take && |(read_match & col_offer));
    write_wait_valid = |write_match && !(col_take && |(write_match & col_offer));
    for (int i = 0; i < QUEUE_DEPTH; i++) prior_offered[i] = col_offer[prior_index_q[i]];
  end

  // Entries. The free entry follows the line at the insert port every cycle
  // and is the youngest in the age matrix, so its data, page, age and stop
  // flags are right when it is allocated without waiting for the allocation
  // itself, which comes late from the bypass.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    page_t page_next;
    logic [AGE_BITS-1:0] age_next;

    always_comb begin
      page_next = free[i] ? insert_page :
          apply_bank_events(page_q[i], line_q[i].bank, line_q[i].row, bank_events);
      if (free[i]) age_next = '0;
      else if (age_q[i] != '1) age_next = age_q[i] + 1'b1;
      else age_next = age_q[i];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i] <= 1'b0;
        wait_valid_q[i] <= 1'b0;
        wait_index_q[i] <= '0;
        tail_q[i] <= 1'b0;
        prior_valid_q[i] <= 1'b0;
        prior_index_q[i] <= '0;
        promoted_q[i] <= 1'b0;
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
        if (alloc[i] || taken[i]) valid_q[i] <= alloc[i];
        if (alloc[i]) begin
          wait_valid_q[i] <= insert_wait_valid;
          wait_index_q[i] <= insert_wait_index;
        end else if (wait_valid_q[i] && write_retire[wait_index_q[i][INDEX_BITS-1:0]]) begin
          wait_valid_q[i] <= 1'b0;
        end

        // Order among the reads of a line, and reads that a write waits for
        if (alloc[i]) begin
          tail_q[i] <= 1'b1;
          prior_valid_q[i] <= insert_prior_valid;
          prior_index_q[i] <= read_match_index;
          promoted_q[i] <= 1'b0;
        end else begin
          if (insert_valid && read_match[i]) tail_q[i] <= 1'b0;
          if (prior_valid_q[i] && col_take && prior_offered[i]) prior_valid_q[i] <= 1'b0;
          if (write_insert && write_line_match[i]) promoted_q[i] <= 1'b1;
        end
        page_q[i] <= page_next;
        age_q[i]  <= age_next;
        aged_q[i] <= (age_next >= age_cap);
      end
    end

    // Line and ROB row are data
    always_ff @(posedge clk) begin
      if (free[i]) begin
        line_q[i] <= insert_line;
        rob_row_q[i] <= insert_rob_row;
      end
    end

    assign entry_pending[i] = valid_q[i];
    assign entry_hit[i] = valid_q[i] && page_q[i].hit;
    assign entry_miss[i] = valid_q[i] && page_q[i].open && !page_q[i].hit;
    assign entry_aged[i] = valid_q[i] && !wait_valid_q[i] && !prior_valid_q[i] && aged_q[i];
    assign entry_bank[i] = line_q[i].bank;
  end

  // Occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if ((insert_valid && free_found) != col_take) begin
      count_q <= (insert_valid && free_found) ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;

endmodule
