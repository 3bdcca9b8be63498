// Refresh and RFM scheduler of one pseudo channel. It keeps a debt ledger per
// SID and a RAA counter per bank, and offers at most one REF or RFM candidate
// per cycle, urgent work first with its banks held, then the ARFM drain, then
// opportunistic work on idle banks. Ledgers and counters follow the registered
// grant broadcast, so a command from any source is counted once. In
// power-down we let the debt grow to the urgency level and then pay it off
// with REFab in either mode, so that one wake serves several tREFI. REFpb
// rounds that fall behind to seven tREFI are paid with REFab as well. A row
// that was opened and not yet used is spared by the relief of a bank at
// RAAMMT, and by an all-bank hold for its first spare_ck CK.
module chw_refresh_pc
  import chw_pkg::*;
  import chw_refresh_pkg::*;
#(
    parameter int SID_BITS = 2,
    localparam int NUM_SIDS = 1 << SID_BITS,
    localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS,
    localparam int BANK_INDEX_BITS = $clog2(NUM_BANKS),
    localparam int SID_INDEX_BITS = (SID_BITS > 0) ? SID_BITS : 1
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic                                  refresh_enable,
    input logic                                  refi_tick,
    input ck_time_t                              now_ck,
    input logic            [      REFI_BITS-1:0] refi_ck,
    input logic            [LONG_TIMER_BITS-1:0] rfcab_ck,
    input logic            [LONG_TIMER_BITS-1:0] rfcpb_ck,
    input logic            [LONG_TIMER_BITS-1:0] spare_ck,
    input logic                                  per_bank,
    input debt_t                                 urgent_debt,
    input logic                                  raa_count_enable,
    input logic                                  rfm_recognized,
    input raa_thresholds_t                       thresholds,
    input logic                                  self_refresh,
    input logic                                  power_down,
    input logic                                  raa_clear,
    input logic                                  recfg_hold,
    input logic                                  recfg_hold_taken,
    input logic                                  recfg_drain,

    // Command path
    input  refresh_grant_t                 row_grant,
    input  logic           [NUM_BANKS-1:0] column_banks,
    input  logic           [NUM_BANKS-1:0] bank_demand,
    input  logic           [NUM_BANKS-1:0] bank_open,
    input  logic                           refresh_grant,
    output row_cand_t                      refresh_cand,
    output logic                           refresh_urgent,
    output logic           [NUM_BANKS-1:0] bank_hold,
    output logic           [NUM_BANKS-1:0] act_block,

    // Status
    output logic pc_idle,
    output logic pc_raa_zero,
    output logic pc_alarm
);

  localparam debt_t DEBT_OWED = debt_t'(REFS_PER_ROUND);
  localparam debt_t DEBT_PAY_FLOOR = debt_t'(DEBT_MIN + REFS_PER_ROUND);
  localparam int TIMER_BITS = LONG_TIMER_BITS + 1;

  typedef logic [BANK_INDEX_BITS-1:0] bank_index_t;

  function automatic bank_index_t first_bank(input logic [NUM_BANKS-1:0] banks);
    bank_index_t index = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (banks[bank]) index = bank_index_t'(bank);
    end
    return index;
  endfunction

  // First bank of the mask at or after the start, else the lowest
  function automatic bank_index_t next_bank(input logic [NUM_BANKS-1:0] banks,
                                            input bank_index_t start);
    logic [NUM_BANKS-1:0] upper;
    for (int bank = 0; bank < NUM_BANKS; bank++) upper[bank] = (bank_index_t'(bank) >= start);
    return ((banks & upper) != '0) ? first_bank(banks & upper) : first_bank(banks);
  endfunction

  function automatic logic [BA_BITS-1:0] first_ba(input logic [BANKS_PER_SID-1:0] banks);
    logic [BA_BITS-1:0] index = '0;
    for (int ba = BANKS_PER_SID - 1; ba >= 0; ba--) begin
      if (banks[ba]) index = BA_BITS'(ba);
    end
    return index;
  endfunction

  // SID selects written as muxes, so that the one-SID build has no index
  function automatic logic [BANKS_PER_SID-1:0] sid_banks(
      input logic [NUM_SIDS-1:0][BANKS_PER_SID-1:0] banks, input logic [SID_INDEX_BITS-1:0] sid);
    logic [BANKS_PER_SID-1:0] result = '0;
    for (int index = 0; index < NUM_SIDS; index++) begin
      if (sid == SID_INDEX_BITS'(index)) result = banks[index];
    end
    return result;
  endfunction

  function automatic logic sid_flag(input logic [NUM_SIDS-1:0] flags,
                                    input logic [SID_INDEX_BITS-1:0] sid);
    logic result = 1'b0;
    for (int index = 0; index < NUM_SIDS; index++) begin
      if (sid == SID_INDEX_BITS'(index)) result = flags[index];
    end
    return result;
  endfunction

  function automatic logic [TIMER_BITS-1:0] count_down(input logic [TIMER_BITS-1:0] value);
    return (value > TIMER_BITS'(CK_PER_CYCLE)) ? value - TIMER_BITS'(CK_PER_CYCLE) : '0;
  endfunction

  function automatic row_cand_t make_cand(input row_cmd_e cmd, input bank_index_t bank);
    row_cand_t cand;
    cand.valid = 1'b1;
    cand.req.cmd = cmd;
    cand.req.bank = bank_t'(bank);
    cand.req.row = '0;
    return cand;
  endfunction

  // Grant decode
  logic refab_done;
  logic refpb_done;
  logic [SID_INDEX_BITS-1:0] refpb_sid;

  assign refab_done = row_grant.valid && (row_grant.cmd == ROW_REFAB);
  assign refpb_done = row_grant.valid && (row_grant.cmd == ROW_REFPB);
  assign refpb_sid  = SID_INDEX_BITS'(row_grant.bank[BANK_BITS-1:BA_BITS]);

  // Ledgers
  debt_t [NUM_SIDS-1:0] sid_debt;
  logic [NUM_SIDS-1:0][BANKS_PER_SID-1:0] sid_round_mask;
  logic [NUM_SIDS-1:0] sid_round_complete;
  logic [NUM_SIDS-1:0] sid_window_full;
  logic [NUM_SIDS-1:0] sid_alarm;

  for (genvar sid = 0; sid < NUM_SIDS; sid++) begin : g_sid
    chw_refresh_ledger u_ledger (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (refresh_enable),
        .refi_tick     (refi_tick),
        .refab_done    (refab_done),
        .refpb_done    (refpb_done && (refpb_sid == SID_INDEX_BITS'(sid))),
        .refpb_ba      (row_grant.bank[BA_BITS-1:0]),
        .now_ck        (now_ck),
        .refi_ck       (refi_ck),
        .debt          (sid_debt[sid]),
        .round_mask    (sid_round_mask[sid]),
        .round_complete(sid_round_complete[sid]),
        .window_full   (sid_window_full[sid]),
        .alarm         (sid_alarm[sid])
    );
  end

  // RAA counters
  logic [NUM_BANKS-1:0] raa_above_imt;
  logic [NUM_BANKS-1:0] raa_at_mmt;

  chw_refresh_raa #(
      .SID_BITS(SID_BITS)
  ) u_raa (
      .clk           (clk),
      .rst_n         (rst_n),
      .count_enable  (raa_count_enable),
      .rfm_recognized(rfm_recognized),
      .thresholds    (thresholds),
      .row_grant     (row_grant),
      .raa_clear     (raa_clear),
      .raa_above_imt (raa_above_imt),
      .raa_at_mmt    (raa_at_mmt),
      .raa_zero      (pc_raa_zero)
  );

  // Rows opened and not yet used
  // An ACT in the broadcast marks its bank, and the first RD or WR or
  // anything that closes the bank clears the mark
  logic [NUM_BANKS-1:0] unserved_q;
  logic [NUM_BANKS-1:0] unserved_next;

  always_comb begin
    unserved_next = unserved_q & ~column_banks;
    if (row_grant.valid) begin
      unique case (row_grant.cmd)
        ROW_ACT: unserved_next[row_grant.bank[BANK_INDEX_BITS-1:0]] = 1'b1;
        ROW_PREPB, ROW_REFPB, ROW_RFMPB: unserved_next[row_grant.bank[BANK_INDEX_BITS-1:0]] = 1'b0;
        ROW_PREAB, ROW_REFAB, ROW_RFMAB: unserved_next = '0;
        default: ;
      endcase
    end
  end

  // Obligations per SID
  logic [NUM_SIDS-1:0] sid_owed;
  logic [NUM_SIDS-1:0] sid_can_pay;
  logic [NUM_SIDS-1:0] sid_urgent;
  logic [NUM_SIDS-1:0] sid_fallback;
  logic [NUM_SIDS-1:0] sid_round_wanted;
  logic [NUM_SIDS-1:0][BANKS_PER_SID-1:0] sid_idle_banks;
  logic [NUM_SIDS-1:0][BANKS_PER_SID-1:0] sid_closed_banks;
  logic [NUM_SIDS-1:0][BANKS_PER_SID-1:0] sid_remaining_banks;
  logic [NUM_BANKS-1:0] open_banks;
  logic [NUM_BANKS-1:0] busy_banks;

  assign open_banks = bank_open;
  assign busy_banks = bank_open | bank_demand;

  for (genvar sid = 0; sid < NUM_SIDS; sid++) begin : g_obligation
    assign sid_owed[sid] = (sid_debt[sid] >= DEBT_OWED);
    assign sid_can_pay[sid] = (sid_debt[sid] >= DEBT_PAY_FLOOR) && !sid_window_full[sid];
    assign sid_urgent[sid] = sid_owed[sid] && (sid_debt[sid] >= urgent_debt);
    assign sid_fallback[sid] = (sid_debt[sid] >= debt_t'(DEBT_FALLBACK));
    assign sid_round_wanted[sid] = (sid_owed[sid] || (sid_round_mask[sid] != '0)) &&
        !sid_window_full[sid];
    assign sid_remaining_banks[sid] = ~sid_round_mask[sid];
    assign sid_closed_banks[sid] = ~sid_round_mask[sid] &
        ~open_banks[sid*BANKS_PER_SID+:BANKS_PER_SID];
    assign sid_idle_banks[sid] = ~sid_round_mask[sid] &
        ~busy_banks[sid*BANKS_PER_SID+:BANKS_PER_SID];
  end

  // Catch-up after power-down or self-refresh
  // Debt carried out of a power state is paid with REFab whenever every bank
  // of the PC is idle, also in REFpb mode, because one REFab pays every SID
  // in a single tRFCab. It ends once no SID owes a refresh. Plain REFpb
  // rounds wait for the end, because a round takes the row slots ahead of
  // the queue and tRREFD keeps every ACT out between its REFpb.
  // Under traffic we also end it once it has paid a REFab, no SID is urgent
  // and a row is open again. Otherwise a PC that is never idle would pay
  // every later tREFI with a REFab, as in REFab mode. Waiting for the open
  // row lets the request that arrived with the wake take its ACT before a
  // plain round can.
  logic catch_up_q;
  logic catch_up_paid_q;
  logic catch_up;
  logic catch_up_busy;
  logic catch_up_next;

  assign catch_up = catch_up_q || power_down || self_refresh;
  assign catch_up_busy = catch_up_paid_q && !power_down && !self_refresh &&
      (sid_urgent == '0) && (open_banks != '0);
  assign catch_up_next = refresh_enable && (sid_owed != '0) && catch_up && !catch_up_busy;

  logic refab_allowed;
  logic all_closed;
  logic all_idle;
  logic raa_ref_need;
  logic rfm_enabled;
  logic hold_all;
  logic obligation_hold;
  logic relief_hold;
  logic wake_payment;

  assign refab_allowed = (sid_can_pay == '1);
  assign all_closed = (open_banks == '0);
  assign all_idle = (busy_banks == '0);
  assign rfm_enabled = raa_count_enable && rfm_recognized;
  assign raa_ref_need = raa_count_enable && !rfm_recognized && (raa_at_mmt != '0);

  // REFpb fallback
  // At a short tREFI the REFpb spacing and the round gaps can take nearly
  // every CK of a tREFI, and a SID under steady traffic then never catches
  // up. A SID that reaches the fallback debt holds every bank of the PC for
  // one REFab, which pays every SID and restarts the rounds.
  logic refpb_fallback;
  logic hold_release;
  logic held;

  assign refpb_fallback = per_bank && (sid_fallback != '0);

  // A new reconfiguration hold waits while a SID is at the fallback debt in
  // either mode and a REFab can pay it
  assign hold_release = recfg_hold && !recfg_hold_taken && !self_refresh &&
      (sid_fallback != '0) && refab_allowed;
  assign held = recfg_hold && !hold_release;

  // Holds for REFab
  // Urgency during a catch-up is paid with REFab in REFpb mode too, because
  // the debt that woke the channel is already urgent when traffic returns and
  // one REFab pays every SID. A relief for RAA is no obligation, so it leaves
  // a row that was opened and not yet used to its request.
  assign wake_payment = refab_allowed && per_bank && catch_up && (sid_urgent != '0);
  assign obligation_hold = refab_allowed &&
      ((!per_bank && (sid_urgent != '0)) || wake_payment || refpb_fallback || hold_release);
  assign relief_hold = refab_allowed && raa_ref_need;
  assign hold_all = obligation_hold || relief_hold;

  // Spare time of an all-bank hold
  // A row opened just before the hold keeps its bank out until its first
  // RD or WR, or until the spare time runs out. Without it, at a tREFI near
  // the REFab latency every row opened after a REFab was closed unused by
  // the next hold and no request was ever served. The time limit keeps the
  // REFab latency bounded when the opening request waits for a write batch.
  logic hold_applied;
  logic [TIMER_BITS-1:0] spare_wait_q;
  logic spare;

  assign hold_applied = refresh_enable && !self_refresh && !held;
  assign spare = (spare_wait_q != '0);

  // Timers in CK: tRFCpb after a completed round, and the tRFC of our own
  // last command for the idle report. Both add the grant-to-pin margin.
  logic [TIMER_BITS-1:0] round_wait_q;
  logic [TIMER_BITS-1:0] rfc_wait_q;
  logic grant_pending_q;
  logic round_ok;

  assign round_ok = (round_wait_q == '0);

  // Urgent REFpb targets: a SID over the urgency level and up to
  // URGENT_HOLD_BANKS of its banks still due, held until refreshed. Holding a
  // few banks together lets their precharges and tRP overlap, and a REFpb
  // goes to whichever held bank closes first. Holding the whole SID would stop
  // all of its traffic for the rest of the round.
  localparam int URGENT_HOLD_BANKS = 4;

  typedef struct packed {
    logic [SID_INDEX_BITS-1:0] sid;
    logic [BANKS_PER_SID-1:0]  banks;
  } refpb_lock_t;

  function automatic logic [BANKS_PER_SID-1:0] lowest_banks(input logic [BANKS_PER_SID-1:0] banks);
    logic [BANKS_PER_SID-1:0] chosen;
    int taken;
    chosen = '0;
    taken  = 0;
    for (int ba = 0; ba < BANKS_PER_SID; ba++) begin
      if (banks[ba] && taken < URGENT_HOLD_BANKS) begin
        chosen[ba] = 1'b1;
        taken++;
      end
    end
    return chosen;
  endfunction

  refpb_lock_t refpb_lock_q;
  refpb_lock_t refpb_lock_next;
  logic [BANKS_PER_SID-1:0] refpb_lock_live;
  logic [BANKS_PER_SID-1:0] lock_round_mask;
  logic [BANKS_PER_SID-1:0] lock_open_banks;
  logic [BANKS_PER_SID-1:0] lock_ready_banks;
  logic lock_sid_urgent;
  logic [NUM_SIDS-1:0] sid_urgent_pb;
  logic [SID_INDEX_BITS-1:0] urgent_sid;
  logic [BANKS_PER_SID-1:0] urgent_idle_banks;
  logic [BANKS_PER_SID-1:0] urgent_closed_banks;
  logic [BANKS_PER_SID-1:0] urgent_remaining_banks;
  logic [BANKS_PER_SID-1:0] urgent_banks;
  logic [BA_BITS-1:0] lock_ba;

  assign sid_urgent_pb = sid_urgent & ~sid_window_full;
  assign lock_round_mask = sid_banks(sid_round_mask, refpb_lock_q.sid);
  assign lock_open_banks = sid_banks(open_banks, refpb_lock_q.sid);
  assign lock_sid_urgent = sid_flag(sid_urgent_pb, refpb_lock_q.sid);
  assign refpb_lock_live = (per_bank && lock_sid_urgent) ? refpb_lock_q.banks & ~lock_round_mask :
      '0;
  assign lock_ready_banks = refpb_lock_live & ~lock_open_banks;
  assign lock_ba = first_ba(lock_ready_banks);

  always_comb begin
    urgent_sid = '0;
    for (int sid = NUM_SIDS - 1; sid >= 0; sid--) begin
      if (sid_urgent_pb[sid]) urgent_sid = SID_INDEX_BITS'(sid);
    end
  end

  assign urgent_idle_banks = sid_banks(sid_idle_banks, urgent_sid);
  assign urgent_closed_banks = sid_banks(sid_closed_banks, urgent_sid);
  assign urgent_remaining_banks = sid_banks(sid_remaining_banks, urgent_sid);

  // Idle banks first, then closed ones, then any bank still due
  always_comb begin
    if (urgent_idle_banks != '0) urgent_banks = lowest_banks(urgent_idle_banks);
    else if (urgent_closed_banks != '0) urgent_banks = lowest_banks(urgent_closed_banks);
    else urgent_banks = lowest_banks(urgent_remaining_banks);
  end

  always_comb begin
    refpb_lock_next = refpb_lock_q;
    refpb_lock_next.banks = refpb_lock_live;
    if (refpb_lock_live == '0) begin
      refpb_lock_next.sid   = urgent_sid;
      refpb_lock_next.banks = (per_bank && (sid_urgent_pb != '0)) ? urgent_banks : '0;
    end
  end

  // Urgent RFM targets: every bank at RAAMMT, held until its RFM. The closed
  // ones take turns from the bank after the last RFMpb, so none is passed
  // over for a bank that keeps coming back to RAAMMT.
  logic [NUM_BANKS-1:0] rfm_banks;
  logic [NUM_BANKS-1:0] rfm_ready_banks;
  bank_index_t rfm_start_q;

  assign rfm_banks = rfm_enabled ? raa_at_mmt : '0;
  assign rfm_ready_banks = rfm_banks & ~open_banks;

  // Opportunistic choices
  logic [NUM_SIDS-1:0] sid_pb_ready;
  logic [SID_INDEX_BITS-1:0] pb_sid;
  logic [BA_BITS-1:0] pb_ba;
  logic [NUM_BANKS-1:0] rfm_idle_banks;

  for (genvar sid = 0; sid < NUM_SIDS; sid++) begin : g_ready
    assign sid_pb_ready[sid] = sid_round_wanted[sid] && (sid_idle_banks[sid] != '0);
  end

  always_comb begin
    pb_sid = '0;
    for (int sid = NUM_SIDS - 1; sid >= 0; sid--) begin
      if (sid_pb_ready[sid]) pb_sid = SID_INDEX_BITS'(sid);
    end
  end

  assign pb_ba = first_ba(sid_banks(sid_idle_banks, pb_sid));
  assign rfm_idle_banks = raa_above_imt & ~busy_banks;

  // Candidate selection, highest priority first
  // In power-down nothing is offered until a SID turns urgent, and that
  // candidate wakes the channel. The pick never looks at this cycle's grant.
  // A granted candidate is replaced by none, and the next pick follows from
  // the ledgers two cycles later. No REFpb is offered while an obligation
  // holds every bank for a REFab, because each one would push the REFab
  // later. A PC that enters REFpb mode at 8 postponed, when a commit raises
  // tREFI above the round limit, has no tREFI to spare for them.
  logic pick_allowed;
  row_cand_t cand_pick;
  logic urgent_pick;
  row_cand_t cand_next;
  logic urgent_next;

  assign pick_allowed = refresh_enable && !self_refresh && !held && !grant_pending_q &&
      (!power_down || (sid_urgent != '0) || refpb_fallback || hold_release);

  always_comb begin
    cand_pick   = '0;
    urgent_pick = 1'b0;
    if (pick_allowed) begin
      if (hold_all && all_closed) begin
        cand_pick   = make_cand(ROW_REFAB, '0);
        urgent_pick = 1'b1;
      end else if (per_bank && catch_up && (sid_owed != '0) && refab_allowed && all_idle) begin
        cand_pick   = make_cand(ROW_REFAB, '0);
        urgent_pick = (sid_urgent != '0);
      end else if (lock_ready_banks != '0 && round_ok && !obligation_hold) begin
        cand_pick   = make_cand(ROW_REFPB, bank_index_t'({refpb_lock_q.sid, lock_ba}));
        urgent_pick = 1'b1;
      end else if ((rfm_ready_banks != '0) && round_ok) begin
        cand_pick   = make_cand(ROW_RFMPB, next_bank(rfm_ready_banks, rfm_start_q));
        urgent_pick = 1'b1;
      end else if (recfg_drain && !pc_raa_zero && rfm_enabled && all_closed && round_ok) begin
        cand_pick = make_cand(ROW_RFMAB, '0);
      end else if (recfg_drain && !pc_raa_zero && !rfm_enabled && all_closed && refab_allowed) begin
        cand_pick = make_cand(ROW_REFAB, '0);
      end else if (!per_bank && (sid_owed != '0) && refab_allowed && all_idle) begin
        cand_pick = make_cand(ROW_REFAB, '0);
      end else if (per_bank && !catch_up && !obligation_hold && (sid_pb_ready != '0) && round_ok)
      begin
        cand_pick = make_cand(ROW_REFPB, bank_index_t'({pb_sid, pb_ba}));
      end else if (rfm_enabled && (rfm_idle_banks != '0) && round_ok) begin
        cand_pick = make_cand(ROW_RFMPB, first_bank(rfm_idle_banks));
      end
    end
  end

  assign cand_next   = refresh_grant ? '0 : cand_pick;
  assign urgent_next = !refresh_grant && urgent_pick;

  // Bank holds
  logic [NUM_BANKS-1:0] hold_next;

  always_comb begin
    hold_next = '0;
    if (hold_applied) begin
      if (obligation_hold) hold_next = spare ? ~unserved_next : '1;
      else if (relief_hold) hold_next = ~unserved_next;
      for (int ba = 0; ba < BANKS_PER_SID; ba++) begin
        if (refpb_lock_next.banks[ba])
          hold_next[bank_index_t'({refpb_lock_next.sid, BA_BITS'(ba)})] = 1'b1;
      end
      hold_next |= rfm_banks & ~unserved_next;
    end
  end

  // Timer loads
  logic own_grant;
  logic own_grant_all_bank;
  logic [TIMER_BITS-1:0] rfc_load;

  assign own_grant = refresh_grant && refresh_cand.valid;
  assign own_grant_all_bank = (refresh_cand.req.cmd == ROW_REFAB) ||
      (refresh_cand.req.cmd == ROW_RFMAB);
  assign rfc_load = TIMER_BITS'(own_grant_all_bank ? rfcab_ck : rfcpb_ck) +
      TIMER_BITS'(GRANT_TO_PIN_CK);

  // Registers
  row_cand_t cand_q;
  logic urgent_q;
  logic [NUM_BANKS-1:0] hold_q;
  logic alarm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= '0;
      urgent_q <= 1'b0;
      hold_q <= '0;
      refpb_lock_q <= '0;
      rfm_start_q <= '0;
      unserved_q <= '0;
      catch_up_q <= 1'b0;
      catch_up_paid_q <= 1'b0;
      round_wait_q <= '0;
      rfc_wait_q <= '0;
      spare_wait_q <= '0;
      grant_pending_q <= 1'b0;
      alarm_q <= 1'b0;
    end else begin
      cand_q <= cand_next;
      urgent_q <= urgent_next;
      hold_q <= hold_next;
      refpb_lock_q <= refresh_enable ? refpb_lock_next : '0;
      unserved_q <= unserved_next;
      if (row_grant.valid && row_grant.cmd == ROW_RFMPB) begin
        rfm_start_q <= row_grant.bank[BANK_INDEX_BITS-1:0] + 1'b1;
      end
      catch_up_q <= catch_up_next;
      catch_up_paid_q <= catch_up_next && (catch_up_paid_q || refab_done);
      grant_pending_q <= own_grant;
      alarm_q <= (sid_alarm != '0);

      if (sid_round_complete != '0) begin
        round_wait_q <= TIMER_BITS'(rfcpb_ck) + TIMER_BITS'(GRANT_TO_PIN_CK);
      end else if (round_wait_q != '0) begin
        round_wait_q <= count_down(round_wait_q);
      end

      if (own_grant) rfc_wait_q <= rfc_load;
      else if (rfc_wait_q != '0) rfc_wait_q <= count_down(rfc_wait_q);

      if (!(hold_applied && obligation_hold)) spare_wait_q <= TIMER_BITS'(spare_ck);
      else if (spare_wait_q != '0) spare_wait_q <= count_down(spare_wait_q);
    end
  end

  assign refresh_cand = cand_q;
  assign refresh_urgent = urgent_q;
  assign bank_hold = hold_q;
  assign act_block = raa_at_mmt;
  assign pc_idle = !cand_q.valid && !grant_pending_q && (rfc_wait_q == '0) && !hold_release;
  assign pc_alarm = alarm_q;

endmodule
