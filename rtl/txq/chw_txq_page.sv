// Page policy and row candidate of the transaction queue
//
// We summarize the queued entries per bank (row hits, requests for another
// row, aged requests for another row) one cycle after their state, and search
// the banks for a PRE of each class into registers, in rotation. The row
// candidate is then a select by class among those choices, the queues' ACT
// offers and the kept candidate: PRE for a bank that refresh holds, PRE for an
// aged request's bank, ACT for an aged request, ACT for the oldest request,
// PRE on a known conflict, and last PRE after the idle time.
module chw_txq_page
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    parameter  int SID_BITS    = 2,
    localparam int NUM_BANKS   = BANKS_PER_SID << SID_BITS,
    localparam int COUNT_BITS  = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic          [            7:0] idle_close,
    // queued entries
    input  logic          [ COUNT_BITS-1:0] read_count,
    input  logic          [ COUNT_BITS-1:0] write_count,
    input  logic          [QUEUE_DEPTH-1:0] read_pending,
    input  logic          [QUEUE_DEPTH-1:0] read_hit,
    input  logic          [QUEUE_DEPTH-1:0] read_miss,
    input  bank_t         [QUEUE_DEPTH-1:0] read_bank,
    input  logic          [QUEUE_DEPTH-1:0] write_pending,
    input  logic          [QUEUE_DEPTH-1:0] write_hit,
    input  logic          [QUEUE_DEPTH-1:0] write_miss,
    input  bank_t         [QUEUE_DEPTH-1:0] write_bank,
    input  logic                            read_starve_valid,
    input  bank_t                           read_starve_bank,
    input  page_t                           read_starve_page,
    input  logic                            write_starve_valid,
    input  bank_t                           write_starve_bank,
    input  page_t                           write_starve_page,
    input  logic          [  MAX_BANKS-1:0] window_bank_busy,
    input  logic          [  MAX_BANKS-1:0] bank_open_q,
    input  logic          [  MAX_BANKS-1:0] bank_open_now,
    input  logic          [  MAX_BANKS-1:0] bank_unserved,
    // bank timer readiness
    input  logic          [  MAX_BANKS-1:0] pre_ready,
    input  logic                            pc_act_ready,
    input  logic                            pc_act_next_ready,
    // refresh and reconfiguration
    input  logic          [  MAX_BANKS-1:0] refresh_hold,
    input  logic          [  MAX_BANKS-1:0] refresh_act_block,
    input  logic                            quiesce,
    // ACT offers of the queues
    input  logic                            write_mode_next,
    input  logic                            read_act_valid,
    input  bank_t                           read_act_bank,
    input  row_t                            read_act_row,
    input  logic                            read_act_aged,
    input  logic                            write_act_valid,
    input  bank_t                           write_act_bank,
    input  row_t                            write_act_row,
    input  logic                            write_act_aged,
    output logic                            read_act_take,
    output logic                            write_act_take,
    // column offers and bypass of this cycle, grants of the previous one,
    // and the column candidates
    input  bank_ref_t     [ CAND_PORTS-1:0] pick_refs,
    input  bank_events_t                    bank_events,
    input  col_cand_t     [ CAND_PORTS-1:0] col_cand_q,
    // registered PRE choices, which the bypass yields to
    output bank_ref_t     [PRE_CHOICES-1:0] pre_choices,
    // row candidate
    output row_cand_t                       row_cand_q,
    input  logic                            row_grant,
    // masks for the pick and the window
    output logic          [  MAX_BANKS-1:0] col_stop,
    output logic          [  MAX_BANKS-1:0] act_stop,
    output closing_refs_t                   closing,
    output bank_ref_t                       row_pending,
    output logic          [  MAX_BANKS-1:0] close_allowed,
    output logic          [  MAX_BANKS-1:0] demand_q
);

  typedef enum logic [2:0] {
    ROW_CLASS_IDLE_PRE,
    ROW_CLASS_CONFLICT_PRE,
    ROW_CLASS_ACT,
    ROW_CLASS_AGED_ACT,
    ROW_CLASS_AGED_PRE,
    ROW_CLASS_HOLD_PRE
  } row_class_e;

  // Queue level from which a row no queued request hits is closed by
  // auto-precharge
  localparam int LOADED_LEVEL = QUEUE_DEPTH / 4;

  logic loaded_q;
  logic [MAX_BANKS-1:0] hit_any_q;
  logic [MAX_BANKS-1:0] miss_any_q;
  logic [MAX_BANKS-1:0] aged_miss_q;
  logic [MAX_BANKS-1:0] hit_any_d;
  logic [MAX_BANKS-1:0] miss_any_d;
  logic [MAX_BANKS-1:0] aged_miss_d;
  logic [MAX_BANKS-1:0] demand_d;
  logic [MAX_BANKS-1:0] idle;
  logic [MAX_BANKS-1:0] cand_pre_mask_q;
  logic [MAX_BANKS-1:0] can_close;
  logic [MAX_BANKS-1:0] pre_hold;
  logic [MAX_BANKS-1:0] pre_aged;
  logic [MAX_BANKS-1:0] pre_conflict;
  logic [MAX_BANKS-1:0] pre_idle;
  logic [MAX_BANKS-1:0] pre_reason;
  logic [MAX_BANKS-1:0] protected_bank;
  logic [MAX_BANKS-1:0] touched;
  logic [MAX_BANKS-1:0] pre_ok;
  logic [MAX_BANKS-1:0] reason_aged;
  logic [MAX_BANKS-1:0] reason_conflict;
  logic [MAX_BANKS-1:0] reason_idle;
  logic [MAX_BANKS-1:0] hold_open;
  logic [MAX_BANKS-1:0] aged_open;
  logic [MAX_BANKS-1:0] conflict_open;
  logic [MAX_BANKS-1:0] idle_open;
  logic [PRE_CHOICES-1:0] ready_seen_d;
  logic [PRE_CHOICES-1:0] ready_seen_q;

  // Registered PRE choice of each class
  logic hold_found_q;
  logic aged_found_q;
  logic conflict_found_q;
  logic idle_found_q;
  bank_t hold_bank_q;
  bank_t aged_bank_q;
  bank_t conflict_bank_q;
  bank_t idle_bank_q;
  logic hold_found_d;
  logic aged_found_d;
  logic conflict_found_d;
  logic idle_found_d;
  bank_t hold_bank_d;
  bank_t aged_bank_d;
  bank_t conflict_bank_d;
  bank_t idle_bank_d;

  // Fresh row command for the PC's ACT readiness without and with an ACT
  // granted in this cycle
  localparam int ACT_CASES = 2;
  row_class_e row_class_q;
  row_cand_t [ACT_CASES-1:0] fresh;
  logic [ACT_CASES-1:0][MAX_BANKS-1:0] fresh_pre_mask;
  row_class_e [ACT_CASES-1:0] fresh_class;
  logic [ACT_CASES-1:0] fresh_read;
  logic [ACT_CASES-1:0] fresh_write;
  logic keep;
  logic write_wins_tie_q;
  logic act_granted;
  logic row_load;
  bank_t pre_start_q;
  logic [MAX_BANKS-1:0] pre_upper;

  function automatic logic [MAX_BANKS-1:0] bank_mask(input bank_t bank);
    logic [MAX_BANKS-1:0] mask;
    mask = '0;
    mask[bank] = 1'b1;
    return mask;
  endfunction

  function automatic bank_t lowest_bank(input logic [MAX_BANKS-1:0] mask);
    bank_t bank;
    bank = '0;
    for (int b = MAX_BANKS - 1; b >= 0; b--) begin
      if (mask[b]) bank = bank_t'(b);
    end
    return bank;
  endfunction

  // First bank of the mask at or after the rotation start, else the lowest
  function automatic logic first_bank(input logic [MAX_BANKS-1:0] mask,
                                      input logic [MAX_BANKS-1:0] upper, output bank_t bank);
    if (|(mask & upper)) bank = lowest_bank(mask & upper);
    else bank = lowest_bank(mask);
    return |mask;
  endfunction

  // Per-bank summary of the queues
  always_comb begin
    hit_any_d = '0;
    miss_any_d = '0;
    aged_miss_d = '0;
    demand_d = window_bank_busy;
    // The oldest aged request of each queue stops the row hits of its bank
    // when it needs another row, so the bank drains and is reopened for it
    if (read_starve_valid && read_starve_page.open && !read_starve_page.hit) begin
      aged_miss_d[read_starve_bank] = 1'b1;
    end
    if (write_starve_valid && write_starve_page.open && !write_starve_page.hit) begin
      aged_miss_d[write_starve_bank] = 1'b1;
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (read_hit[i]) hit_any_d[read_bank[i]] = 1'b1;
      if (read_miss[i]) miss_any_d[read_bank[i]] = 1'b1;
      if (read_pending[i]) demand_d[read_bank[i]] = 1'b1;
      if (write_hit[i]) hit_any_d[write_bank[i]] = 1'b1;
      if (write_miss[i]) miss_any_d[write_bank[i]] = 1'b1;
      if (write_pending[i]) demand_d[write_bank[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_any_q <= '0;
      miss_any_q <= '0;
      aged_miss_q <= '0;
      demand_q <= '0;
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= (COUNT_BITS + 1)'(read_count) + (COUNT_BITS + 1)'(write_count) >=
          (COUNT_BITS + 1)'(LOADED_LEVEL);
      hit_any_q <= hit_any_d;
      miss_any_q <= miss_any_d;
      aged_miss_q <= aged_miss_d;
      demand_q <= demand_d;
    end
  end

  // Idle time of each open bank
  for (genvar b = 0; b < MAX_BANKS; b++) begin : g_idle
    if (b < NUM_BANKS) begin : g_used
      logic [7:0] idle_count_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) idle_count_q <= '0;
        else if (!bank_open_now[b] || hit_any_q[b] || window_bank_busy[b]) idle_count_q <= '0;
        else if (idle_count_q != idle_close) idle_count_q <= idle_count_q + 1'b1;
      end

      assign idle[b] = (idle_close != '0) && (idle_count_q == idle_close);
    end else begin : g_unused
      assign idle[b] = 1'b0;
    end
  end

  // Banks that may be precharged. The search leaves out the bank of a PRE
  // in the row candidate, so a command in flight is not chosen again before
  // its grant shows. That bank comes from its own register, because the
  // candidate's bank field fans out to every queued entry and its decode
  // was too slow in front of the searches. The banks of ACT offers and of
  // an ACT candidate are closed, so they are left out already. The PRE
  // readiness reaches one cycle less far than a registered choice needs, so
  // a class searches only its ready banks when it had one in the previous
  // cycle, and otherwise all of them, which lets a PRE go out at tRAS. The
  // select then checks the readiness.
  always_comb begin
    can_close = bank_open_q & ~window_bank_busy & ~cand_pre_mask_q;
    for (int b = 0; b < MAX_BANKS; b++) pre_upper[b] = (bank_t'(b) >= pre_start_q);
    // A bank opened for a queued request waits for that request's column
    // command before an aged request of the other row may close it. Column
    // commands enter the window only once tRCD allows them, and two aged
    // requests of the two queues would otherwise close each other's rows
    // forever. The first column command ends the protection, so a stream
    // of row hits still cannot hold off an aged request.
    protected_bank = bank_unserved & hit_any_q;
    reason_aged = aged_miss_q & ~protected_bank;
    reason_conflict = miss_any_q & ~hit_any_q;
    reason_idle = idle & ~hit_any_q;
    hold_open = refresh_hold & can_close;
    aged_open = reason_aged & can_close;
    conflict_open = reason_conflict & can_close;
    idle_open = reason_idle & can_close;
    ready_seen_d = {
      |(idle_open & pre_ready),
      |(conflict_open & pre_ready),
      |(aged_open & pre_ready),
      |(hold_open & pre_ready)
    };
    pre_hold = hold_open & (ready_seen_q[0] ? pre_ready : '1);
    pre_aged = aged_open & (ready_seen_q[1] ? pre_ready : '1);
    pre_conflict = conflict_open & (ready_seen_q[2] ? pre_ready : '1);
    pre_idle = idle_open & (ready_seen_q[3] ? pre_ready : '1);
    pre_reason = refresh_hold | reason_aged | reason_conflict | idle;
  end

  // PRE searches, one register per class
  always_comb begin
    hold_found_d = first_bank(pre_hold, pre_upper, hold_bank_d);
    aged_found_d = first_bank(pre_aged, pre_upper, aged_bank_d);
    conflict_found_d = first_bank(pre_conflict, pre_upper, conflict_bank_d);
    idle_found_d = first_bank(pre_idle, pre_upper, idle_bank_d);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q <= '0;
      hold_found_q <= 1'b0;
      aged_found_q <= 1'b0;
      conflict_found_q <= 1'b0;
      idle_found_q <= 1'b0;
      hold_bank_q <= '0;
      aged_bank_q <= '0;
      conflict_bank_q <= '0;
      idle_bank_q <= '0;
    end else begin
      ready_seen_q <= ready_seen_d;
      hold_found_q <= hold_found_d;
      aged_found_q <= aged_found_d;
      conflict_found_q <= conflict_found_d;
      idle_found_q <= idle_found_d;
      hold_bank_q <= hold_bank_d;
      aged_bank_q <= aged_bank_d;
      conflict_bank_q <= conflict_bank_d;
      idle_bank_q <= idle_bank_d;
    end
  end

  // Banks where a registered PRE choice still holds. A grant of the previous
  // cycle, the row candidate's own bank and a column offer of this cycle
  // each drop the choice. A column candidate with auto-precharge is in the
  // window, so its bank is already left out, and the bypass yields to every
  // registered choice.
  always_comb begin
    touched = '0;
    for (int e = 0; e < NUM_BANK_EVENTS; e++) begin
      if (bank_events[e].valid) begin
        if (bank_events[e].kind == BANK_CLOSE_ALL) touched = '1;
        else touched[bank_events[e].bank] = 1'b1;
      end
    end
    pre_ok = bank_open_q & ~window_bank_busy & ~cand_pre_mask_q & pre_ready & ~touched;
    for (int r = 0; r < CAND_PORTS; r++) begin
      if (pick_refs[r].valid) pre_ok[pick_refs[r].bank] = 1'b0;
    end
  end

  always_comb begin
    pre_choices[0].valid = hold_found_q;
    pre_choices[0].bank  = hold_bank_q;
    pre_choices[1].valid = aged_found_q;
    pre_choices[1].bank  = aged_bank_q;
    pre_choices[2].valid = conflict_found_q;
    pre_choices[2].bank  = conflict_bank_q;
    pre_choices[3].valid = idle_found_q;
    pre_choices[3].bank  = idle_bank_q;
  end

  // Fresh row command, a select among registered choices. The queues drop
  // an ACT offer to the row candidate's bank themselves.
  always_comb begin
    bank_t pre_bank;
    logic [MAX_BANKS-1:0] pre_mask;
    logic hold_found;
    logic aged_found;
    logic conflict_found;
    logic idle_found;
    logic read_offered;
    logic write_offered;
    logic act_offered;
    logic act_aged;
    logic use_read;
    bank_t act_bank;
    row_t act_row;

    hold_found = hold_found_q && refresh_hold[hold_bank_q] && pre_ok[hold_bank_q];
    aged_found = aged_found_q && reason_aged[aged_bank_q] && pre_ok[aged_bank_q];
    conflict_found = conflict_found_q && reason_conflict[conflict_bank_q] &&
        pre_ok[conflict_bank_q];
    idle_found = idle_found_q && reason_idle[idle_bank_q] && pre_ok[idle_bank_q];

    read_offered = read_act_valid;
    write_offered = write_act_valid;
    act_offered = read_offered || write_offered;
    if (read_offered && write_offered) begin
      if (read_act_aged != write_act_aged) act_aged = 1'b1;
      else act_aged = read_act_aged;
      if (read_act_aged != write_act_aged) use_read = read_act_aged;
      else use_read = !write_wins_tie_q;
    end else begin
      act_aged = read_offered ? read_act_aged : write_act_aged;
      use_read = read_offered;
    end
    act_bank = use_read ? read_act_bank : write_act_bank;
    act_row  = use_read ? read_act_row : write_act_row;

    for (int c = 0; c < ACT_CASES; c++) begin
      logic act_valid;
      act_valid = act_offered && ((c == 0) ? pc_act_ready : pc_act_next_ready);

      fresh_class[c] = ROW_CLASS_IDLE_PRE;
      pre_bank = idle_bank_q;
      pre_mask = bank_mask(idle_bank_q);
      if (hold_found) begin
        fresh_class[c] = ROW_CLASS_HOLD_PRE;
        pre_bank = hold_bank_q;
        pre_mask = bank_mask(hold_bank_q);
      end else if (aged_found) begin
        fresh_class[c] = ROW_CLASS_AGED_PRE;
        pre_bank = aged_bank_q;
        pre_mask = bank_mask(aged_bank_q);
      end else if (act_valid && act_aged) begin
        fresh_class[c] = ROW_CLASS_AGED_ACT;
      end else if (act_valid) begin
        fresh_class[c] = ROW_CLASS_ACT;
      end else if (conflict_found) begin
        fresh_class[c] = ROW_CLASS_CONFLICT_PRE;
        pre_bank = conflict_bank_q;
        pre_mask = bank_mask(conflict_bank_q);
      end

      fresh[c] = '0;
      fresh_pre_mask[c] = '0;
      fresh_read[c] = 1'b0;
      fresh_write[c] = 1'b0;
      if (fresh_class[c] == ROW_CLASS_AGED_ACT || fresh_class[c] == ROW_CLASS_ACT) begin
        // The queues see a new hold one cycle late, so the ACT is checked here
        fresh[c].valid = !refresh_hold[act_bank] && !refresh_act_block[act_bank];
        fresh[c].req.cmd = ROW_ACT;
        fresh[c].req.bank = act_bank;
        fresh[c].req.row = act_row;
        fresh_read[c] = fresh[c].valid && use_read;
        fresh_write[c] = fresh[c].valid && !use_read;
      end else begin
        fresh[c].valid = fresh_class[c] != ROW_CLASS_IDLE_PRE || idle_found;
        fresh[c].req.cmd = ROW_PREPB;
        fresh[c].req.bank = pre_bank;
        fresh_pre_mask[c] = fresh[c].valid ? pre_mask : '0;
      end
    end
  end

  // The fresh choice leaves out the candidate's own bank, so an offered
  // command that was not granted stays while it is still ready and needed
  // and nothing of a higher class came up. The grant arrives late, so it
  // only enables the register and selects between the two fresh choices: an
  // ACT granted now takes one tFAW entry from the next ACT.
  always_comb begin
    logic  still_needed;
    bank_t bank;
    bank = row_cand_q.req.bank;
    if (row_cand_q.req.cmd == ROW_ACT) begin
      still_needed = !refresh_hold[bank] && !refresh_act_block[bank] && !quiesce &&
          !bank_open_now[bank] && pc_act_ready;
    end else begin
      still_needed = bank_open_q[bank] && !window_bank_busy[bank] && pre_reason[bank] &&
          pre_ready[bank];
    end
    keep = row_cand_q.valid && still_needed && !(fresh[0].valid && fresh_class[0] > row_class_q);
    act_granted = row_grant && row_cand_q.valid && row_cand_q.req.cmd == ROW_ACT;
    row_load = row_grant || !keep;
    read_act_take = row_load && (act_granted ? fresh_read[1] : fresh_read[0]);
    write_act_take = row_load && (act_granted ? fresh_write[1] : fresh_write[0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_cand_q <= '0;
      row_class_q <= ROW_CLASS_IDLE_PRE;
      cand_pre_mask_q <= '0;
    end else if (row_load) begin
      row_cand_q <= act_granted ? fresh[1] : fresh[0];
      row_class_q <= act_granted ? fresh_class[1] : fresh_class[0];
      cand_pre_mask_q <= act_granted ? fresh_pre_mask[1] : fresh_pre_mask[0];
    end
  end

  // Tie flag for the ACT offers, kept as the pick keeps its own. After an
  // aged ACT of one queue is taken, the next tie goes to the other queue, so
  // an aged read's ACT waits for at most one aged write's ACT. While neither
  // queue holds an aged request, ties follow the batch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_wins_tie_q <= 1'b0;
    else if (read_act_take && read_act_aged) write_wins_tie_q <= 1'b1;
    else if (write_act_take && write_act_aged) write_wins_tie_q <= 1'b0;
    else if (!read_starve_valid && !write_starve_valid) write_wins_tie_q <= write_mode_next;
  end

  // Rotation: the search for a bank to precharge starts after the last one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_start_q <= '0;
    end else if (row_cand_q.valid && row_grant && row_cand_q.req.cmd == ROW_PREPB) begin
      pre_start_q <= row_cand_q.req.bank + 1'b1;
    end
  end

  // Masks for the queues and the window. The queues register the stop masks
  // per entry, so a hold stops picks from the next cycle on, while the banks
  // that the offered commands close are compared in the same cycle.
  always_comb begin
    col_stop = refresh_hold | (aged_miss_q & ~protected_bank);
    act_stop = refresh_hold | refresh_act_block;
    closing[0].valid = row_cand_q.valid && row_cand_q.req.cmd == ROW_PREPB;
    closing[0].bank = row_cand_q.req.bank;
    for (int k = 0; k < CAND_PORTS; k++) begin
      closing[1+k].valid = col_cand_q[k].valid && col_cand_q[k].req.auto_pre;
      closing[1+k].bank  = col_cand_q[k].req.bank;
    end
    row_pending.valid = row_cand_q.valid;
    row_pending.bank = row_cand_q.req.bank;
    // Under load a row that no queued request hits is closed with the last
    // burst, which saves a PRE on the row bus. A light queue keeps the row
    // open for a later hit. The summary of this cycle is used because a
    // request picked in the previous cycle is often granted in this one and
    // must not count as a hit of its own row.
    close_allowed = refresh_hold | aged_miss_q | (miss_any_d & ~hit_any_d) |
        (loaded_q ? ~hit_any_d : '0);
  end

endmodule
