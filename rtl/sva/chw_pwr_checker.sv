// Bound checker for chw_pwr
module chw_pwr_checker
  import chw_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input pwr_cfg_t                     cfg_pwr,
    input timing_t                      cfg_timing,
    input refresh_cfg_t                 cfg_refresh,
    input logic         [MAX_BANKS-1:0] pack_bank_open          [2],
    input logic                         pwr_txq_hold,
    input row_cand_t                    pwr_pack_row_cand       [2],
    input logic                         pack_pwr_row_grant      [2],
    input row_cand_t                    pwr_pack_cand,
    input logic                         pwr_pack_exit,
    input logic                         pack_pwr_grant,
    input logic                         pwr_refresh_self_refresh,
    input logic                         pwr_refresh_power_down,
    input logic                         pwr_refresh_raa_clear,
    input logic                         pwr_train_entry,
    input pwr_status_t                  pwr_csr_status
);

  localparam int COUNT_BITS = 24;
  localparam int HALF_MARGIN_CK = 2;
  localparam int MIN_STAY_CYCLES = 2;

  // Our own view of the device state, from the grants alone
  logic grant;
  logic entry_grant;
  logic exit_grant;
  logic in_power_down_q;
  logic in_self_refresh_q;
  logic exit_seen_q;
  logic [COUNT_BITS-1:0] stay_q;
  logic [COUNT_BITS-1:0] min_stay_q;
  logic [COUNT_BITS-1:0] since_exit_ck_q;
  logic [COUNT_BITS-1:0] exit_need_ck_q;
  logic [COUNT_BITS-1:0] stay_ck;
  logic [COUNT_BITS-1:0] raasrf_ck;

  assign grant = pack_pwr_grant && pwr_pack_cand.valid;
  assign entry_grant = grant && (pwr_pack_cand.req.cmd inside {ROW_PDE, ROW_SRE});
  assign exit_grant = grant && (pwr_pack_cand.req.cmd inside {ROW_PDX, ROW_SRX});
  assign stay_ck = COUNT_BITS'(CK_PER_CYCLE) * stay_q;
  assign raasrf_ck = (COUNT_BITS'(cfg_refresh.raasrf) << 10) + COUNT_BITS'(HALF_MARGIN_CK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_power_down_q <= 1'b0;
      in_self_refresh_q <= 1'b0;
      exit_seen_q <= 1'b0;
      stay_q <= '0;
      min_stay_q <= '0;
      since_exit_ck_q <= '0;
      exit_need_ck_q <= '0;
    end else begin
      if (grant) begin
        in_power_down_q   <= (pwr_pack_cand.req.cmd == ROW_PDE);
        in_self_refresh_q <= (pwr_pack_cand.req.cmd == ROW_SRE);
      end
      if (entry_grant) begin
        stay_q <= COUNT_BITS'(1);
        min_stay_q <= (pwr_pack_cand.req.cmd == ROW_PDE) ? COUNT_BITS'(cfg_pwr.pd_min) :
            COUNT_BITS'(cfg_pwr.sr_min);
      end else if (stay_q != '1) begin
        stay_q <= stay_q + 1'b1;
      end
      if (exit_grant) begin
        exit_seen_q <= 1'b1;
        since_exit_ck_q <= COUNT_BITS'(CK_PER_CYCLE);
        exit_need_ck_q <= COUNT_BITS'(HALF_MARGIN_CK) + ((pwr_pack_cand.req.cmd == ROW_PDX) ?
            COUNT_BITS'(cfg_timing.xp) : COUNT_BITS'(cfg_timing.xs));
      end else if (since_exit_ck_q < COUNT_BITS'(1 << (COUNT_BITS - 1))) begin
        since_exit_ck_q <= since_exit_ck_q + COUNT_BITS'(CK_PER_CYCLE);
      end
    end
  end

  // Candidates and grants
  a_grant_has_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) pack_pwr_grant |-> pwr_pack_cand.valid)
  else $error("power grant without a candidate");

  a_power_commands_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pack_cand.valid |-> pwr_pack_cand.req.cmd inside {ROW_PDE, ROW_SRE, ROW_PDX, ROW_SRX})
  else $error("power candidate carries %s", pwr_pack_cand.req.cmd.name());

  a_exit_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pack_exit == (pwr_pack_cand.valid && pwr_pack_cand.req.cmd inside {ROW_PDX, ROW_SRX}))
  else $error("exit flag does not match the candidate");

  a_entry_from_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pack_cand.valid && pwr_pack_cand.req.cmd inside {ROW_PDE, ROW_SRE}
      |-> !in_power_down_q && !in_self_refresh_q)
  else $error("entry candidate while in a power state");

  a_pdx_in_power_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pack_cand.valid && pwr_pack_cand.req.cmd == ROW_PDX |-> in_power_down_q)
  else $error("PDX candidate outside power-down");

  a_srx_in_self_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pack_cand.valid && pwr_pack_cand.req.cmd == ROW_SRX |-> in_self_refresh_q)
  else $error("SRX candidate outside self-refresh");

  a_exit_stays :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_pack_exit && !pack_pwr_grant |=> $stable(
      pwr_pack_cand
  ))
  else $error("exit candidate withdrawn or changed before its grant");

  // Entry only with every bank closed and the queues held since before
  a_entry_banks_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_grant |-> pack_bank_open[0] == '0 && pack_bank_open[1] == '0)
  else $error("PDE or SRE granted with a bank open");

  a_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n) entry_grant |-> pwr_txq_hold && $past(
      pwr_txq_hold
  ) && $past(
      pwr_txq_hold, 2
  ))
  else $error("PDE or SRE granted without the queues held");

  // Training starts nothing under the entry flag. Its work reaches the unit a
  // cycle late, so the flag must be up in the cycle before every entry grant
  // and in the grant cycle itself.
  a_entry_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_grant |-> pwr_train_entry && $past(pwr_train_entry))
  else $error("PDE or SRE granted without the entry flag a cycle ahead");

  a_entry_flag_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_train_entry |-> pwr_txq_hold && pwr_csr_status.state == PSTATE_ACTIVE)
  else $error("entry flag outside an entry");

  // Minimum stays
  a_min_stay :
  assert property (@(posedge clk) disable iff (!rst_n)
      exit_grant |-> stay_q > min_stay_q && stay_q >= COUNT_BITS'(MIN_STAY_CYCLES))
  else $error("exit %0d cycles after the entry, minimum %0d plus one", stay_q, min_stay_q);

  // Refresh freeze and RAA clear
  a_self_refresh_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_refresh_self_refresh == in_self_refresh_q)
  else $error("self-refresh level does not follow the SRE and SRX grants");

  // The power-down level stays up after PDX until the hold is released
  logic pd_exit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pd_exit_q <= 1'b0;
    else if (exit_grant) pd_exit_q <= in_power_down_q;
    else if (!pwr_txq_hold) pd_exit_q <= 1'b0;
  end

  a_power_down_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_refresh_power_down == (in_power_down_q || (pd_exit_q && pwr_txq_hold)))
  else $error("power-down level does not follow the PDE and PDX grants and the hold");

  a_raa_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pwr_refresh_raa_clear == $past(
      exit_grant && in_self_refresh_q && stay_ck >= raasrf_ck
  ))
  else $error("RAA clear does not match an SRX after tRAASRF");

  // Hold
  a_hold_in_power_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_power_down_q || in_self_refresh_q |-> pwr_txq_hold)
  else $error("queue hold released in a power state");

  a_hold_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pwr_txq_hold
  ) |-> pwr_csr_status.state == PSTATE_ACTIVE && !in_power_down_q && !in_self_refresh_q &&
      (!exit_seen_q || since_exit_ck_q >= exit_need_ck_q))
  else $error("queue hold released before the exit time");

  // PREab only while closing banks
  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    a_preab_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        pwr_pack_row_cand[pc].valid |-> pwr_pack_row_cand[pc].req.cmd == ROW_PREAB &&
        pwr_txq_hold && !in_power_down_q && !in_self_refresh_q)
    else $error("PREab candidate of PC%0d outside the entry", pc);

    a_preab_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_pwr_row_grant[pc] |-> pwr_pack_row_cand[pc].valid)
    else $error("PREab grant of PC%0d without a candidate", pc);
  end

  // Registers
  a_status_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_power_down_q |-> pwr_csr_status.state == PSTATE_POWER_DOWN) and
      (in_self_refresh_q |-> pwr_csr_status.state == PSTATE_SELF_REFRESH))
  else $error("status state %s does not match the device", pwr_csr_status.state.name());

  a_entry_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pwr_csr_status.pd_entry == $past(
      entry_grant && pwr_pack_cand.req.cmd == ROW_PDE
  ) && pwr_csr_status.sr_entry == $past(
      entry_grant && pwr_pack_cand.req.cmd == ROW_SRE
  ))
  else $error("entry pulse does not match a grant");

endmodule

bind chw_pwr chw_pwr_checker u_chw_pwr_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg_pwr                 (cfg_pwr),
    .cfg_timing              (cfg_timing),
    .cfg_refresh             (cfg_refresh),
    .pack_bank_open          (pack_bank_open),
    .pwr_txq_hold            (pwr_txq_hold),
    .pwr_pack_row_cand       (pwr_pack_row_cand),
    .pack_pwr_row_grant      (pack_pwr_row_grant),
    .pwr_pack_cand           (pwr_pack_cand),
    .pwr_pack_exit           (pwr_pack_exit),
    .pack_pwr_grant          (pack_pwr_grant),
    .pwr_refresh_self_refresh(pwr_refresh_self_refresh),
    .pwr_refresh_power_down  (pwr_refresh_power_down),
    .pwr_refresh_raa_clear   (pwr_refresh_raa_clear),
    .pwr_train_entry         (pwr_train_entry),
    .pwr_csr_status          (pwr_csr_status)
);
