// Bound checker for chw_recfg_lane
module chw_recfg_checker
  import chw_pkg::*;
  import chw_recfg_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input lane_state_e  state_q,
    input lane_op_e     op_q,
    input logic         start_commit,
    input logic         dp_idle,
    input logic         txq_quiesce,
    input logic         txq_idle,
    input logic         refresh_idle,
    input logic         refresh_drain,
    input logic         train_active,
    input chan_mode_e   mode,
    input row_cand_t    row_cand     [2],
    input logic         row_grant    [2],
    input col_cand_t    mrs_cand,
    input logic         mrs_grant,
    input logic         mod_done,
    input logic         fill_enable,
    input logic         fill_req     [2],
    input logic         axi_open     [2],
    input logic         dram_reset_n,
    input logic         init_req,
    input logic         update_req,
    input logic         update_start,
    input logic         update_busy,
    input request_set_t shadow_set,
    input request_set_t pending_set_q,
    input request_set_t current_set_q,
    input timing_t      timing,
    input dp_cfg_t      dp
);

  logic [1:0] open_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_past_q <= '0;
    else open_past_q <= {axi_open[1], axi_open[0]};
  end

  // MRS and PREab only on a quiesced, idle channel with refresh idle
  a_mrs_needs_idle_queues :
  assert property (@(posedge clk) disable iff (!rst_n) mrs_cand.valid |-> txq_quiesce && txq_idle)
  else $error("MRS candidate while the queues are not idle");

  a_mrs_needs_idle_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) mrs_cand.valid |-> refresh_idle)
  else $error("MRS candidate while refresh is not idle");

  a_mrs_after_reset_release :
  assert property (@(posedge clk) disable iff (!rst_n) mrs_cand.valid |-> dram_reset_n);

  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    a_preab_needs_idle_queues :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_cand[pc].valid |-> txq_quiesce && txq_idle)
    else $error("PREab candidate while the queues are not idle");

    a_row_grant_has_candidate :
    assert property (@(posedge clk) disable iff (!rst_n) row_grant[pc] |-> row_cand[pc].valid);

    a_preab_quiesced_mode :
    assert property (@(posedge clk) disable iff (!rst_n) row_cand[pc].valid |-> mode == MODE_QUIESCED)
    else $error("PREab candidate outside the quiesced mode");

    // The port takes its fill decision in its first open cycle
    a_fill_needs_open :
    assert property (@(posedge clk) disable iff (!rst_n) fill_req[pc] |-> axi_open[pc])
    else $error("fill requested while the port is closed");

    logic open_rise;

    assign open_rise = axi_open[pc] && !open_past_q[pc];

    a_fill_decided_at_open :
    assert property (@(posedge clk) disable iff (!rst_n) open_rise |-> fill_req[pc] == fill_enable)
    else $error("port opened without its fill request");
  end

  // Inside WDQS-to-CK mode only the MR8 write that ends it
  a_mrs_quiesced_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrs_cand.valid |-> mode == MODE_QUIESCED || (mode == MODE_WDQS_TRAIN &&
      mrs_cand.req.mr_addr == 5'(MR8) && !mrs_cand.req.mr_op[MR8_WDQS2CK]))
  else $error("MRS candidate outside the quiesced mode");

  a_wdqs_mode_follows_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == MODE_WDQS_TRAIN |-> op_q inside {OP_TRAIN_SET, OP_TRAIN_CLEAR})
  else $error("WDQS-to-CK mode outside a training MR8 sequence");

  a_mrs_grant_has_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) mrs_grant |-> mrs_cand.valid);

  // Commit only with the data path idle and tMOD over
  a_commit_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_commit |-> dp_idle && mod_done)
  else $error("timing set committed with data in flight or inside tMOD");

  // Drain and quiesce
  a_drain_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_drain |-> txq_quiesce);

  // The mode stays normal after quiesce only while the issue window drains
  a_mode_stops_picks :
  assert property (@(posedge clk) disable iff (!rst_n) mode != MODE_NORMAL |-> txq_quiesce);

  a_normal_mode_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      txq_quiesce && mode == MODE_NORMAL |-> state_q == LANE_QUIESCE);

  // Request copies, checked against registered values of the cycle before
  request_set_t shadow_set_past_q;
  request_set_t current_set_past_q;
  request_set_t pending_set_past_q;
  logic copy_load_past_q;

  always_ff @(posedge clk) begin
    shadow_set_past_q  <= shadow_set;
    current_set_past_q <= current_set_q;
    pending_set_past_q <= pending_set_q;
    copy_load_past_q   <= update_start || (state_q == LANE_RESET && init_req);
  end

  a_pending_copy :
  assert property (@(posedge clk) disable iff (!rst_n) update_req |=> pending_set_q == shadow_set_past_q)
  else $error("pending set differs from the shadows of its request");

  a_init_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == LANE_RESET && init_req |=> current_set_q == shadow_set_past_q)
  else $error("current set differs from the shadows of INIT_REQ");

  a_update_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_start |=> current_set_q == pending_set_past_q)
  else $error("current set differs from the pending set at the update start");

  a_update_start_quiesces :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_start |-> state_q == LANE_HOLD && op_q == OP_UPDATE)
  else $error("update copy taken outside the step into quiesce");

  a_current_copy_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_set_q != current_set_past_q |-> copy_load_past_q)
  else $error("current set changed outside an initialization or update start");

  a_busy_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(update_busy) |-> $past(update_req))
  else $error("UPDATE_BUSY rose without an update request");

  // The MR file supplies RL, WL and the auto-precharge values, and T_POWER_UP
  // is kept from initialization, so only the other fields are compared
  timing_t timing_from_set;

  always_comb begin
    timing_from_set = timing;
    timing_from_set.rl = '0;
    timing_from_set.wl = '0;
    timing_from_set.ap_rtp = '0;
    timing_from_set.ap_wr = '0;
    timing_from_set.ap_ras = '0;
    timing_from_set.power_up = '0;
  end

  a_commit_from_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_commit |=> timing_from_set == current_set_past_q.timing &&
      dp.ecc == current_set_past_q.ecc)
  else $error("committed set differs from the current set");

  // Latencies outside the data paths' range never reach the device
  a_mrs_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrs_cand.valid && mrs_cand.req.mr_addr == 5'd2 |->
      mrs_cand.req.mr_op >= 8'(RL_MIN) && mrs_cand.req.mr_op <= 8'(RL_MAX))
  else $error("MR2 with RL %0d outside %0d to %0d", mrs_cand.req.mr_op, RL_MIN, RL_MAX);

  a_mrs_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrs_cand.valid && mrs_cand.req.mr_addr == 5'd1 |-> mrs_cand.req.mr_op[4:0] >= 5'(WL_MIN))
  else $error("MR1 with WL %0d below %0d", mrs_cand.req.mr_op[4:0], WL_MIN);

  // Training exclusion: an update or ARFM change quiesces only with training idle
  a_quiesce_without_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == LANE_BLOCK ##1 state_q != LANE_BLOCK && op_q inside {OP_UPDATE, OP_ARFM}
      |-> $past(
      !train_active
  ))
  else $error("update started while training was active");

endmodule

bind chw_recfg_lane chw_recfg_checker u_chw_recfg_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .state_q      (state_q),
    .op_q         (op_q),
    .start_commit (start_commit),
    .dp_idle      (dp_idle),
    .txq_quiesce  (txq_quiesce),
    .txq_idle     (txq_idle),
    .refresh_idle (refresh_idle),
    .refresh_drain(refresh_drain),
    .train_active (train_active),
    .mode         (mode),
    .row_cand     (row_cand),
    .row_grant    (row_grant),
    .mrs_cand     (mrs_cand),
    .mrs_grant    (mrs_grant),
    .mod_done     (mod_done),
    .fill_enable  (fill_enable),
    .fill_req     (fill_req),
    .axi_open     (axi_open),
    .dram_reset_n (dram_reset_n),
    .init_req     (init_req),
    .update_req   (update_req),
    .update_start (update_start),
    .update_busy  (update_busy),
    .shadow_set   (shadow_set),
    .pending_set_q(pending_set_q),
    .current_set_q(current_set_q),
    .timing       (timing),
    .dp           (dp)
);
