// Bound checker for chw_refresh_pc
module chw_refresh_checker
  import chw_pkg::*;
  import chw_refresh_pkg::*;
#(
    parameter int SID_BITS = 2,
    localparam int NUM_SIDS = 1 << SID_BITS,
    localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS,
    localparam int SID_INDEX_BITS = (SID_BITS > 0) ? SID_BITS : 1
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      refresh_enable,
    input logic                                      recfg_hold,
    input logic                                      recfg_hold_taken,
    input logic                                      hold_release,
    input logic                                      held,
    input logic                                      self_refresh,
    input logic                                      power_down,
    input logic                                      per_bank,
    input logic                                      catch_up,
    input logic                                      catch_up_paid,
    input logic           [     NUM_BANKS-1:0]       bank_open,
    input logic                                      rfm_enabled,
    input logic                                      hold_all,
    input logic                                      relief_hold,
    input logic                                      obligation_hold,
    input logic           [     NUM_BANKS-1:0]       unserved,
    input logic                                      spare,
    input logic           [LONG_TIMER_BITS-1:0]       spare_ck,
    input logic                                      refpb_fallback,
    input logic                                      refab_allowed,
    input logic                                      recfg_drain,
    input logic           [      NUM_SIDS-1:0]       sid_urgent,
    input refresh_grant_t                            row_grant,
    input logic                                      refresh_grant,
    input row_cand_t                                 refresh_cand,
    input logic                                      pc_idle,
    input logic           [     NUM_BANKS-1:0]       act_block,
    input logic           [     NUM_BANKS-1:0]       bank_hold,
    input debt_t          [      NUM_SIDS-1:0]       sid_debt,
    input logic           [      NUM_SIDS-1:0][15:0] sid_round_mask,
    input logic           [      NUM_SIDS-1:0]       sid_round_complete,
    input logic           [      NUM_SIDS-1:0]       sid_window_full,
    input logic                                      refab_done,
    input logic                                      refpb_done,
    input logic           [SID_INDEX_BITS-1:0]       refpb_sid
);

  // Ledger limits per SID
  for (genvar sid = 0; sid < NUM_SIDS; sid++) begin : g_sid
    a_debt_limit :
    assert property (@(posedge clk) disable iff (!rst_n) sid_debt[sid] <= debt_t'(DEBT_MAX))
    else $error("refresh debt of SID %0d above 8 postponed: %0d", sid, sid_debt[sid]);

    a_pull_in_limit :
    assert property (@(posedge clk) disable iff (!rst_n) sid_debt[sid] >= debt_t'(DEBT_MIN))
    else $error("refresh debt of SID %0d below the pull-in limit: %0d", sid, sid_debt[sid]);

    a_window_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (refab_done || sid_round_complete[sid]) |-> !sid_window_full[sid])
    else $error("tenth refresh of SID %0d inside one tREFI", sid);
  end

  a_refpb_once_per_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      refpb_done |-> !sid_round_mask[refpb_sid][row_grant.bank[BA_BITS-1:0]])
  else $error("REFpb to bank %0d twice in one round", row_grant.bank);

  // Candidate handshake
  a_grant_has_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_grant |-> refresh_cand.valid);

  a_no_start_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) held && $past(held) |-> !refresh_cand.valid)
  else $error("refresh candidate while held");

  // A hold passes only a PC with a SID at the fallback debt, and once the
  // sequencer has seen idle nothing starts until the hold drops
  logic [NUM_SIDS-1:0] at_fallback;

  for (genvar sid = 0; sid < NUM_SIDS; sid++) begin : g_fallback
    assign at_fallback[sid] = (sid_debt[sid] >= debt_t'(DEBT_FALLBACK));
  end

  a_hold_release_at_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_release |-> recfg_hold && !recfg_hold_taken && hold_all && (at_fallback != '0))
  else $error("reconfiguration hold passed without a SID at the fallback debt");

  a_hold_taken_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) recfg_hold_taken |-> !refresh_cand.valid)
  else $error("refresh candidate after the hold was taken");

  a_no_start_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) (!refresh_enable || self_refresh) && $past(
      !refresh_enable || self_refresh
  ) |-> !refresh_cand.valid);

  // Power-down: nothing until a SID is urgent or at the fallback debt, and
  // REFab in REFpb mode only to catch up, as the fallback, for RAA or in a
  // drain
  a_power_down_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      power_down && (sid_urgent == '0) && !refpb_fallback |=> !refresh_cand.valid)
  else $error("refresh candidate in power-down below the urgency level");

  a_refab_in_refpb_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      per_bank && !catch_up && !hold_all && !recfg_drain
      |=> !(refresh_cand.valid && refresh_cand.req.cmd == ROW_REFAB))
  else $error("REFab offered in REFpb mode outside a catch-up");

  // REFpb fallback holds the whole PC but the rows spared
  a_fallback_holds_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_enable && !self_refresh && !recfg_hold && refpb_fallback && refab_allowed
      |=> ((bank_hold | $past(spare ? unserved : '0)) == '1))
  else $error("REFpb fallback without every bank held");

  // No REFpb where REFpb mode refreshes as REFab mode, at or below the round
  // limit
  a_no_refpb_in_refab_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      !per_bank |=> !(refresh_cand.valid && refresh_cand.req.cmd == ROW_REFPB))
  else $error("REFpb offered in REFab mode or at or below the round limit");

  // No REFpb while an obligation holds every bank for its REFab
  a_no_refpb_in_obligation :
  assert property (@(posedge clk) disable iff (!rst_n)
      obligation_hold |=> !(refresh_cand.valid && refresh_cand.req.cmd == ROW_REFPB))
  else $error("REFpb offered while an obligation holds every bank");

  // Urgency during a catch-up holds the whole PC in REFpb mode too
  a_wake_holds_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_enable && !self_refresh && !recfg_hold && per_bank && catch_up &&
      (sid_urgent != '0) && refab_allowed |=> ((bank_hold | $past(spare ? unserved : '0)) == '1))
  else $error("urgency during a catch-up without every bank held");

  // Spare time of an all-bank hold
  // A row opened and not yet used stays out of the hold for the first
  // ceil(spare_ck / 3) cycles of the hold, and never longer
  int hold_cycles_q;
  logic obligation_applied;

  assign obligation_applied = refresh_enable && !self_refresh && !held && obligation_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_cycles_q <= 0;
    else if (obligation_applied) hold_cycles_q <= hold_cycles_q + 1;
    else hold_cycles_q <= 0;
  end

  a_spare_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      obligation_applied && (hold_cycles_q < (int'(spare_ck) + 2) / 3) |-> spare)
  else $error("all-bank hold without its spare time");

  a_spare_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      obligation_applied && (hold_cycles_q >= (int'(spare_ck) + 2) / 3) |=> (bank_hold == '1))
  else $error("all-bank hold still spares a row after its spare time");

  // Under traffic the catch-up ends once it has paid a REFab, no SID is
  // urgent and a row is open, so that REFpb rounds pay the later tREFI
  a_catch_up_paid_by_refab :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(catch_up_paid) |-> $past(refab_done))
  else $error("catch-up marked paid without a REFab");

  a_catch_up_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      catch_up_paid && !power_down && !self_refresh && (sid_urgent == '0) && (bank_open != '0)
      |=> !catch_up || power_down || self_refresh)
  else $error("catch-up went on under traffic after its REFab");

  c_catch_up_ends :
  cover property (@(posedge clk) disable iff (!rst_n) per_bank && $fell(catch_up) && (sid_debt != '0));

  // Without RFM in REFab mode no bank is held while a REFab cannot be paid,
  // so a relief that waits for a charge leaves only the ACT block
  a_hold_only_payable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !per_bank && !rfm_enabled && !refab_allowed |=> (bank_hold == '0))
  else $error("banks held while the REFab cannot be paid");

  c_relief_barred :
  cover property (@(posedge clk) disable iff (!rst_n)
      !per_bank && !rfm_enabled && !refab_allowed && (act_block != '0));

  // Outside the urgent REFpb banks, a hold never takes a row that was opened
  // and not yet used, unless an all-bank hold has used up its spare time
  a_hold_spares_unserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      !per_bank && (!obligation_hold || spare) |=> (bank_hold & $past(
      unserved
  )) == '0)
  else $error("refresh held a row before its first column command");

  c_relief_spares :
  cover property (@(posedge clk) disable iff (!rst_n) relief_hold && (unserved != '0));

  c_obligation_spares :
  cover property (@(posedge clk) disable iff (!rst_n)
      obligation_applied && spare && (unserved != '0));

  c_fallback :
  cover property (@(posedge clk) disable iff (!rst_n)
      refpb_fallback && refresh_grant && refresh_cand.req.cmd == ROW_REFAB);

  a_idle_no_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) pc_idle |-> !refresh_cand.valid);

  a_candidate_stable_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_cand.valid |-> refresh_cand.req.cmd inside {ROW_REFAB, ROW_REFPB, ROW_RFMAB, ROW_RFMPB});

  // Environment: an ACT block that stood for two cycles is honored
  logic [NUM_BANKS-1:0] block_one_q;
  logic [NUM_BANKS-1:0] block_two_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_one_q <= '0;
      block_two_q <= '0;
    end else begin
      block_one_q <= act_block;
      block_two_q <= block_one_q;
    end
  end

  a_act_respects_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_grant.valid && row_grant.cmd == ROW_ACT
      |-> !(block_one_q[row_grant.bank] && block_two_q[row_grant.bank]))
  else $error("ACT to bank %0d at RAAMMT", row_grant.bank);

endmodule

bind chw_refresh_pc chw_refresh_checker #(
    .SID_BITS(SID_BITS)
) u_chw_refresh_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .refresh_enable    (refresh_enable),
    .recfg_hold        (recfg_hold),
    .recfg_hold_taken  (recfg_hold_taken),
    .hold_release      (hold_release),
    .held              (held),
    .self_refresh      (self_refresh),
    .power_down        (power_down),
    .per_bank          (per_bank),
    .catch_up          (catch_up),
    .catch_up_paid     (catch_up_paid_q),
    .bank_open         (bank_open),
    .rfm_enabled       (rfm_enabled),
    .hold_all          (hold_all),
    .relief_hold       (relief_hold),
    .obligation_hold   (obligation_hold),
    .unserved          (unserved_next),
    .spare             (spare),
    .spare_ck          (spare_ck),
    .refpb_fallback    (refpb_fallback),
    .refab_allowed     (refab_allowed),
    .recfg_drain       (recfg_drain),
    .sid_urgent        (sid_urgent),
    .row_grant         (row_grant),
    .refresh_grant     (refresh_grant),
    .refresh_cand      (refresh_cand),
    .pc_idle           (pc_idle),
    .act_block         (act_block),
    .bank_hold         (bank_hold),
    .sid_debt          (sid_debt),
    .sid_round_mask    (sid_round_mask),
    .sid_round_complete(sid_round_complete),
    .sid_window_full   (sid_window_full),
    .refab_done        (refab_done),
    .refpb_done        (refpb_done),
    .refpb_sid         (refpb_sid)
);
