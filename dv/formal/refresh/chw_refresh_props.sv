// Refresh obligations of one pseudo channel, checked against reference models
module chw_refresh_props
  import chw_pkg::*;
  import chw_refresh_pkg::*;
#(
    parameter  int SID_BITS       = 0,
    parameter  int PROGRESS_BOUND = 64,
    parameter  bit CHECK_LEDGER   = 1'b1,
    parameter  bit CHECK_RAA      = 1'b1,
    parameter  bit CHECK_RFM      = 1'b1,
    parameter  int RAA_BANK       = -1,
    parameter  int REFI_CAP       = (1 << REFI_BITS) - 1,
    localparam int NUM_SIDS       = 1 << SID_BITS,
    localparam int NUM_BANKS      = BANKS_PER_SID << SID_BITS
) (
    input logic clk,
    input logic rst_n,

    input refresh_cfg_t                 cfg_refresh,
    input logic         [REFI_BITS-1:0] cfg_refi,
    input logic         [          1:0] cfg_arfm_level,
    input logic                         refresh_enable,
    input row_grant_t                   row_grant,
    input row_cand_t                    refresh_cand,
    input logic                         refresh_urgent,
    input logic         [NUM_BANKS-1:0] act_block,

    // Unit internals
    input logic            [ NUM_SIDS-1:0][BANKS_PER_SID-1:0] sid_round_mask,
    input logic            [ NUM_SIDS-1:0]                    sid_urgent,
    input logic            [ NUM_SIDS-1:0]                    sid_window_full,
    input raa_t            [NUM_BANKS-1:0]                    raa
);

  localparam int OBS_DEBT_BITS = DEBT_BITS + 2;
  localparam int AGE_BITS = REFI_BITS + 1;
  localparam int PROGRESS_BITS = $clog2(PROGRESS_BOUND + 2);

  typedef logic signed [OBS_DEBT_BITS-1:0] obs_debt_t;
  typedef logic [AGE_BITS-1:0] age_t;

  // Broadcast decode
  logic refab;
  logic refpb;
  logic rfm;
  logic [SID_BITS:0] sid;
  logic [BA_BITS-1:0] ba;
  logic [1:0] edge_ck;

  assign refab = row_grant.valid && (row_grant.req.cmd == ROW_REFAB);
  assign refpb = row_grant.valid && (row_grant.req.cmd == ROW_REFPB);
  assign rfm = row_grant.valid && (row_grant.req.cmd inside {ROW_RFMAB, ROW_RFMPB});
  assign sid = (SID_BITS + 1)'(row_grant.req.bank >> BA_BITS);
  assign ba = row_grant.req.bank[BA_BITS-1:0];
  assign edge_ck = 2'(row_grant.half >> 1);

  // Reference round per SID
  logic [NUM_SIDS-1:0][BANKS_PER_SID-1:0] obs_round_q;
  logic [NUM_SIDS-1:0] obs_round_done;
  logic [NUM_SIDS-1:0] obs_paid;

  for (genvar s = 0; s < NUM_SIDS; s++) begin : g_round
    logic hit;
    assign hit = refpb && (sid == (SID_BITS + 1)'(s));
    assign obs_round_done[s] = hit && ((obs_round_q[s] | (BANKS_PER_SID'(1) << ba)) == '1);
    assign obs_paid[s] = refab || obs_round_done[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) obs_round_q[s] <= '0;
      else if (obs_paid[s]) obs_round_q[s] <= '0;
      else if (hit) obs_round_q[s] <= obs_round_q[s] | (BANKS_PER_SID'(1) << ba);
    end
  end

  // Reference debt per SID
  // The tREFI timer runs in CK and carries its remainder, so that a tREFI
  // that is not a multiple of three CK still averages out exactly. It counts
  // the CK that the device spends outside self-refresh, from the SRE and SRX
  // halves in the broadcast, and so runs one cycle behind the grants. When a
  // new tREFI finds the count already at or past it, one charge is made in
  // the next CK outside self-refresh and the count starts again from zero.
  logic [AGE_BITS-1:0] obs_refi_q;
  logic [AGE_BITS-1:0] obs_refi_step;
  logic [AGE_BITS-1:0] obs_device_ck;
  logic obs_self_refresh_q;
  logic sre;
  logic srx;
  logic obs_tick;
  obs_debt_t [NUM_SIDS-1:0] obs_debt_q;

  assign sre = row_grant.valid && (row_grant.req.cmd == ROW_SRE);
  assign srx = row_grant.valid && (row_grant.req.cmd == ROW_SRX);

  always_comb begin
    if (sre) obs_device_ck = AGE_BITS'(edge_ck);
    else if (srx) obs_device_ck = AGE_BITS'(CK_PER_CYCLE) - AGE_BITS'(edge_ck);
    else if (obs_self_refresh_q) obs_device_ck = '0;
    else obs_device_ck = AGE_BITS'(CK_PER_CYCLE);
  end

  logic obs_overdue;

  assign obs_refi_step = obs_refi_q + obs_device_ck;
  assign obs_overdue = (obs_refi_q >= AGE_BITS'(cfg_refi));
  assign obs_tick = refresh_enable && (cfg_refi != '0) && (obs_device_ck != '0) &&
      (obs_refi_step >= AGE_BITS'(cfg_refi));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_refi_q <= '0;
      obs_self_refresh_q <= 1'b0;
    end else begin
      if (sre) obs_self_refresh_q <= 1'b1;
      else if (srx) obs_self_refresh_q <= 1'b0;
      if (!refresh_enable) obs_refi_q <= '0;
      else if (obs_tick && obs_overdue) obs_refi_q <= '0;
      else if (obs_tick) obs_refi_q <= obs_refi_step - AGE_BITS'(cfg_refi);
      else obs_refi_q <= obs_refi_step;
    end
  end

  for (genvar s = 0; s < NUM_SIDS; s++) begin : g_debt
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) obs_debt_q[s] <= '0;
      else if (!refresh_enable) obs_debt_q[s] <= '0;
      else begin
        obs_debt_q[s] <= obs_debt_q[s] + (obs_tick ? obs_debt_t'(REFS_PER_ROUND) : '0) -
            (obs_paid[s] ? obs_debt_t'(REFS_PER_ROUND) : '0);
      end
    end
  end

  // Rolling tREFI window per SID
  // We keep the age in CK of the last nine payments. A tenth payment must
  // come at least tREFI after the oldest of them. A payment leaves the
  // window once its age reaches the tREFI in force and stays out after a
  // rise. Ages stop at the largest tREFI of the run.
  age_t [NUM_SIDS-1:0][WINDOW_LIMIT-1:0] obs_age_q;
  logic [NUM_SIDS-1:0][WINDOW_LIMIT-1:0] obs_age_valid_q;
  logic [NUM_SIDS-1:0][WINDOW_LIMIT-1:0] obs_age_live;
  logic [NUM_SIDS-1:0] window_ok;

  function automatic age_t age_step(input age_t age);
    return (age >= age_t'(REFI_CAP)) ? age : age + age_t'(CK_PER_CYCLE);
  endfunction

  for (genvar s = 0; s < NUM_SIDS; s++) begin : g_window
    assign window_ok[s] = !obs_age_valid_q[s][WINDOW_LIMIT-1] ||
        (obs_age_q[s][WINDOW_LIMIT-1] + age_t'(edge_ck) >= age_t'(cfg_refi));

    for (genvar k = 0; k < WINDOW_LIMIT; k++) begin : g_live
      assign obs_age_live[s][k] = obs_age_valid_q[s][k] &&
          (age_step(obs_age_q[s][k]) < age_t'(cfg_refi));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        obs_age_q[s] <= '0;
        obs_age_valid_q[s] <= '0;
      end else if (!refresh_enable) begin
        obs_age_valid_q[s] <= '0;
      end else begin
        for (int k = 0; k < WINDOW_LIMIT; k++) obs_age_q[s][k] <= age_step(obs_age_q[s][k]);
        obs_age_valid_q[s] <= obs_age_live[s];
        if (obs_paid[s]) begin
          obs_age_q[s][0] <= age_t'(CK_PER_CYCLE) - age_t'(edge_ck);
          for (int k = 1; k < WINDOW_LIMIT; k++) obs_age_q[s][k] <= age_step(obs_age_q[s][k-1]);
          obs_age_valid_q[s] <= {obs_age_live[s][WINDOW_LIMIT-2:0], 1'b1};
        end
      end
    end
  end

  // RFM recognition (HBM3 operations chapter, Table 37)
  // The rows marked illegal are treated as not recognized.
  logic rfm_recognized;
  logic rfm_cand;

  assign rfm_recognized = (cfg_arfm_level == 2'b00) ? cfg_refresh.dev_rfm : cfg_refresh.dev_arfm;
  assign rfm_cand = refresh_cand.valid && (refresh_cand.req.cmd inside {ROW_RFMAB, ROW_RFMPB});

  // RAA decrements
  logic raa_count_enable;
  raa_t raa_mmt;

  assign raa_count_enable = refresh_enable && cfg_refresh.raa_enable[cfg_arfm_level];
  assign raa_mmt = cfg_refresh.level[cfg_arfm_level].mmt;

  // Progress of an urgent refresh
  // A SID over the urgency level with room in its window must see an urgent
  // candidate within the bound, counted in cycles without one.
  logic needed;
  logic [PROGRESS_BITS-1:0] wait_q;

  assign needed = refresh_enable && ((sid_urgent & ~sid_window_full) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= '0;
    else if (!needed || (refresh_cand.valid && refresh_urgent)) wait_q <= '0;
    else if (wait_q <= PROGRESS_BITS'(PROGRESS_BOUND)) wait_q <= wait_q + 1'b1;
  end

`ifdef FORMAL

  // Values of the previous cycle for the one-expression checks
  raa_t [NUM_BANKS-1:0] raa_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) raa_q <= '0;
    else raa_q <= raa;
  end

  logic raa_reduced_q;
  logic [NUM_BANKS-1:0] raa_target_q;
  logic refab_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raa_reduced_q <= 1'b0;
      raa_target_q  <= '0;
      refab_q <= 1'b0;
    end else begin
      raa_reduced_q <= refab || refpb || rfm;
      refab_q <= refab;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        raa_target_q[bank] <= (row_grant.req.cmd inside {ROW_REFAB, ROW_RFMAB}) ||
            (row_grant.req.bank == bank_t'(bank));
      end
    end
  end

  for (genvar s = 0; s < NUM_SIDS; s++) begin : g_formal_sid
    always @(posedge clk) begin
      if (rst_n && CHECK_LEDGER) begin
        debt_limit : assert (obs_debt_q[s] <= obs_debt_t'(DEBT_MAX));
        pull_in_limit : assert (obs_debt_q[s] >= obs_debt_t'(DEBT_MIN));
        window_limit : assert (!obs_paid[s] || window_ok[s]);
        refab_clears_round : assert (!refab_q || (sid_round_mask[s] == '0));
        window_reached : cover (obs_age_valid_q[s][WINDOW_LIMIT-1] &&
            (obs_age_q[s][WINDOW_LIMIT-1] < age_t'(cfg_refi)));
        four_postponed : cover (obs_debt_q[s] >= obs_debt_t'(4 * REFS_PER_ROUND));
        round_completed : cover (obs_round_done[s]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && CHECK_LEDGER) begin
      refpb_once_per_round : assert (!refpb || !obs_round_q[sid][ba]);
      urgent_progress : assert (wait_q <= PROGRESS_BITS'(PROGRESS_BOUND));
    end
    if (rst_n && CHECK_RFM) begin
      rfm_only_recognized : assert (!rfm_cand || rfm_recognized);
    end
  end

  // The banks share one counter design, so a run may check a single bank
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_formal_bank
    always @(posedge clk) begin
      if (rst_n && CHECK_RAA && (RAA_BANK < 0 || RAA_BANK == bank)) begin
        raa_no_wrap : assert (!(raa_reduced_q && raa_target_q[bank]) || (raa[bank] <= raa_q[bank]));
        raa_limit : assert (!raa_count_enable || (raa[bank] <= raa_mmt));
        raa_blocks_act : assert (!raa_count_enable || (raa[bank] < raa_mmt) || act_block[bank]);
      end
    end
  end

`else

  for (genvar s = 0; s < NUM_SIDS; s++) begin : g_sva_sid
    a_debt_limit :
    assert property (@(posedge clk) disable iff (!rst_n) obs_debt_q[s] <= obs_debt_t'(DEBT_MAX))
    else $error("SID %0d owes more than 8 REFab: %0d", s, obs_debt_q[s]);

    a_pull_in_limit :
    assert property (@(posedge clk) disable iff (!rst_n) obs_debt_q[s] >= obs_debt_t'(DEBT_MIN))
    else $error("SID %0d pulled in more than 8 REFab: %0d", s, obs_debt_q[s]);

    a_window_limit :
    assert property (@(posedge clk) disable iff (!rst_n) obs_paid[s] |-> window_ok[s])
    else $error("SID %0d: tenth REFab equivalent inside one tREFI", s);

    a_refab_clears_round :
    assert property (@(posedge clk) disable iff (!rst_n) refab |=> sid_round_mask[s] == '0)
    else $error("REFab left the REFpb round of SID %0d open", s);
  end

  a_refpb_once_per_round :
  assert property (@(posedge clk) disable iff (!rst_n) refpb |-> !obs_round_q[sid][ba])
  else $error("REFpb to bank %0d twice in one round", row_grant.req.bank);

  a_rfm_only_recognized :
  assert property (@(posedge clk) disable iff (!rst_n) rfm_cand |-> rfm_recognized)
  else $error("RFM offered while the device treats it as RNOP");

  a_urgent_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      needed |-> ##[0:PROGRESS_BOUND] (!needed || (refresh_cand.valid && refresh_urgent)))
  else $error("urgent refresh not offered within %0d cycles", PROGRESS_BOUND);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_sva_bank
    a_raa_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        (refab || refpb || rfm) && ((row_grant.req.cmd inside {ROW_REFAB, ROW_RFMAB}) ||
        row_grant.req.bank == bank_t'(bank)) |=> raa[bank] <= $past(raa[bank]))
    else $error("RAA of bank %0d grew on a REF or RFM", bank);

    a_raa_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        raa_count_enable |-> raa[bank] <= raa_mmt)
    else $error("RAA of bank %0d past RAAMMT", bank);

    a_raa_blocks_act :
    assert property (@(posedge clk) disable iff (!rst_n)
        raa_count_enable && raa[bank] >= raa_mmt |-> act_block[bank])
    else $error("bank %0d at RAAMMT with ACT allowed", bank);
  end

`endif

endmodule
