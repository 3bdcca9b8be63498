// Column issue window of the transaction queue
//
// Picked requests wait in WINDOW_DEPTH slots, and two candidate registers
// offer one burst each to the command packer. A candidate register keeps one
// request from its first burst to its last, so the bursts of a request go out
// in order and auto-precharge rides only on the last one. Two free registers
// take the oldest waiting slot and its best partner, and a register that
// frees beside a busy one takes only a request that can follow the busy one
// 2 CK later. Pass counts on the waiting slots and on the registers keep
// either kind of load from passing a request without bound. A request of a
// line that an older slot still holds waits in its slot until that slot's
// last burst is granted, so the requests of one line are issued whole and in
// pick order.
module chw_txq_window
  import chw_pkg::*;
  import chw_txq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              bg_aware,
    input  logic      [             1:0][1:0] bg_sel,
    // pick
    input  logic                              pick_valid,
    input  win_req_t                          pick_req,
    output logic                              pick_ready,
    // banks where the page policy allows auto-precharge
    input  logic      [   MAX_BANKS-1:0]      close_allowed,
    // candidates and grants
    output col_cand_t [  CAND_PORTS-1:0]      cand_q,
    input  logic      [  CAND_PORTS-1:0]      cand_grant,
    // write data staging
    output logic                              stage_valid_q,
    output win_t                              stage_slot_q,
    output qidx_t                             stage_row_q,
    // last WR of a write entry granted in the previous cycle
    output logic      [  CAND_PORTS-1:0]      written_valid_q,
    output qidx_t     [  CAND_PORTS-1:0]      written_index_q,
    // occupancy
    output logic      [   MAX_BANKS-1:0]      bank_busy,
    output logic      [      NUM_BG-1:0]      group_busy,
    output logic      [MAX_SID_BITS-1:0]      stream_sid,
    output logic                              idle_q
);

  logic [WINDOW_DEPTH-1:0] slot_valid_q;
  logic [WINDOW_DEPTH-1:0] slot_offered_q;
  win_req_t [WINDOW_DEPTH-1:0] slot_req_q;
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] slot_after_q;  // older slots of the same line
  logic [WINDOW_DEPTH-1:0] slot_blocked_q;

  logic [WINDOW_DEPTH-1:0] pick_line_match;
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] slot_after_d;

  logic [WINDOW_DEPTH-1:0] slot_valid_d;
  logic [WINDOW_DEPTH-1:0] slot_offered_d;
  col_cand_t [CAND_PORTS-1:0] cand_d;

  logic [CAND_PORTS-1:0] granted;
  logic [CAND_PORTS-1:0] slot_done;
  logic [WINDOW_DEPTH-1:0] waiting;
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] same_bank;
  logic [WINDOW_DEPTH-1:0][BG_BITS-1:0] slot_group_q;
  logic [CAND_PORTS-1:0][BG_BITS-1:0] cand_group;
  logic [WINDOW_DEPTH-1:0][MAX_SID_BITS-1:0] slot_sid;
  logic [CAND_PORTS-1:0][MAX_SID_BITS-1:0] cand_sid;
  win_t free_slot;
  logic pick_fire;
  logic pick_first_half;
  logic pick_single;
  logic pick_close;
  logic pick_direct;
  logic [WINDOW_DEPTH-1:0] slot_first_half;
  logic [WINDOW_DEPTH-1:0] slot_single;
  logic [WINDOW_DEPTH-1:0] slot_close;
  col_cand_t [WINDOW_DEPTH-1:0] slot_cand;
  col_cand_t pick_cand;
  col_cand_t [CAND_PORTS-1:0] next_half_cand;

  // Next state for every combination of this cycle's column grants
  localparam int GRANT_COMBOS = 1 << CAND_PORTS;
  col_cand_t [GRANT_COMBOS-1:0][CAND_PORTS-1:0] combo_cand;
  logic [GRANT_COMBOS-1:0][WINDOW_DEPTH-1:0] combo_valid;
  logic [GRANT_COMBOS-1:0][WINDOW_DEPTH-1:0] combo_offered;

  logic [WINDOW_DEPTH-1:0] oldest;
  logic [WINDOW_DEPTH-1:0] second;
  logic [CAND_PORTS-1:0][WINDOW_DEPTH-1:0] preferred;
  logic [MAX_SID_BITS-1:0] last_sid_q;
  logic [CAND_PORTS-1:0][WINDOW_DEPTH-1:0] follows_other;
  logic [CAND_PORTS-1:0] pick_follows_other;
  logic [WINDOW_DEPTH-1:0] pick_follows_slot;
  logic [BG_BITS-1:0] pick_group;

  // Pass counts. A waiting slot counts the loads of other requests while it
  // is the oldest waiting slot, and a register counts the requests that the
  // other register finishes while its own gets no grant.
  localparam int PASS_BITS = $clog2(WINDOW_DEPTH);
  localparam int SLOT_PASS_LIMIT = WINDOW_DEPTH - 1;
  localparam int CAND_PASS_LIMIT = 3;
  logic [WINDOW_DEPTH-1:0][PASS_BITS-1:0] slot_passes_q;
  logic [WINDOW_DEPTH-1:0][PASS_BITS-1:0] slot_passes_d;
  logic [WINDOW_DEPTH-1:0] slot_due_q;
  logic oldest_due;
  logic [CAND_PORTS-1:0][1:0] cand_passes_q;
  logic [CAND_PORTS-1:0][1:0] cand_passes_d;
  logic [CAND_PORTS-1:0][WINDOW_DEPTH-1:0] load_request;
  logic [GRANT_COMBOS-1:0] combo_pass;
  logic [GRANT_COMBOS-1:0][CAND_PORTS-1:0][1:0] combo_cand_passes;

  // A burst can follow another 2 CK later only in the same SID and, with
  // BG_AWARE, in another bank group
  function automatic logic can_follow(input logic [MAX_SID_BITS-1:0] sid,
                                      input logic [BG_BITS-1:0] group,
                                      input logic [MAX_SID_BITS-1:0] lead_sid,
                                      input logic [BG_BITS-1:0] lead_group, input logic aware);
    return (sid == lead_sid) && (!aware || group != lead_group);
  endfunction

  // Candidate for one burst of a request
  function automatic col_cand_t make_cand(input req_kind_e kind, input bank_t bank,
                                          input logic [COL_PAIR_BITS-1:0] col_pair,
                                          input qidx_t index, input win_t slot, input logic half,
                                          input logic last, input logic auto_pre);
    col_cand_t cand;
    cand = '0;
    cand.valid = 1'b1;
    cand.req.cmd = (kind == KIND_WRITE) ? COL_WR : COL_RD;
    cand.req.bank = bank;
    cand.req.col = {col_pair, half};
    cand.req.auto_pre = auto_pre;
    if (kind == KIND_READ) cand.tag.dest = TAG_ROB;
    else cand.tag.dest = TAG_RMW;
    if (kind != KIND_WRITE) begin
      cand.tag.index = index;
      cand.tag.half  = half;
    end
    cand.win_slot = slot;
    if (kind != KIND_READ) cand.wq_index = index;
    cand.last = last;
    return cand;
  endfunction

  // Slot relations
  always_comb begin
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      slot_sid[s] = slot_req_q[s].line.bank[BANK_BITS-1:BA_BITS];
    end
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      for (int t = 0; t < WINDOW_DEPTH; t++) begin
        same_bank[s][t] = (s != t) && slot_valid_q[t] &&
            (slot_req_q[s].line.bank == slot_req_q[t].line.bank);
      end
    end
    for (int k = 0; k < CAND_PORTS; k++) begin
      cand_group[k] = slot_group_q[cand_q[k].win_slot];
      cand_sid[k]   = slot_sid[cand_q[k].win_slot];
    end
    waiting   = slot_valid_q & ~slot_offered_q & ~slot_blocked_q;
    free_slot = '0;
    for (int s = WINDOW_DEPTH - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) free_slot = win_t'(s);
    end
  end

  assign pick_ready = !(&slot_valid_q);

  // Waiting slot choices: oldest, the oldest that can follow it if there is
  // one, and for each register the oldest that can follow the other
  // register's request. The second choice is made for every slot that could
  // be the oldest and then selected, so it does not wait for the first
  // arbiter. Once a waiting slot has been passed SLOT_PASS_LIMIT times, each
  // register takes the oldest waiting slot, whether or not it can follow.
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] second_if;
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] second_if_grant;

  always_comb begin
    for (int h = 0; h < WINDOW_DEPTH; h++) begin
      logic [WINDOW_DEPTH-1:0] others;
      logic [WINDOW_DEPTH-1:0] partners;
      for (int s = 0; s < WINDOW_DEPTH; s++) begin
        others[s] = waiting[s] && (s != h);
        partners[s] =
            can_follow(slot_sid[s], slot_group_q[s], slot_sid[h], slot_group_q[h], bg_aware);
      end
      second_if[h] = (|(others & partners)) ? (others & partners) : others;
    end
    oldest_due = |(waiting & slot_due_q);
    for (int k = 0; k < CAND_PORTS; k++) begin
      for (int s = 0; s < WINDOW_DEPTH; s++) begin
        follows_other[k][s] =
            can_follow(slot_sid[s], slot_group_q[s], cand_sid[1-k], cand_group[1-k], bg_aware);
      end
      load_request[k] = oldest_due ? waiting : waiting & follows_other[k];
    end
  end

  chw_age_matrix #(
      .DEPTH(WINDOW_DEPTH),
      .PORTS(1)
  ) u_age_first (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(pick_fire),
      .insert_index(free_slot),
      .request     (waiting),
      .rank        ('0),
      .grant       (oldest)
  );

  chw_age_matrix #(
      .DEPTH(WINDOW_DEPTH),
      .PORTS(WINDOW_DEPTH)
  ) u_age_second (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(pick_fire),
      .insert_index(free_slot),
      .request     (second_if),
      .rank        ('0),
      .grant       (second_if_grant)
  );

  chw_age_matrix #(
      .DEPTH(WINDOW_DEPTH),
      .PORTS(CAND_PORTS)
  ) u_age_preferred (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(pick_fire),
      .insert_index(free_slot),
      .request     (load_request),
      .rank        ('0),
      .grant       (preferred)
  );

  always_comb begin
    second = '0;
    for (int h = 0; h < WINDOW_DEPTH; h++) begin
      if (oldest[h]) second = second | second_if_grant[h];
    end
  end

  // Per-slot view for loading a candidate
  always_comb begin
    pick_fire = pick_valid && pick_ready;
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      slot_first_half[s] = !slot_req_q[s].bursts[0];
      slot_single[s] = (slot_req_q[s].bursts != 2'b11);
      slot_close[s] = close_allowed[slot_req_q[s].line.bank] && !(|same_bank[s]) &&
          !(pick_fire && pick_req.line.bank == slot_req_q[s].line.bank);
    end
    // The pick is compared with every slot and the candidate's slot selects
    // the result, so the compare does not wait for the candidate's slot read
    pick_group = bank_group(pick_req.line.bank[BA_BITS-1:0], bg_sel);
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      pick_follows_slot[s] = can_follow(pick_req.line.bank[BANK_BITS-1:BA_BITS], pick_group,
                                        slot_sid[s], slot_group_q[s], bg_aware);
    end
    for (int k = 0; k < CAND_PORTS; k++) begin
      pick_follows_other[k] = pick_follows_slot[cand_q[1-k].win_slot];
    end
    pick_first_half = !pick_req.bursts[0];
    pick_single = (pick_req.bursts != 2'b11);
    pick_close = close_allowed[pick_req.line.bank];
    for (int t = 0; t < WINDOW_DEPTH; t++) begin
      pick_line_match[t] = slot_valid_q[t] && slot_req_q[t].line == pick_req.line;
    end
    // A write of one burst waits a cycle in its slot before it is offered.
    // In its pick cycle its own entry still counts as a hit of the row, which
    // would keep auto-precharge off the burst on a known conflict. A pick of a
    // line that a slot still holds waits behind that slot.
    pick_direct = !(pick_req.kind == KIND_WRITE && pick_single) && !(|pick_line_match);
    for (int t = 0; t < WINDOW_DEPTH; t++) begin
      if (slot_valid_q[t] && slot_req_q[t].line.bank == pick_req.line.bank) pick_close = 1'b0;
    end
  end

  // First burst of every waiting slot and of this cycle's pick, and the
  // second burst of each candidate, all built ahead of the grants
  always_comb begin
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      slot_cand[s] = make_cand(
        slot_req_q[s].kind,
        slot_req_q[s].line.bank,
        slot_req_q[s].line.col_pair,
        slot_req_q[s].index,
        win_t'(s),
        slot_first_half[s],
        slot_single[s],
        slot_single[s] && slot_close[s]
      );
    end
    pick_cand = make_cand(
      pick_req.kind,
      pick_req.line.bank,
      pick_req.line.col_pair,
      pick_req.index,
      free_slot,
      pick_first_half,
      pick_single,
      pick_single && pick_close
    );
    for (int k = 0; k < CAND_PORTS; k++) begin
      next_half_cand[k] = make_cand(
        slot_req_q[cand_q[k].win_slot].kind,
        slot_req_q[cand_q[k].win_slot].line.bank,
        slot_req_q[cand_q[k].win_slot].line.col_pair,
        slot_req_q[cand_q[k].win_slot].index,
        cand_q[k].win_slot,
        1'b1,
        1'b1,
        slot_close[cand_q[k].win_slot]
      );
    end
  end

  // Refill of the candidate registers. The grants arrive late in the cycle,
  // so the next state is worked out for each of their combinations and the
  // grants only select among the results.
  always_comb begin
    for (int g = 0; g < GRANT_COMBOS; g++) begin
      logic [CAND_PORTS-1:0] done;
      logic [CAND_PORTS-1:0] need;
      logic [CAND_PORTS-1:0] load_slot;
      logic [CAND_PORTS-1:0][WINDOW_DEPTH-1:0] load_onehot;
      logic [CAND_PORTS-1:0] load_pick;
      logic [CAND_PORTS-1:0] held;

      for (int k = 0; k < CAND_PORTS; k++) begin
        done[k] = cand_q[k].valid && g[k] && cand_q[k].last;
        need[k] = !cand_q[k].valid || done[k];
      end

      for (int k = 0; k < CAND_PORTS; k++) begin
        combo_cand_passes[g][k] = cand_passes_q[k];
        if (need[k]) combo_cand_passes[g][k] = '0;
        else if (!g[k] && done[1-k]) combo_cand_passes[g][k] = cand_passes_q[k] + 2'd1;
        held[k] = (combo_cand_passes[g][k] == 2'(CAND_PASS_LIMIT));
      end

      load_slot     = '0;
      load_onehot   = '0;
      load_pick     = '0;
      combo_pass[g] = 1'b0;
      if (need[0] && need[1]) begin
        load_slot[0]   = |oldest;
        load_onehot[0] = oldest;
        load_slot[1]   = |oldest && |second;
        load_onehot[1] = second;
        load_pick[0]   = !(|oldest) && pick_direct;
        load_pick[1]   = |oldest && !(|second) && pick_direct;
      end else begin
        // Beside a busy register only a request that can follow it 2 CK later
        // is loaded, also from the pick. Another one would not issue any
        // sooner and would block the register for a better partner. A
        // register that has passed the other one CAND_PASS_LIMIT times stays
        // empty, because the packer grants whichever burst is legal and a
        // steady partner could otherwise keep the other request waiting.
        for (int k = 0; k < CAND_PORTS; k++) begin
          if (need[k] && !held[1-k]) begin
            load_slot[k]   = |load_request[k];
            load_onehot[k] = preferred[k];
            load_pick[k]   = !(|waiting) && pick_direct && pick_follows_other[k];
            combo_pass[g]  = |load_request[k] && !(|(preferred[k] & oldest));
          end
        end
      end

      combo_valid[g]   = slot_valid_q;
      combo_offered[g] = slot_offered_q;
      for (int k = 0; k < CAND_PORTS; k++) begin
        if (done[k]) begin
          combo_valid[g][cand_q[k].win_slot]   = 1'b0;
          combo_offered[g][cand_q[k].win_slot] = 1'b0;
        end
      end

      for (int k = 0; k < CAND_PORTS; k++) begin
        combo_cand[g][k] = cand_q[k];
        if (cand_q[k].valid && g[k] && !cand_q[k].last) begin
          combo_cand[g][k] = next_half_cand[k];
        end else if (need[k] && load_slot[k]) begin
          combo_cand[g][k] = '0;
          for (int s = 0; s < WINDOW_DEPTH; s++) begin
            if (load_onehot[k][s]) combo_cand[g][k] = combo_cand[g][k] | slot_cand[s];
          end
          combo_offered[g] = combo_offered[g] | load_onehot[k];
        end else if (need[k] && load_pick[k] && pick_fire) begin
          combo_cand[g][k] = pick_cand;
        end else if (need[k]) begin
          combo_cand[g][k] = '0;
        end
      end

      if (pick_fire) begin
        combo_valid[g][free_slot]   = 1'b1;
        combo_offered[g][free_slot] = |load_pick;
      end
    end
  end

  // Late select by the grants
  always_comb begin
    for (int k = 0; k < CAND_PORTS; k++) begin
      granted[k]   = cand_q[k].valid && cand_grant[k];
      slot_done[k] = granted[k] && cand_q[k].last;
    end
    slot_valid_d = combo_valid[cand_grant];
    slot_offered_d = combo_offered[cand_grant];
    cand_d = combo_cand[cand_grant];
    cand_passes_d = combo_cand_passes[cand_grant];
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      slot_passes_d[s] = slot_passes_q[s];
      if (pick_fire && free_slot == win_t'(s)) slot_passes_d[s] = '0;
      else if (oldest[s] && combo_pass[cand_grant]) slot_passes_d[s] = slot_passes_q[s] + 1'b1;
    end
  end

  // Older slots of the same line, dropped as their last bursts are granted
  always_comb begin
    for (int s = 0; s < WINDOW_DEPTH; s++) slot_after_d[s] = slot_after_q[s] & slot_valid_d;
    if (pick_fire) slot_after_d[free_slot] = pick_line_match & slot_valid_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_offered_q <= '0;
      slot_after_q <= '0;
      slot_blocked_q <= '0;
      cand_q <= '0;
      slot_passes_q <= '0;
      slot_due_q <= '0;
      cand_passes_q <= '0;
      stage_valid_q <= 1'b0;
      stage_slot_q <= '0;
      stage_row_q <= '0;
      last_sid_q <= '0;
      written_valid_q <= '0;
      written_index_q <= '0;
      idle_q <= 1'b1;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_offered_q <= slot_offered_d;
      slot_after_q <= slot_after_d;
      for (int s = 0; s < WINDOW_DEPTH; s++) slot_blocked_q[s] <= |slot_after_d[s];
      cand_q <= cand_d;
      slot_passes_q <= slot_passes_d;
      for (int s = 0; s < WINDOW_DEPTH; s++) begin
        slot_due_q[s] <= (slot_passes_d[s] == PASS_BITS'(SLOT_PASS_LIMIT));
      end
      cand_passes_q <= cand_passes_d;
      stage_valid_q <= pick_fire && (pick_req.kind == KIND_WRITE);
      if (pick_fire) begin
        stage_slot_q <= free_slot;
        stage_row_q  <= pick_req.index;
        last_sid_q   <= pick_req.line.bank[BANK_BITS-1:BA_BITS];
      end
      for (int k = 0; k < CAND_PORTS; k++) begin
        written_valid_q[k] <= slot_done[k] && (cand_q[k].req.cmd == COL_WR);
        if (slot_done[k]) written_index_q[k] <= cand_q[k].wq_index;
      end
      idle_q <= (slot_valid_d == '0);
    end
  end

  // Slot contents are data, written only at pick. The bank group is kept
  // from the pick because bg_sel changes only while the window is empty.
  always_ff @(posedge clk) begin
    if (pick_fire) begin
      slot_req_q[free_slot]   <= pick_req;
      slot_group_q[free_slot] <= bank_group(pick_req.line.bank[BA_BITS-1:0], bg_sel);
    end
  end

  // The SID the queue should pick for: that of a request being issued, whose
  // bursts need a partner of the same SID in another bank group
  always_comb begin
    if (cand_q[0].valid) stream_sid = cand_q[0].req.bank[BANK_BITS-1:BA_BITS];
    else if (cand_q[1].valid) stream_sid = cand_q[1].req.bank[BANK_BITS-1:BA_BITS];
    else stream_sid = last_sid_q;
  end

  // Occupancy by bank and bank group
  always_comb begin
    bank_busy  = '0;
    group_busy = '0;
    for (int s = 0; s < WINDOW_DEPTH; s++) begin
      if (slot_valid_q[s]) begin
        bank_busy[slot_req_q[s].line.bank] = 1'b1;
        group_busy[slot_group_q[s]] = 1'b1;
      end
    end
  end

endmodule
