// Refresh and refresh management of one channel. A shared tREFI timer, which
// counts the CK that the device spends outside self-refresh, feeds the two
// pseudo-channel schedulers, which keep the per-SID debt ledgers, the
// REFpb rounds and the per-bank RAA counters. The active ARFM level picks the
// RAA thresholds and, through Table 37 of the HBM3 operations chapter,
// whether the device recognizes RFM at all.
module chw_refresh
  import chw_pkg::*;
  import chw_refresh_pkg::*;
#(
    parameter  int SID_BITS        = 2,
    parameter  int HOLD_SPARE_CK   = SPARE_MARGIN_CK,
    parameter  int SPLIT_MARGIN_CK = (64 << SID_BITS) + 31,
    localparam int NUM_BANKS       = BANKS_PER_SID << SID_BITS
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // The shared structs and bank vectors carry fields and banks that refresh
    // does not use (column grants, other timings, banks above the build)
    input refresh_cfg_t       cfg_refresh,
    input timing_t            cfg_timing,
    input logic         [1:0] cfg_arfm_level,

    input  pc_grants_t                 pack_pc_grants         [2],
    input  logic       [MAX_BANKS-1:0] txq_refresh_bank_demand[2],
    input  logic       [MAX_BANKS-1:0] pack_bank_open         [2],
    // verilator lint_on UNUSEDSIGNAL
    output logic       [MAX_BANKS-1:0] refresh_txq_bank_hold  [2],
    output logic       [MAX_BANKS-1:0] refresh_txq_act_block  [2],
    output row_cand_t                  refresh_pack_cand      [2],
    output logic                       refresh_pack_urgent    [2],
    input  logic                       pack_refresh_grant     [2],

    input  logic recfg_refresh_enable,
    input  logic recfg_refresh_hold,
    output logic refresh_recfg_idle,
    input  logic recfg_refresh_drain,
    output logic refresh_recfg_raa_zero,

    input logic pwr_refresh_self_refresh,
    input logic pwr_refresh_power_down,
    input logic pwr_refresh_raa_clear,

    output logic [1:0] refresh_csr_debt_alarm
);

  localparam int URGENT_CAP = POSTPONE_LIMIT;
  localparam int ACC_BITS = REFI_BITS + 1;

  // tREFI timer, in CK so that the average interval is exact
  // The timer counts the whole SRE grant cycle and stands still from the
  // next cycle up to the SRX grant, but the device stops and restarts at the
  // CK that SRE and SRX take on the pins. The cycle after the SRX grant,
  // which sees its half in the broadcast, counts 3 + e - x CK: its own three,
  // plus the 3 - x after SRX, less the 3 - e after SRE counted before.
  // A commit that cuts tREFI below the count already held charges once and
  // restarts the count at zero, so that one commit never charges twice.
  typedef logic [1:0] ck_in_cycle_t;

  logic [ACC_BITS-1:0] refi_acc_q;
  logic [ACC_BITS-1:0] refi_acc_step;
  logic [ACC_BITS-1:0] refi_step_ck;
  ck_time_t now_ck_q;
  ck_in_cycle_t sre_ck_q;
  ck_in_cycle_t power_ck;
  logic sre_seen;
  logic srx_seen;
  logic refi_tick;
  logic refi_overdue;
  logic timer_run;

  assign power_ck = ck_in_cycle_t'(pack_pc_grants[0].row.half >> 1);
  assign sre_seen = pack_pc_grants[0].row.valid && (pack_pc_grants[0].row.req.cmd == ROW_SRE);
  assign srx_seen = pack_pc_grants[0].row.valid && (pack_pc_grants[0].row.req.cmd == ROW_SRX);
  assign refi_step_ck = srx_seen ?
      ACC_BITS'(CK_PER_CYCLE) + ACC_BITS'(sre_ck_q) - ACC_BITS'(power_ck) :
      ACC_BITS'(CK_PER_CYCLE);

  assign timer_run = recfg_refresh_enable && !pwr_refresh_self_refresh;
  assign refi_acc_step = refi_acc_q + refi_step_ck;
  assign refi_overdue = (refi_acc_q >= ACC_BITS'(cfg_timing.refi));
  assign refi_tick = timer_run && (cfg_timing.refi != '0) &&
      (refi_acc_step >= ACC_BITS'(cfg_timing.refi));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refi_acc_q <= '0;
      now_ck_q   <= '0;
      sre_ck_q   <= '0;
    end else begin
      now_ck_q <= now_ck_q + ck_time_t'(CK_PER_CYCLE);
      if (sre_seen) sre_ck_q <= power_ck;
      if (!recfg_refresh_enable) refi_acc_q <= '0;
      else if (refi_tick && refi_overdue) refi_acc_q <= '0;
      else if (refi_tick) refi_acc_q <= refi_acc_step - ACC_BITS'(cfg_timing.refi);
      else if (timer_run) refi_acc_q <= refi_acc_step;
    end
  end

  // REFpb rounds only above the round limit
  logic per_bank_rounds;

  chw_refresh_mode #(
      .SID_BITS       (SID_BITS),
      .SPLIT_MARGIN_CK(SPLIT_MARGIN_CK)
  ) u_mode (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_timing     (cfg_timing),
      .per_bank       (cfg_refresh.per_bank),
      .per_bank_rounds(per_bank_rounds)
  );

  // Active level
  // Table 37: at level 00 the RFM bit decides, at A to C the ARFM bit does.
  // A level other than 00 without the ARFM bit is illegal and sends no RFM.
  // The decoded level is registered to keep the threshold mux out of the RAA
  // compare. It changes only after an ARFM drain, so the lag is never seen.
  raa_thresholds_t thresholds_q;
  logic raa_count_enable_q;
  logic rfm_recognized_q;
  debt_t urgent_debt_q;
  logic [3:0] urgent_level;

  // REFpb mode that refreshes by REFab below the round limit stays urgent from
  // the fallback debt, as its fallback would pay there
  logic [3:0] urgent_cap;

  assign urgent_cap = (cfg_refresh.per_bank && !per_bank_rounds) ? 4'(FALLBACK_LIMIT) :
      4'(URGENT_CAP);
  assign urgent_level = (cfg_refresh.urgent_level > urgent_cap) ? urgent_cap :
      cfg_refresh.urgent_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresholds_q <= '0;
      raa_count_enable_q <= 1'b0;
      rfm_recognized_q <= 1'b0;
      urgent_debt_q <= '0;
    end else begin
      thresholds_q <= cfg_refresh.level[cfg_arfm_level];
      raa_count_enable_q <= recfg_refresh_enable && cfg_refresh.raa_enable[cfg_arfm_level];
      rfm_recognized_q <= (cfg_arfm_level == 2'b00) ? cfg_refresh.dev_rfm : cfg_refresh.dev_arfm;
      urgent_debt_q <= debt_t'(urgent_level) * debt_t'(REFS_PER_ROUND);
    end
  end

  // Spare time of an all-bank hold: the larger tRCD and a margin for the
  // pick, its grant and an ACT granted as the hold rose
  logic [LONG_TIMER_BITS-1:0] spare_ck_q;
  logic [CK_TIMER_BITS-1:0] rcd_ck;

  assign rcd_ck = (cfg_timing.rcdrd > cfg_timing.rcdwr) ? cfg_timing.rcdrd : cfg_timing.rcdwr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spare_ck_q <= '0;
    else spare_ck_q <= LONG_TIMER_BITS'(rcd_ck) + LONG_TIMER_BITS'(HOLD_SPARE_CK);
  end

  // Reconfiguration hold
  // A PC with a SID at the fallback debt keeps refreshing under a new hold
  // and reports busy until that SID is paid, because the rest of the update
  // and its commit can add one more charge. Once both PCs have reported
  // idle, the sequencer moves on and the hold is taken until it drops.
  logic [1:0] pc_idle;
  logic [1:0] pc_raa_zero;
  logic hold_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_taken_q <= 1'b0;
    else hold_taken_q <= recfg_refresh_hold && (hold_taken_q || refresh_recfg_idle);
  end

  // Pseudo channels

  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    refresh_grant_t row_grant;
    logic [NUM_BANKS-1:0] column_banks;
    logic [NUM_BANKS-1:0] bank_hold;
    logic [NUM_BANKS-1:0] act_block;

    assign row_grant.valid = pack_pc_grants[pc].row.valid;
    assign row_grant.cmd   = pack_pc_grants[pc].row.req.cmd;
    assign row_grant.bank  = pack_pc_grants[pc].row.req.bank;

    // Banks with a RD or WR in the broadcast
    always_comb begin
      column_banks = '0;
      for (int k = 0; k < 2; k++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (pack_pc_grants[pc].col[k].valid &&
              (pack_pc_grants[pc].col[k].req.cmd inside {COL_RD, COL_WR}) &&
              (pack_pc_grants[pc].col[k].req.bank == bank_t'(bank))) begin
            column_banks[bank] = 1'b1;
          end
        end
      end
    end
    assign refresh_txq_bank_hold[pc] = MAX_BANKS'(bank_hold);
    assign refresh_txq_act_block[pc] = MAX_BANKS'(act_block);

    chw_refresh_pc #(
        .SID_BITS(SID_BITS)
    ) u_pc (
        .clk             (clk),
        .rst_n           (rst_n),
        .refresh_enable  (recfg_refresh_enable),
        .refi_tick       (refi_tick),
        .now_ck          (now_ck_q),
        .refi_ck         (cfg_timing.refi),
        .rfcab_ck        (cfg_timing.rfcab),
        .rfcpb_ck        (cfg_timing.rfcpb),
        .spare_ck        (spare_ck_q),
        .per_bank        (per_bank_rounds),
        .urgent_debt     (urgent_debt_q),
        .raa_count_enable(raa_count_enable_q),
        .rfm_recognized  (rfm_recognized_q),
        .thresholds      (thresholds_q),
        .self_refresh    (pwr_refresh_self_refresh),
        .power_down      (pwr_refresh_power_down),
        .raa_clear       (pwr_refresh_raa_clear),
        .recfg_hold      (recfg_refresh_hold),
        .recfg_hold_taken(hold_taken_q),
        .recfg_drain     (recfg_refresh_drain),
        .row_grant       (row_grant),
        .column_banks    (column_banks),
        .bank_demand     (txq_refresh_bank_demand[pc][NUM_BANKS-1:0]),
        .bank_open       (pack_bank_open[pc][NUM_BANKS-1:0]),
        .refresh_grant   (pack_refresh_grant[pc]),
        .refresh_cand    (refresh_pack_cand[pc]),
        .refresh_urgent  (refresh_pack_urgent[pc]),
        .bank_hold       (bank_hold),
        .act_block       (act_block),
        .pc_idle         (pc_idle[pc]),
        .pc_raa_zero     (pc_raa_zero[pc]),
        .pc_alarm        (refresh_csr_debt_alarm[pc])
    );
  end

  assign refresh_recfg_idle = (pc_idle == '1);
  assign refresh_recfg_raa_zero = (pc_raa_zero == '1);

endmodule
