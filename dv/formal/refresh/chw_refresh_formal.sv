// Formal harness of chw_refresh: a free command environment in place of the slot packer
module chw_refresh_formal
  import chw_pkg::*;
  import chw_refresh_pkg::*;
#(
    parameter  int SID_BITS       = 0,
    parameter  int REFI_MIN       = 96,
    parameter  int REFI_MAX       = 120,
    parameter  int RFC_MAX        = 12,
    parameter  int RAA_MAX        = 6,
    parameter  int GRANT_BOUND    = 2,
    parameter  int CLOSE_BOUND    = 4,
    parameter  int PROGRESS_BOUND = 12,
    parameter  bit PER_BANK       = 1'b0,
    parameter  bit MODE_SWITCH    = 1'b0,
    parameter  bit PULL_IN        = 1'b0,
    parameter  bit POWER_DOWN     = 1'b0,
    parameter  bit PRELOAD        = 1'b0,
    parameter  int PRELOAD_REFI   = 6,
    parameter  bit HOLD           = 1'b0,
    parameter  int HOLD_MAX       = 6,
    parameter  bit CHECK_LEDGER   = 1'b1,
    parameter  bit CHECK_RAA      = 1'b0,
    parameter  bit CHECK_RFM      = 1'b0,
    parameter  int RAA_BANK       = 0,
    parameter  int SPARE_CK       = 3,
    localparam int NUM_BANKS      = BANKS_PER_SID << SID_BITS,
    localparam int NUM_SIDS       = 1 << SID_BITS
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic       [          1:0] pack_refresh_grant_in,
    input logic       [          1:0] other_valid_in,
    input row_req_t   [          1:0] other_req_in,
    input half_t      [          1:0] grant_half_in,
    input logic       [MAX_BANKS-1:0] bank_demand_in       [2],
    input logic                       recfg_refresh_drain,
    input logic                       per_bank_next,
    input logic                       power_down_next,
    input logic       [          1:0] cfg_arfm_level_next,
    input logic                       preload_end,
    input logic                       hold_start,
    input logic                       hold_commit,
    input logic       [REFI_BITS-1:0] refi_next
);

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // Configuration, fixed for the run except the ARFM level and tREFI
  // Registers without reset that only hold their value start from any value
  // the assumptions allow, which is how the solver picks a configuration.
  refresh_cfg_t cfg_fixed;
  refresh_cfg_t cfg_refresh;
  logic [REFI_BITS-1:0] refi_q;
  logic [REFI_BITS-1:0] cfg_refi;
  logic [LONG_TIMER_BITS-1:0] cfg_rfcab;
  logic [LONG_TIMER_BITS-1:0] cfg_rfcpb;
  timing_t cfg_timing;
  logic [1:0] cfg_arfm_level_q;
  logic commit;

  always_ff @(posedge clk) begin
    cfg_fixed <= cfg_fixed;
    refi_q <= commit ? refi_next : refi_q;
    cfg_rfcab <= cfg_rfcab;
    cfg_rfcpb <= cfg_rfcpb;
  end

  // Preload, when PRELOAD is set
  // The run starts with a tREFI of PRELOAD_REFI CK and no service bounds, so
  // that any debt up to 8 and any timer phase is reached within a few cycles.
  // The checks hold from reset on. The debt stays at 7 or less in the
  // preload by assumption, so it leaves the preload at 8 at most. The preload ends once, at a cycle the solver
  // picks, by a change to the legal tREFI of the run.
  logic preload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) preload_q <= PRELOAD;
    else if (preload_end) preload_q <= 1'b0;
  end

  assign cfg_refi = preload_q ? REFI_BITS'(PRELOAD_REFI) : refi_q;

  always_comb begin
    if (preload_q) begin
      for (int s = 0; s < NUM_SIDS; s++) begin
        assume (g_check[0].u_props.obs_debt_q[s] <= DEBT_MAX - REFS_PER_ROUND);
      end
    end
  end

  // Reconfiguration hold, when HOLD is set
  // A hold waits for the idle report, then runs at most HOLD_MAX cycles
  // without ACT, as the rest of an update does, and ends with the commit of a
  // new tREFI. Refresh must offer nothing after the idle report.
  typedef enum logic [1:0] {
    HOLD_NONE,
    HOLD_WAIT,
    HOLD_QUIET
  } hold_state_e;

  hold_state_e hold_state_q;
  logic [$clog2(HOLD_MAX+1)-1:0] quiet_count_q;
  logic recfg_refresh_hold;
  logic refresh_recfg_idle;

  assign commit = (hold_state_q == HOLD_QUIET) &&
      (hold_commit || (quiet_count_q == ($clog2(HOLD_MAX + 1))'(HOLD_MAX - 1)));
  assign recfg_refresh_hold = (hold_state_q != HOLD_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state_q  <= HOLD_NONE;
      quiet_count_q <= '0;
    end else begin
      unique case (hold_state_q)
        HOLD_NONE: if (HOLD && !preload_q && hold_start) hold_state_q <= HOLD_WAIT;
        HOLD_WAIT: if (refresh_recfg_idle) hold_state_q <= HOLD_QUIET;
        HOLD_QUIET: if (commit) hold_state_q <= HOLD_NONE;
        default: hold_state_q <= HOLD_NONE;
      endcase
      quiet_count_q <= (hold_state_q == HOLD_QUIET) ? quiet_count_q + 1'b1 : '0;
    end
  end

  // The REFab/REFpb mode may change in any cycle when MODE_SWITCH is set
  logic per_bank_q;
  logic per_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) per_bank_q <= PER_BANK;
    else per_bank_q <= per_bank_next;
  end

  assign per_bank = MODE_SWITCH ? per_bank_q : PER_BANK;
  assign cfg_refresh = {per_bank, cfg_fixed[$bits(refresh_cfg_t)-2:0]};

  always_comb begin
    cfg_timing = '0;
    cfg_timing.refi = cfg_refi;
    cfg_timing.rfcab = cfg_rfcab;
    cfg_timing.rfcpb = cfg_rfcpb;
  end

  always_comb begin
    assume (refi_q >= REFI_BITS'(REFI_MIN) && refi_q <= REFI_BITS'(REFI_MAX));
    assume (refi_next >= REFI_BITS'(REFI_MIN) && refi_next <= REFI_BITS'(REFI_MAX));
    assume (cfg_rfcab <= LONG_TIMER_BITS'(RFC_MAX) && cfg_rfcpb <= LONG_TIMER_BITS'(RFC_MAX));
    // Pull-in REFabs come only from an ARFM drain, which needs RAA counts
    if (!CHECK_RAA && !CHECK_RFM && !PULL_IN) assume (cfg_refresh.raa_enable == '0);
    for (int level = 0; level < 4; level++) begin
      assume (cfg_refresh.level[level].mmt >= 8'd1 && cfg_refresh.level[level].mmt <= 8'(RAA_MAX));
      assume (cfg_refresh.level[level].imt >= 8'd1 &&
          cfg_refresh.level[level].imt <= cfg_refresh.level[level].mmt);
    end
  end

  // Power-down, when POWER_DOWN is set
  // The channel enters only with no refresh candidate and leaves within
  // WAKE_BOUND cycles once one appears, as the power unit does after its
  // minimum stay. Nothing is granted meanwhile.
  localparam int WAKE_BOUND = 3;

  logic power_down_q;
  logic any_cand;
  logic [1:0] wake_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_down_q <= 1'b0;
      wake_wait_q  <= '0;
    end else begin
      power_down_q <= POWER_DOWN && power_down_next;
      wake_wait_q  <= (power_down_q && any_cand) ? wake_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (power_down_next) assume ((g_pc[0].open_now == '0) && (g_pc[1].open_now == '0));
    if (!power_down_q && any_cand) assume (!power_down_next);
    if (power_down_q && any_cand && wake_wait_q == 2'(WAKE_BOUND - 1)) assume (!power_down_next);
  end

  // Environment inputs per PC
  // PC1 is kept idle, or with HOLD it gets the same commands as PC0, so that
  // its idle report follows PC0's and synthesis merges the two copies.
  localparam bit MIRROR = HOLD;

  logic [1:0] pc_grant_in;
  logic [1:0] other_valid;
  row_req_t [1:0] other_req;
  half_t [1:0] grant_half;
  logic [MAX_BANKS-1:0] bank_demand[2];

  for (genvar pc = 0; pc < 2; pc++) begin : g_input
    localparam int SOURCE = (MIRROR && pc == 1) ? 0 : pc;
    assign pc_grant_in[pc] = pack_refresh_grant_in[SOURCE];
    assign other_valid[pc] = other_valid_in[SOURCE];
    assign other_req[pc] = other_req_in[SOURCE];
    assign grant_half[pc] = grant_half_in[SOURCE];
    assign bank_demand[pc] = bank_demand_in[SOURCE];
  end

  // Unit under proof
  pc_grants_t pack_pc_grants[2];
  logic [MAX_BANKS-1:0] pack_bank_open[2];
  logic [MAX_BANKS-1:0] refresh_txq_bank_hold[2];
  logic [MAX_BANKS-1:0] refresh_txq_act_block[2];
  row_cand_t refresh_pack_cand[2];
  logic refresh_pack_urgent[2];
  logic pack_refresh_grant[2];
  logic refresh_recfg_raa_zero;
  logic [1:0] refresh_csr_debt_alarm;

  // The spare time shrinks with the tREFI range of the proofs, which is
  // about a tenth of the standard set's REFab latency. The round limit loses
  // its margin for the same reason, so that REFpb mode keeps its rounds at
  // these tREFI.
  chw_refresh #(
      .SID_BITS       (SID_BITS),
      .HOLD_SPARE_CK  (SPARE_CK),
      .SPLIT_MARGIN_CK(0)
  ) u_refresh (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_refresh             (cfg_refresh),
      .cfg_timing              (cfg_timing),
      .cfg_arfm_level          (cfg_arfm_level_q),
      .pack_pc_grants          (pack_pc_grants),
      .txq_refresh_bank_demand (bank_demand),
      .pack_bank_open          (pack_bank_open),
      .refresh_txq_bank_hold   (refresh_txq_bank_hold),
      .refresh_txq_act_block   (refresh_txq_act_block),
      .refresh_pack_cand       (refresh_pack_cand),
      .refresh_pack_urgent     (refresh_pack_urgent),
      .pack_refresh_grant      (pack_refresh_grant),
      .recfg_refresh_enable    (1'b1),
      .recfg_refresh_hold      (recfg_refresh_hold),
      .refresh_recfg_idle      (refresh_recfg_idle),
      .recfg_refresh_drain     (recfg_refresh_drain),
      .refresh_recfg_raa_zero  (refresh_recfg_raa_zero),
      .pwr_refresh_self_refresh(1'b0),
      .pwr_refresh_power_down  (power_down_q),
      .pwr_refresh_raa_clear   (1'b0),
      .refresh_csr_debt_alarm  (refresh_csr_debt_alarm)
  );

  assign any_cand = refresh_pack_cand[0].valid || refresh_pack_cand[1].valid;

  // ARFM level change
  // The level moves only during a drain, after RAA has read zero for two
  // cycles, as the reconfiguration sequence does before it writes MR8.
  logic [1:0] raa_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raa_zero_q <= '0;
      cfg_arfm_level_q <= '0;
    end else begin
      raa_zero_q <= {raa_zero_q[0], refresh_recfg_raa_zero && recfg_refresh_drain};
      cfg_arfm_level_q <= cfg_arfm_level_next;
    end
  end

  always_comb begin
    if (!(raa_zero_q == '1 && recfg_refresh_drain)) assume (cfg_arfm_level_next == cfg_arfm_level_q);
  end

  // Command environment per PC
  // The broadcast carries either our own granted candidate or a command of
  // another source. Bank state and the ACT history follow the broadcast, and
  // the hold and block masks are seen one cycle late, as at the txq pick.
  // PC1 is the same logic as PC0, so we keep it idle and check PC0 only.
  // Without the ledger checks, the REF and RFM commands come from a free
  // source rather than from our own candidates, so that the RAA counters
  // see every order of commands.
  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    pc_grants_t grants_q;
    logic [NUM_BANKS-1:0] open_q;
    logic [NUM_BANKS-1:0] open_now;
    logic [NUM_BANKS-1:0] acted_q;
    logic [NUM_BANKS-1:0] hold_q;
    logic [NUM_BANKS-1:0] block_q;
    row_req_t grant_req;
    logic grant_valid;
    logic refresh_legal;
    logic [$clog2(GRANT_BOUND+2)-1:0] grant_wait_q;
    logic [$clog2(CLOSE_BOUND+2)-1:0] close_wait_q;
    bank_t own_bank;
    bank_t other_bank;

    assign own_bank = refresh_pack_cand[pc].req.bank;
    assign other_bank = other_req[pc].bank;
    assign pack_refresh_grant[pc] = pc_grant_in[pc];
    assign pack_pc_grants[pc] = grants_q;
    assign pack_bank_open[pc] = MAX_BANKS'(open_q);

    // Banks open once the granted commands in flight have landed
    always_comb begin
      open_now = open_q;
      if (grants_q.row.valid) begin
        unique case (grants_q.row.req.cmd)
          ROW_ACT: open_now[grants_q.row.req.bank] = 1'b1;
          ROW_PREPB: open_now[grants_q.row.req.bank] = 1'b0;
          ROW_PREAB: open_now = '0;
          default: ;
        endcase
      end
    end

    always_comb begin
      grant_valid = pack_refresh_grant[pc] || other_valid[pc];
      grant_req = pack_refresh_grant[pc] ? refresh_pack_cand[pc].req : other_req[pc];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grants_q <= '0;
        open_q <= '0;
        acted_q <= '0;
        hold_q <= '0;
        block_q <= '0;
      end else begin
        grants_q.row.valid <= grant_valid;
        grants_q.row.req <= grant_req;
        grants_q.row.half <= grant_half[pc];
        grants_q.col <= '0;
        open_q <= open_now;
        acted_q <= '0;
        if (grants_q.row.valid && grants_q.row.req.cmd == ROW_ACT) begin
          acted_q[grants_q.row.req.bank] <= 1'b1;
        end
        hold_q <= NUM_BANKS'(refresh_txq_bank_hold[pc]);
        block_q <= NUM_BANKS'(refresh_txq_act_block[pc]);
      end
    end

    // Grant rules of the slot packer
    always_comb begin
      refresh_legal = 1'b0;
      unique case (refresh_pack_cand[pc].req.cmd)
        ROW_REFAB, ROW_RFMAB: refresh_legal = (open_now == '0);
        ROW_REFPB, ROW_RFMPB: refresh_legal = !open_now[own_bank];
        default: ;
      endcase
    end

    always_comb begin
      assume (grant_half[pc] < 3'(HALVES_PER_CYCLE));
      if (power_down_q) assume (!pack_refresh_grant[pc] && !other_valid[pc]);
      if (pack_refresh_grant[pc]) begin
        assume (refresh_pack_cand[pc].valid && refresh_legal);
        assume (!other_valid[pc]);
        assume (!grant_half[pc][0]);
      end
      if ((pc == 1 && !MIRROR) || !CHECK_LEDGER) assume (!pack_refresh_grant[pc]);
      if (pc == 1 && !MIRROR) assume (!other_valid[pc]);
      if (other_valid[pc]) begin
        if (CHECK_LEDGER) assume (other_req[pc].cmd inside {ROW_ACT, ROW_PREPB, ROW_PREAB});
        else assume (other_req[pc].cmd inside {ROW_ACT, ROW_PREPB, ROW_PREAB, ROW_REFAB,
            ROW_REFPB, ROW_RFMAB, ROW_RFMPB});
        assume (other_bank < bank_t'(NUM_BANKS));
      end
      if (other_valid[pc] && other_req[pc].cmd == ROW_ACT) begin
        assume (!grant_half[pc][0]);
        assume (!open_now[other_bank] && !acted_q[other_bank]);
        assume (!hold_q[other_bank] && !block_q[other_bank]);
        assume (!recfg_refresh_drain);
        assume (hold_state_q != HOLD_QUIET);
      end
    end

    // Service bounds
    // An urgent candidate that the banks allow is granted within
    // GRANT_BOUND cycles, and a held bank is closed within CLOSE_BOUND.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_wait_q <= '0;
        close_wait_q <= '0;
      end else begin
        if (refresh_pack_cand[pc].valid && refresh_pack_urgent[pc] && refresh_legal &&
            !pack_refresh_grant[pc] && !preload_q) begin
          grant_wait_q <= grant_wait_q + 1'b1;
        end else begin
          grant_wait_q <= '0;
        end
        if ((open_now & NUM_BANKS'(refresh_txq_bank_hold[pc])) != '0 && !preload_q) begin
          close_wait_q <= close_wait_q + 1'b1;
        end else begin
          close_wait_q <= '0;
        end
      end
    end

    always_comb begin
      if (CHECK_LEDGER) begin
        assume (grant_wait_q < GRANT_BOUND);
        assume (close_wait_q < CLOSE_BOUND);
      end
    end
  end

  // Properties of PC0
  for (genvar pc = 0; pc < 1; pc++) begin : g_check
    chw_refresh_props #(
        .SID_BITS      (SID_BITS),
        .PROGRESS_BOUND(PROGRESS_BOUND),
        .CHECK_LEDGER  (CHECK_LEDGER),
        .CHECK_RAA     (CHECK_RAA),
        .CHECK_RFM     (CHECK_RFM),
        .RAA_BANK      (RAA_BANK),
        .REFI_CAP      (REFI_MAX)
    ) u_props (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_refresh    (cfg_refresh),
        .cfg_refi       (cfg_refi),
        .cfg_arfm_level (cfg_arfm_level_q),
        .refresh_enable (1'b1),
        .row_grant      (g_pc[pc].grants_q.row),
        .refresh_cand   (refresh_pack_cand[pc]),
        .refresh_urgent (refresh_pack_urgent[pc]),
        .act_block      (NUM_BANKS'(refresh_txq_act_block[pc])),
        .sid_round_mask (u_refresh.g_pc[pc].u_pc.sid_round_mask),
        .sid_urgent     (u_refresh.g_pc[pc].u_pc.sid_urgent),
        .sid_window_full(u_refresh.g_pc[pc].u_pc.sid_window_full),
        .raa            (u_refresh.g_pc[pc].u_pc.u_raa.raa_q)
    );
  end

  // Spare time of an all-bank hold
  // A bank opened since it was last closed keeps out of an all-bank hold
  // for its first SPARE_CYCLES cycles, and after them every bank is held.
  // The harness sends no RD or WR, so only a close ends a mark, and tRCD is
  // zero here. Checked in REFab mode, where no REFpb lock adds banks.
  localparam int SPARE_CYCLES = (SPARE_CK + 2) / 3;

  logic [NUM_BANKS-1:0] marked_q;
  logic [NUM_BANKS-1:0] marked_now;
  logic obligation_now;
  logic [$clog2(SPARE_CYCLES+2)-1:0] hold_age_q;
  logic spare_expected_q;
  logic all_expected_q;
  logic [NUM_BANKS-1:0] marked_seen_q;

  assign obligation_now = !PER_BANK && u_refresh.g_pc[0].u_pc.hold_applied &&
      u_refresh.g_pc[0].u_pc.obligation_hold;

  always_comb begin
    marked_now = marked_q;
    if (g_pc[0].grants_q.row.valid) begin
      unique case (g_pc[0].grants_q.row.req.cmd)
        ROW_ACT: marked_now[g_pc[0].grants_q.row.req.bank] = 1'b1;
        ROW_PREPB, ROW_REFPB, ROW_RFMPB: marked_now[g_pc[0].grants_q.row.req.bank] = 1'b0;
        ROW_PREAB, ROW_REFAB, ROW_RFMAB: marked_now = '0;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= '0;
      hold_age_q <= '0;
      spare_expected_q <= 1'b0;
      all_expected_q <= 1'b0;
      marked_seen_q <= '0;
    end else begin
      marked_q <= marked_now;
      if (!obligation_now) hold_age_q <= '0;
      else if (hold_age_q != ($clog2(SPARE_CYCLES + 2))'(SPARE_CYCLES)) hold_age_q <= hold_age_q + 1'b1;
      spare_expected_q <= obligation_now &&
          (hold_age_q < ($clog2(SPARE_CYCLES + 2))'(SPARE_CYCLES));
      all_expected_q <= obligation_now &&
          (hold_age_q >= ($clog2(SPARE_CYCLES + 2))'(SPARE_CYCLES));
      marked_seen_q <= marked_now;
    end
  end

  always @(posedge clk) begin
    if (rst_n && CHECK_LEDGER) begin
      spare_rule_keeps : assert (!spare_expected_q ||
          ((NUM_BANKS'(refresh_txq_bank_hold[0]) & marked_seen_q) == '0));
      spare_rule_ends : assert (!all_expected_q || (NUM_BANKS'(refresh_txq_bank_hold[0]) == '1));
      spare_rule_used : cover (spare_expected_q && (marked_seen_q != '0));
    end
  end

  // Nothing is offered once the hold has been taken
  always @(posedge clk) begin
    if (rst_n && HOLD) begin
      hold_quiet : assert (hold_state_q != HOLD_QUIET || !refresh_pack_cand[0].valid);
    end
  end

  // The fallback reached after the preload: a SID at 7 and 8 postponed, and
  // a REFab that pays a SID at 8
  logic signed [DEBT_BITS+1:0] obs_debt;
  logic refab_seen;

  assign obs_debt = g_check[0].u_props.obs_debt_q[0];
  assign refab_seen = g_pc[0].grants_q.row.valid && (g_pc[0].grants_q.row.req.cmd == ROW_REFAB);

  always @(posedge clk) begin
    if (rst_n && CHECK_LEDGER) begin
      fallback_debt_seven : cover (!preload_q && obs_debt == 7 * REFS_PER_ROUND);
      fallback_debt_eight : cover (!preload_q && obs_debt == 8 * REFS_PER_ROUND);
      fallback_debt_paid : cover (!preload_q && obs_debt == 8 * REFS_PER_ROUND && refab_seen);
    end
  end

endmodule
