// Power states of one channel. We watch a registered view of every unit's
// activity, and once the channel has been idle long enough we hold the queues,
// close the open banks with PREab and send PDE or SRE through the slot packer.
// Activity, reconfiguration or a register request brings the channel back with
// PDX or SRX after the minimum stay, and the hold is released once tXP or tXS
// has passed. During self-refresh the refresh timers are frozen, and during
// power-down refresh waits until it is urgent, which is its wake.
module chw_pwr
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input pwr_cfg_t cfg_pwr,
    // verilator lint_off UNUSEDSIGNAL
    // Only tXP, tXS and tRAASRF are used here
    input timing_t cfg_timing,
    input refresh_cfg_t cfg_refresh,
    // verilator lint_on UNUSEDSIGNAL
    input chan_mode_e cfg_mode,
    input logic csr_pwr_sr_enter,
    input logic csr_pwr_sr_exit,
    input logic recfg_pwr_init_done,

    // Activity
    input logic axi_pwr_wake,
    input logic axi_pwr_busy,
    input logic txq_pwr_idle,
    input logic dp_pwr_idle,
    input logic refresh_pwr_pending,
    input logic recfg_pwr_pending,
    input logic train_pwr_pending,
    input logic [MAX_BANKS-1:0] pack_bank_open[2],

    // Queues and command path
    output logic pwr_txq_hold,
    output row_cand_t pwr_pack_row_cand[2],
    input logic pack_pwr_row_grant[2],
    output row_cand_t pwr_pack_cand,
    output logic pwr_pack_exit,
    input logic pack_pwr_grant,

    // Refresh, training and registers
    output logic pwr_refresh_self_refresh,
    output logic pwr_refresh_power_down,
    output logic pwr_refresh_raa_clear,
    output pwr_state_e pwr_train_state,
    output logic pwr_train_entry,
    output pwr_status_t pwr_csr_status
);

  // A pick made in the cycle the hold rises shows in the queue idle two
  // cycles later, so the idle view is trusted only after that
  localparam int SETTLE_CYCLES = 2;
  localparam int SETTLE_BITS = $clog2(SETTLE_CYCLES + 1);

  // The bank-open view lags a PREab grant by one cycle
  localparam int GUARD_CYCLES = 1;
  localparam int GUARD_BITS = $clog2(GUARD_CYCLES + 1);

  // A power command may sit on half 0, 2 or 4 of its cycle, so timings that
  // start at the command are counted from the grant cycle plus two CK
  localparam int HALF_MARGIN_CK = 2;

  localparam int IDLE_BITS = 16;
  localparam int SR_UNIT_BITS = 10;
  localparam int STAY_BITS = 16;
  localparam int EXIT_BITS = LONG_TIMER_BITS + 1;
  localparam int RAA_BITS = LONG_TIMER_BITS + SR_UNIT_BITS + 1;

  typedef enum logic [2:0] {
    STEP_ACTIVE,
    STEP_CLOSE,
    STEP_ENTER,
    STEP_POWER_DOWN,
    STEP_SELF_REFRESH,
    STEP_RECOVER
  } pwr_step_e;

  // Registered activity
  logic traffic_q;
  logic work_q;
  logic train_q;
  logic refresh_q;
  logic [1:0] bank_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_q <= 1'b1;
      work_q <= 1'b1;
      train_q <= 1'b0;
      refresh_q <= 1'b0;
      bank_open_q <= '0;
    end else begin
      traffic_q <= axi_pwr_wake || axi_pwr_busy || !txq_pwr_idle || !dp_pwr_idle;
      work_q <= recfg_pwr_pending || (cfg_mode != MODE_NORMAL) || !recfg_pwr_init_done;
      train_q <= train_pwr_pending;
      refresh_q <= refresh_pwr_pending;
      bank_open_q <= {|pack_bank_open[1], |pack_bank_open[0]};
    end
  end

  // Refresh work stops an entry and wakes power-down, but it does not restart
  // the idle time. It comes at least once per tREFI when the channel is up, so
  // any idle time longer than that would otherwise never run out.
  logic quiet;
  logic idle;

  assign quiet = !traffic_q && !work_q && !train_q;
  assign idle  = quiet && !refresh_q;

  // State
  pwr_step_e state_q;
  pwr_step_e state_next;
  row_cand_t cand_q;
  row_cand_t cand_next;
  logic exit_cand_q;
  row_cand_t [1:0] preab_q;
  row_cand_t [1:0] preab_next;
  logic [SETTLE_BITS-1:0] settle_q;
  logic [1:0][GUARD_BITS-1:0] guard_q;
  logic [IDLE_BITS-1:0] idle_count_q;
  logic [SR_UNIT_BITS-1:0] sr_prescale_q;
  logic [IDLE_BITS-1:0] sr_units_q;
  logic pd_due_q;
  logic sr_due_q;
  logic sr_request_q;
  logic sr_exit_q;
  logic pd_wake_q;
  logic sr_wake_q;
  logic [STAY_BITS-1:0] stay_q;
  logic [EXIT_BITS-1:0] exit_q;
  logic [RAA_BITS-1:0] raa_ck_q;
  logic [RAA_BITS-1:0] raa_limit_q;
  logic raa_clear_q;
  logic hold_q;
  logic entry_q;
  logic power_down_q;
  logic pd_entry_q;
  logic sr_entry_q;

  // Grants of this cycle
  logic grant;
  logic pde_grant;
  logic sre_grant;
  logic srx_grant;

  assign grant = cand_q.valid && pack_pwr_grant;
  assign pde_grant = grant && (cand_q.req.cmd == ROW_PDE);
  assign sre_grant = grant && (cand_q.req.cmd == ROW_SRE);
  assign srx_grant = grant && (cand_q.req.cmd == ROW_SRX);

  // Step conditions
  logic want_sr;
  logic cancel;
  logic banks_closed;
  logic stay_done;
  logic wake_pd;
  logic wake_sr;
  logic [EXIT_BITS-1:0] exit_load;

  assign want_sr = sr_request_q || sr_due_q;
  assign cancel = !idle || csr_pwr_sr_exit;
  assign banks_closed = (settle_q == '0) && (bank_open_q == '0) && (guard_q == '0) &&
      !preab_q[0].valid && !preab_q[1].valid;
  // The exit is granted at least one cycle past the minimum, because the
  // entry may sit on half-slot 4 and the stay counts on the pins. The
  // registered candidate alone makes it two cycles.
  assign stay_done = (stay_q <= STAY_BITS'(1));
  assign wake_pd = !idle || want_sr || pd_wake_q;
  assign wake_sr = traffic_q || work_q || sr_exit_q || sr_wake_q;
  assign exit_load = ((state_q == STEP_POWER_DOWN) ? EXIT_BITS'(cfg_timing.xp) :
      EXIT_BITS'(cfg_timing.xs)) + EXIT_BITS'(HALF_MARGIN_CK);

  // The step after a grant is chosen beforehand, and the grant only selects it
  pwr_step_e state_hold;
  pwr_step_e state_granted;
  row_cand_t cand_hold;

  always_comb begin
    state_hold = state_q;
    unique case (state_q)
      STEP_ACTIVE: begin
        if (idle && !csr_pwr_sr_exit && (want_sr || pd_due_q)) state_hold = STEP_CLOSE;
      end

      STEP_CLOSE: begin
        if (cancel) state_hold = STEP_ACTIVE;
        else if (banks_closed) state_hold = STEP_ENTER;
      end

      STEP_ENTER: begin
        if (cancel) state_hold = STEP_ACTIVE;
      end

      STEP_POWER_DOWN, STEP_SELF_REFRESH: ;

      STEP_RECOVER: begin
        if (exit_q <= EXIT_BITS'(CK_PER_CYCLE)) state_hold = STEP_ACTIVE;
      end

      default: state_hold = STEP_ACTIVE;
    endcase
  end

  always_comb begin
    unique case (state_q)
      STEP_ENTER: state_granted = (cand_q.req.cmd == ROW_SRE) ? STEP_SELF_REFRESH : STEP_POWER_DOWN;
      default: begin
        state_granted = (exit_load <= EXIT_BITS'(CK_PER_CYCLE)) ? STEP_ACTIVE : STEP_RECOVER;
      end
    endcase
  end

  assign state_next = grant ? state_granted : state_hold;

  // Power command candidate
  // An entry candidate is withdrawn on any wake. An exit candidate stays
  // until it is granted. Every candidate leaves at its grant.
  always_comb begin
    cand_hold = '0;
    unique case (state_hold)
      STEP_ENTER: begin
        cand_hold.valid   = 1'b1;
        cand_hold.req.cmd = want_sr ? ROW_SRE : ROW_PDE;
      end
      STEP_POWER_DOWN: begin
        cand_hold.valid   = cand_q.valid || (wake_pd && stay_done);
        cand_hold.req.cmd = ROW_PDX;
      end
      STEP_SELF_REFRESH: begin
        cand_hold.valid   = cand_q.valid || (wake_sr && stay_done);
        cand_hold.req.cmd = ROW_SRX;
      end
      default: cand_hold = '0;
    endcase
  end

  assign cand_next = grant ? '0 : cand_hold;

  // PREab candidates, one per PC with an open bank, each withdrawn at its grant
  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      preab_next[pc] = '0;
      preab_next[pc].req.cmd = ROW_PREAB;
      preab_next[pc].valid = (state_q == STEP_CLOSE) && (state_hold == STEP_CLOSE) &&
          (preab_q[pc].valid ? !pack_pwr_row_grant[pc] :
           (settle_q == '0) && (guard_q[pc] == '0) && bank_open_q[pc]);
    end
  end

  // Idle time
  logic idle_restart;
  logic [IDLE_BITS-1:0] sr_idle_units;

  assign idle_restart  = !quiet || csr_pwr_sr_exit || (state_q == STEP_SELF_REFRESH);
  assign sr_idle_units = IDLE_BITS'(cfg_pwr.sr_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
      sr_prescale_q <= '0;
      sr_units_q <= '0;
      pd_due_q <= 1'b0;
      sr_due_q <= 1'b0;
    end else begin
      if (idle_restart) begin
        idle_count_q  <= '0;
        sr_prescale_q <= '0;
        sr_units_q    <= '0;
      end else begin
        if (idle_count_q != '1) idle_count_q <= idle_count_q + 1'b1;
        sr_prescale_q <= sr_prescale_q + 1'b1;
        if (sr_prescale_q == '1 && sr_units_q != '1) sr_units_q <= sr_units_q + 1'b1;
      end
      pd_due_q <= !idle_restart && (cfg_pwr.pd_idle != '0) && (idle_count_q >= cfg_pwr.pd_idle);
      sr_due_q <= !idle_restart && (sr_idle_units != '0) && (sr_units_q >= sr_idle_units);
    end
  end

  // Requests and wakes
  // SR_EXIT wins over SR_ENTER in the same cycle. An SR_ENTER in
  // self-refresh is dropped. A wake seen in the grant cycle of an entry or
  // during the minimum stay is kept, so a one-cycle wake is never lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_request_q <= 1'b0;
      sr_exit_q <= 1'b0;
      pd_wake_q <= 1'b0;
      sr_wake_q <= 1'b0;
    end else begin
      if (!(state_next inside {STEP_ENTER, STEP_POWER_DOWN})) pd_wake_q <= 1'b0;
      else if ((state_q inside {STEP_ENTER, STEP_POWER_DOWN}) && (!idle || want_sr)) begin
        pd_wake_q <= 1'b1;
      end

      if (!(state_next inside {STEP_ENTER, STEP_SELF_REFRESH})) sr_wake_q <= 1'b0;
      else if ((state_q inside {STEP_ENTER, STEP_SELF_REFRESH}) && (traffic_q || work_q)) begin
        sr_wake_q <= 1'b1;
      end

      if (csr_pwr_sr_exit || sre_grant) sr_request_q <= 1'b0;
      else if (csr_pwr_sr_enter && state_q != STEP_SELF_REFRESH) sr_request_q <= 1'b1;

      if (!(state_next inside {STEP_ENTER, STEP_SELF_REFRESH})) sr_exit_q <= 1'b0;
      else if (csr_pwr_sr_exit) sr_exit_q <= 1'b1;
    end
  end

  // Stay, exit and tRAASRF timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stay_q <= '0;
      exit_q <= '0;
      raa_ck_q <= '0;
      raa_limit_q <= '0;
      raa_clear_q <= 1'b0;
    end else begin
      if (pde_grant) stay_q <= STAY_BITS'(cfg_pwr.pd_min);
      else if (sre_grant) stay_q <= cfg_pwr.sr_min;
      else if (stay_q != '0) stay_q <= stay_q - 1'b1;

      if (grant) exit_q <= exit_load - EXIT_BITS'(CK_PER_CYCLE);
      else if (exit_q > EXIT_BITS'(CK_PER_CYCLE)) exit_q <= exit_q - EXIT_BITS'(CK_PER_CYCLE);
      else exit_q <= '0;

      if (sre_grant) raa_ck_q <= RAA_BITS'(CK_PER_CYCLE);
      else if (raa_ck_q <= ~RAA_BITS'(CK_PER_CYCLE)) raa_ck_q <= raa_ck_q + RAA_BITS'(CK_PER_CYCLE);
      raa_limit_q <= {1'b0, cfg_refresh.raasrf, SR_UNIT_BITS'(0)} + RAA_BITS'(HALF_MARGIN_CK);
      raa_clear_q <= srx_grant && (raa_ck_q >= raa_limit_q);
    end
  end

  // Step registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STEP_ACTIVE;
      cand_q <= '0;
      exit_cand_q <= 1'b0;
      preab_q <= '0;
      settle_q <= '0;
      guard_q <= '0;
      hold_q <= 1'b0;
      entry_q <= 1'b0;
      power_down_q <= 1'b0;
      pd_entry_q <= 1'b0;
      sr_entry_q <= 1'b0;
    end else begin
      state_q <= state_next;
      cand_q <= cand_next;
      exit_cand_q <= cand_next.valid && (cand_next.req.cmd inside {ROW_PDX, ROW_SRX});
      preab_q <= preab_next;
      hold_q <= (state_next != STEP_ACTIVE);
      entry_q <= (state_next inside {STEP_CLOSE, STEP_ENTER});
      if (pde_grant) power_down_q <= 1'b1;
      else if (state_next == STEP_ACTIVE) power_down_q <= 1'b0;
      pd_entry_q <= pde_grant;
      sr_entry_q <= sre_grant;

      if (state_q != STEP_CLOSE) settle_q <= SETTLE_BITS'(SETTLE_CYCLES);
      else if (settle_q != '0) settle_q <= settle_q - 1'b1;

      for (int pc = 0; pc < 2; pc++) begin
        if (preab_q[pc].valid && pack_pwr_row_grant[pc]) guard_q[pc] <= GUARD_BITS'(GUARD_CYCLES);
        else if (guard_q[pc] != '0) guard_q[pc] <= guard_q[pc] - 1'b1;
      end
    end
  end

  // Outputs
  pwr_state_e state_report;

  always_comb begin
    unique case (state_q)
      STEP_POWER_DOWN: state_report = PSTATE_POWER_DOWN;
      STEP_SELF_REFRESH: state_report = PSTATE_SELF_REFRESH;
      STEP_RECOVER: state_report = PSTATE_EXITING;
      default: state_report = PSTATE_ACTIVE;
    endcase
  end

  assign pwr_txq_hold = hold_q;
  assign pwr_pack_row_cand[0] = preab_q[0];
  assign pwr_pack_row_cand[1] = preab_q[1];
  assign pwr_pack_cand = cand_q;
  assign pwr_pack_exit = exit_cand_q;
  assign pwr_refresh_self_refresh = (state_q == STEP_SELF_REFRESH);
  // Power-down for refresh lasts through tXP, so that a catch-up REFab is
  // chosen only once the request that woke the channel shows in its queue
  assign pwr_refresh_power_down = power_down_q;
  assign pwr_refresh_raa_clear = raa_clear_q;
  assign pwr_train_state = state_report;
  // Training must start nothing while an entry runs, because its pending
  // work reaches us a cycle late and cannot stop a grant in that cycle
  assign pwr_train_entry = entry_q;
  assign pwr_csr_status = '{state: state_report, pd_entry: pd_entry_q, sr_entry: sr_entry_q};

endmodule
