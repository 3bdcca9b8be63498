// Bound checker for chw_bank_timer
module chw_bank_timer_checker
  import chw_pkg::*;
  import chw_cmd_pkg::*;
#(
    parameter  int SID_BITS    = 2,
    localparam int NUM_BANKS   = BANKS_PER_SID << SID_BITS,
    localparam int SIDS        = 1 << SID_BITS,
    localparam int SID_ENTRIES = (SID_BITS > 0) ? SIDS : 2
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input row_grant_t                                         pack_timer_row_grant,
    input col_place_t    [            1:0]                    pack_timer_col_grant,
    input logic          [  NUM_BANKS-1:0]                    open_q,
    input logic          [  NUM_BANKS-1:0]                    auto_pre_q,
    input bank_timers_t  [  NUM_BANKS-1:0]                    bank_q,
    input bank_written_t [  NUM_BANKS-1:0]                    written_q,
    input half_count_t   [BANK_GROUPS-1:0]                    group_rd_q,
    input half_count_t   [BANK_GROUPS-1:0]                    group_wr_q,
    input half_count_t   [       SIDS-1:0]                    sid_rd_q,
    input half_count_t                                        round_q,
    input logic          [SID_ENTRIES-1:0][BANKS_PER_SID-1:0] round_done_q,
    input bank_masks_t   [  NUM_BANKS-1:0]                    bank_mask_q,
    input pc_masks_t                                          pc_mask_q,
    input slot_mask_t    [BANK_GROUPS-1:0]                    group_rd_mask_q,
    input slot_mask_t    [BANK_GROUPS-1:0]                    group_wr_mask_q,
    input slot_mask_t    [       SIDS-1:0]                    sid_rd_mask_q,
    input half_count_t                                        rrd_q,
    input half_count_t   [   FAW_ACTS-1:0]                    faw_q,
    input half_count_t                                        rfc_q,
    input half_count_t                                        pc_rd_q,
    input half_count_t                                        pc_wr_q,
    input timer_ready_t                                       ready_q,
    input logic          [  NUM_BANKS-1:0]                    bank_act_hit,
    input logic          [  NUM_BANKS-1:0]                    bank_reopen_hit,
    input logic          [  NUM_BANKS-1:0][              1:0] bank_col_hit,
    input logic          [  NUM_BANKS-1:0][              1:0] bank_close_hit,
    input logic                                               row_act,
    input logic                                               row_pb_refresh,
    input logic                                               row_ab_refresh,
    input half_mask_t                                         preab_ready_q,
    input half_mask_t                                         idle_ready_q,
    input logic                                               all_closed_q
);

  // The reopen and precharge timers are the larger of the timer and the
  // value written in the previous cycle
  function automatic half_count_t larger(half_count_t a, half_count_t b);
    return (a > b) ? a : b;
  endfunction

  // Same mask as ready_by, as one shift rather than a loop over the halves,
  // because every bank needs several of them each cycle
  function automatic ready_mask_t expired_by(half_count_t value);
    if (value[HALF_COUNT_BITS-1:HALF_INDEX_BITS] != '0) return '0;
    return ready_mask_t'({HALF_LIMIT{1'b1}} << value[HALF_INDEX_BITS-1:0]);
  endfunction

  half_count_t [NUM_BANKS-1:0] reopen_at;
  half_count_t [NUM_BANKS-1:0] pre_at;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      reopen_at[b] = larger(bank_q[b].act, written_q[b].act);
      pre_at[b] = larger(bank_q[b].pre, written_q[b].pre);
    end
  end

  function automatic logic all_banks_precharge_by(int half);
    logic ready;
    ready = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (int'(pre_at[b]) > half) ready = 1'b0;
    end
    return ready;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic half_mask_t act_halves(ready_mask_t mask);
    return mask[HALVES_PER_CYCLE+1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  row_grant_t row;
  int row_bank;
  int act_t;

  assign row = pack_timer_row_grant;
  assign row_bank = int'(row.req.bank);
  assign act_t = int'(row.half) + 2;

  // Row grants meet the timers they read
  a_act_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd == ROW_ACT |->
      !open_q[row_bank] && row.half[0] == 1'b0 && int'(reopen_at[row_bank]) <= act_t &&
      (!auto_pre_q[row_bank] || int'(bank_q[row_bank].ap_close) <= act_t) &&
      int'(rrd_q) <= act_t && int'(faw_q[FAW_ACTS-1]) <= act_t && int'(rfc_q) <= act_t)
  else $error("ACT granted against its bank timers");

  a_prepb_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd == ROW_PREPB |-> int'(pre_at[row_bank]) <= int'(row.half))
  else $error("PREpb granted inside tRAS, tRTP or tWR");

  a_preab_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd == ROW_PREAB |-> all_banks_precharge_by(
      int'(row.half)
  ))
  else $error("PREab granted inside tRAS, tRTP or tWR of some bank");

  a_refresh_rising :
  assert property (@(posedge clk) disable iff (!rst_n) row.valid && is_refresh(
      row.req.cmd
  ) |-> row.half[0] == 1'b0)
  else $error("refresh granted on a falling edge");

  a_refab_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd inside {ROW_REFAB, ROW_RFMAB} |-> open_q == '0)
  else $error("all-bank refresh with a bank open");

  // Per-bank refresh only to a closed bank
  a_refpb_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd inside {ROW_REFPB, ROW_RFMPB} |-> !open_q[row_bank])
  else $error("per-bank refresh to an open bank");

  // Column grants meet their bank, PC and ordering rules
  for (genvar j = 0; j < 2; j++) begin : g_col
    col_place_t col;
    int col_bank;
    int col_half;
    assign col = pack_timer_col_grant[j];
    assign col_bank = int'(col.req.bank);
    assign col_half = 2 * int'(col.slot);

    a_rd_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        col.valid && col.req.cmd == COL_RD |->
        open_q[col_bank] && int'(bank_q[col_bank].rd) <= col_half && int'(pc_rd_q) <= col_half)
    else $error("RD granted to a closed bank or inside tRCDRD or tCCDS");

    a_wr_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        col.valid && col.req.cmd == COL_WR |->
        open_q[col_bank] && int'(bank_q[col_bank].wr) <= col_half && int'(pc_wr_q) <= col_half)
    else $error("WR granted to a closed bank or inside tRCDWR, tCCDS or tRTW");

    a_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n) col.valid |-> col.slot < 2'd3)
    else $error("column slot out of range");
  end

  a_col_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_timer_col_grant[1].valid |->
      pack_timer_col_grant[0].valid && pack_timer_col_grant[0].slot < pack_timer_col_grant[1].slot)
  else $error("second column grant not after the first");

  // State follows the grants
  a_act_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd == ROW_ACT |=> open_q[$past(
      row_bank
  )])
  else $error("ACT did not open its bank");

  a_preab_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd == ROW_PREAB |=> open_q == '0)
  else $error("PREab left a bank open");

  // Readiness for the queue holds at the grant stage it was computed for,
  // unless a later grant moved the timer. The per-bank attempts are kept as
  // vectors of armed banks, one stage a cycle, so that one property checks
  // every bank.
  logic [NUM_BANKS-1:0] state_touch;
  logic [NUM_BANKS-1:0] pre_touch;
  logic [NUM_BANKS-1:0] pre_armed_q;
  logic [NUM_BANKS-1:0] act_armed_q;
  logic [NUM_BANKS-1:0] act_armed_2q;
  logic [NUM_BANKS-1:0] rd_armed_q;
  logic [NUM_BANKS-1:0] rd_armed_2q;
  logic [NUM_BANKS-1:0] wr_armed_q;
  logic [NUM_BANKS-1:0] wr_armed_2q;
  logic [NUM_BANKS-1:0] pre_holds;
  logic [NUM_BANKS-1:0] act_holds;
  logic [NUM_BANKS-1:0] rd_holds;
  logic [NUM_BANKS-1:0] wr_holds;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      state_touch[b] = bank_act_hit[b] || bank_reopen_hit[b] || (|bank_close_hit[b]);
      pre_touch[b] = state_touch[b] || (|bank_col_hit[b]);
      pre_holds[b] = int'(pre_at[b]) <= HALVES_PER_CYCLE - 1;
      act_holds[b] = int'(reopen_at[b]) <= HALVES_PER_CYCLE &&
          (!auto_pre_q[b] || int'(bank_q[b].ap_close) <= HALVES_PER_CYCLE);
      rd_holds[b] = int'(bank_q[b].rd) <= HALVES_PER_CYCLE - 2;
      wr_holds[b] = int'(bank_q[b].wr) <= HALVES_PER_CYCLE - 2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_armed_q  <= '0;
      act_armed_q  <= '0;
      act_armed_2q <= '0;
      rd_armed_q   <= '0;
      rd_armed_2q  <= '0;
      wr_armed_q   <= '0;
      wr_armed_2q  <= '0;
    end else begin
      pre_armed_q  <= ready_q.pre[NUM_BANKS-1:0] & ~pre_touch;
      act_armed_q  <= ready_q.act[NUM_BANKS-1:0] & ~state_touch;
      act_armed_2q <= act_armed_q & ~state_touch;
      rd_armed_q   <= ready_q.rd[NUM_BANKS-1:0] & ~state_touch;
      rd_armed_2q  <= rd_armed_q & ~state_touch;
      wr_armed_q   <= ready_q.wr[NUM_BANKS-1:0] & ~state_touch;
      wr_armed_2q  <= wr_armed_q & ~state_touch;
    end
  end

  // A check over every bank reports each bank that failed in the sampled
  // values. The loop index and the copy are static because an action block
  // cannot declare them.
  int report_bank;
  logic [NUM_BANKS-1:0] report_failed;

  a_pre_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_armed_q & ~pre_holds) == '0)
  else begin
    report_failed = $sampled(pre_armed_q & ~pre_holds);
    for (report_bank = 0; report_bank < NUM_BANKS; report_bank++) begin
      if (report_failed[report_bank] !== 1'b0) begin
        $error("PRE reported ready but not legal in the next cycle");
      end
    end
  end

  a_act_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (act_armed_2q & ~act_holds) == '0)
  else begin
    report_failed = $sampled(act_armed_2q & ~act_holds);
    for (report_bank = 0; report_bank < NUM_BANKS; report_bank++) begin
      if (report_failed[report_bank] !== 1'b0) begin
        $error("ACT reported ready but not legal two cycles later");
      end
    end
  end

  a_rd_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_armed_2q & ~rd_holds) == '0)
  else begin
    report_failed = $sampled(rd_armed_2q & ~rd_holds);
    for (report_bank = 0; report_bank < NUM_BANKS; report_bank++) begin
      if (report_failed[report_bank] !== 1'b0) begin
        $error("RD reported ready but not legal two cycles later");
      end
    end
  end

  a_wr_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_armed_2q & ~wr_holds) == '0)
  else begin
    report_failed = $sampled(wr_armed_2q & ~wr_holds);
    for (report_bank = 0; report_bank < NUM_BANKS; report_bank++) begin
      if (report_failed[report_bank] !== 1'b0) begin
        $error("WR reported ready but not legal two cycles later");
      end
    end
  end

  a_pc_act_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_q.pc_act && !row_act && !row_pb_refresh && !row_ab_refresh |=>
      int'(faw_q[FAW_ACTS-1]) <= HALVES_PER_CYCLE && int'(rrd_q) <= HALVES_PER_CYCLE &&
      int'(rfc_q) <= HALVES_PER_CYCLE)
  else $error("ACT reported ready for the PC but tRRD, tFAW or tRFC not met in the next cycle");

  a_pc_act_next_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_q.pc_act_next && row_act |=> int'(faw_q[FAW_ACTS-1]) <= HALVES_PER_CYCLE)
  else $error("second ACT reported ready but tFAW not met in the next cycle");

  // Registered masks equal a direct compare of the timers they stand for
  bank_masks_t [NUM_BANKS-1:0] bank_mask_expected;

  half_mask_t  [NUM_BANKS-1:0] pre_start;
  half_mask_t  [NUM_BANKS-1:0] avail_start;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_mask
    ready_mask_t avail;
    assign avail = expired_by(reopen_at[b]) & (auto_pre_q[b] ? expired_by(bank_q[b].ap_close) : '1);
    assign pre_start[b] = start_halves(expired_by(pre_at[b]));
    assign avail_start[b] = start_halves(avail);
    assign bank_mask_expected[b] = '{
            act: open_q[b] ? '0 : (RISING_HALVES & act_halves(avail)),
            pre: pre_start[b],
            idle: open_q[b] ? '0 : (RISING_HALVES & avail_start[b]),
            rd: open_q[b] ? start_slots(expired_by(bank_q[b].rd)) : '0,
            wr: open_q[b] ? start_slots(expired_by(bank_q[b].wr)) : '0
        };
  end

  bank_masks_t [NUM_BANKS-1:0] report_mask;
  bank_masks_t [NUM_BANKS-1:0] report_expected;

  a_bank_mask :
  assert property (@(posedge clk) disable iff (!rst_n) bank_mask_q == bank_mask_expected)
  else begin
    report_mask = $sampled(bank_mask_q);
    report_expected = $sampled(bank_mask_expected);
    for (report_bank = 0; report_bank < NUM_BANKS; report_bank++) begin
      if (report_mask[report_bank] !== report_expected[report_bank]) begin
        $error("bank %0d masks differ from its timers", report_bank);
      end
    end
  end

  ready_mask_t rrd_by;
  ready_mask_t rfc_by;
  ready_mask_t round_by;
  pc_masks_t   expect_pc_mask;

  assign rrd_by = expired_by(rrd_q);
  assign rfc_by = expired_by(rfc_q);
  assign round_by = expired_by(round_q);
  assign expect_pc_mask = '{
          act: act_halves(rrd_by & expired_by(faw_q[FAW_ACTS-1]) & rfc_by),
          pb: start_halves(rrd_by & rfc_by & round_by),
          rfc: rfc_by,
          round: start_halves(round_by),
          rd: start_slots(expired_by(pc_rd_q)),
          wr: start_slots(expired_by(pc_wr_q))
      };

  a_pc_mask :
  assert property (@(posedge clk) disable iff (!rst_n) pc_mask_q == expect_pc_mask)
  else $error("PC masks differ from the PC timers");

  for (genvar g = 0; g < BANK_GROUPS; g++) begin : g_group_mask
    a_group_mask :
    assert property (@(posedge clk) disable iff (!rst_n) group_rd_mask_q[g] == start_slots(
        expired_by(group_rd_q[g])
    ) && group_wr_mask_q[g] == start_slots(
        expired_by(group_wr_q[g])
    ))
    else $error("bank group %0d masks differ from its timers", g);
  end

  for (genvar sid = 0; sid < SIDS; sid++) begin : g_sid_mask
    a_sid_mask :
    assert property (@(posedge clk) disable iff (!rst_n) sid_rd_mask_q[sid] == start_slots(
        expired_by(sid_rd_q[sid])
    ))
    else $error("SID %0d read mask differs from its timer", sid);
  end

  // Masks over every bank
  // They are never ahead of the banks' own timers, and they are exact
  // unless a grant of the previous cycle wrote a bank timer.
  half_mask_t pre_all;
  half_mask_t avail_all;
  logic any_grant;

  always_comb begin
    pre_all   = '1;
    avail_all = '1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      pre_all &= pre_start[b];
      avail_all &= avail_start[b];
    end
  end

  assign any_grant = row.valid || pack_timer_col_grant[0].valid || pack_timer_col_grant[1].valid;

  a_all_bank_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (preab_ready_q & ~pre_all) == '0 && (idle_ready_q & ~avail_all) == '0 &&
      (!all_closed_q || open_q == '0))
  else $error("masks over every bank ahead of the bank timers");

  a_all_bank_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      !any_grant |=> preab_ready_q == pre_all && idle_ready_q == avail_all &&
      all_closed_q == (open_q == '0))
  else $error("masks over every bank behind the bank timers without a grant");

  // A REFpb goes only to a bank not yet refreshed in its round
  a_refpb_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      row.valid && row.req.cmd == ROW_REFPB |->
      !round_done_q[row_bank/BANKS_PER_SID][row_bank%BANKS_PER_SID])
  else $error("REFpb to a bank already refreshed in this round");

  // tFAW entries age in order
  for (genvar i = 1; i < FAW_ACTS; i++) begin : g_faw
    a_faw_order :
    assert property (@(posedge clk) disable iff (!rst_n) faw_q[i] <= faw_q[i-1])
    else $error("tFAW window out of order");
  end

endmodule

bind chw_bank_timer chw_bank_timer_checker #(
    .SID_BITS(SID_BITS)
) u_chw_bank_timer_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pack_timer_row_grant(pack_timer_row_grant),
    .pack_timer_col_grant(pack_timer_col_grant),
    .open_q              (open_q),
    .auto_pre_q          (auto_pre_q),
    .bank_q              (bank_q),
    .written_q           (written_q),
    .group_rd_q          (group_rd_q),
    .group_wr_q          (group_wr_q),
    .sid_rd_q            (sid_rd_q),
    .round_q             (round_q),
    .round_done_q        (round_done_q),
    .bank_mask_q         (bank_mask_q),
    .pc_mask_q           (pc_mask_q),
    .group_rd_mask_q     (group_rd_mask_q),
    .group_wr_mask_q     (group_wr_mask_q),
    .sid_rd_mask_q       (sid_rd_mask_q),
    .rrd_q               (rrd_q),
    .faw_q               (faw_q),
    .rfc_q               (rfc_q),
    .pc_rd_q             (pc_rd_q),
    .pc_wr_q             (pc_wr_q),
    .ready_q             (ready_q),
    .bank_act_hit        (bank_act_hit),
    .bank_reopen_hit     (bank_reopen_hit),
    .bank_col_hit        (bank_col_hit),
    .bank_close_hit      (bank_close_hit),
    .row_act             (row_act),
    .row_pb_refresh      (row_pb_refresh),
    .row_ab_refresh      (row_ab_refresh),
    .preab_ready_q       (preab_ready_q),
    .idle_ready_q        (idle_ready_q),
    .all_closed_q        (all_closed_q)
);
