// Bound checker for chw_recfg_lane
module chw_recfg_checker
  import chw_pkg::*;
  import chw_recfg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input lane_state_e state_q,
    input lane_op_e    op_q,
    input logic        start_commit,
    input logic        dp_idle,
    input logic        txq_quiesce,
    input logic        txq_idle,
    input logic        refresh_idle,
    input logic        refresh_drain,
    input logic        train_active,
    input chan_mode_e  mode,
    input row_cand_t   row_cand     [2],
    input logic        row_grant    [2],
    input col_cand_t   mrs_cand,
    input logic        mrs_grant,
    input logic        mod_done,
    input logic        fill_enable,
    input logic        fill_req     [2],
    input logic        axi_open     [2],
    input logic        dram_reset_n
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
    .dram_reset_n (dram_reset_n)
);
