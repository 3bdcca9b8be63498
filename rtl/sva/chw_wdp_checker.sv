// Bound checker for chw_wdp
module chw_wdp_checker
  import chw_pkg::*;
  import chw_dp_pkg::*;
(
    // The checker takes whole structs and looks at a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk,
    input logic                          rst_n,
    input timing_t                       cfg_timing,
    input logic                          txq_wdp_stage_valid,
    input win_t                          txq_wdp_stage_slot,
    input pc_grants_t                    pack_pc_grants,
    input logic                          dram_reset_n,
    input phy_wr_t                       phy_wr,
    input logic                          wdp_busy,
    input logic       [CK_PER_CYCLE-1:0] lane_start,
    input logic                          spill_valid_q,
    input logic       [             1:0] queue_pop,
    input logic       [             1:0] queue_head_valid,
    input logic       [     DQ_BITS-1:0] raw_state_q,
    input logic       [    DBI_BITS-1:0] dbi_state_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [WINDOW_DEPTH-1:0] staged_q;
  logic [WINDOW_DEPTH-1:0] released;
  logic [1:0] is_write;
  logic [1:0] is_queue_write;

  // Slots holding staged data until their last WR grant. Training writes
  // carry a fixed pattern and use no slot.
  always_comb begin
    released = '0;
    for (int i = 0; i < 2; i++) begin
      is_write[i] = pack_pc_grants.col[i].valid && (pack_pc_grants.col[i].req.cmd == COL_WR);
      is_queue_write[i] = is_write[i] && (pack_pc_grants.col[i].tag.dest != TAG_TRAIN);
      if (is_queue_write[i] && pack_pc_grants.col[i].last)
        released[pack_pc_grants.col[i].win_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) staged_q <= '0;
    else begin
      staged_q <= (staged_q & ~released)
          | (txq_wdp_stage_valid ? (WINDOW_DEPTH'(1) << txq_wdp_stage_slot) : '0);
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_grant
    a_write_grant_staged :
    assert property (@(posedge clk) disable iff (!rst_n)
        is_queue_write[i] |-> staged_q[pack_pc_grants.col[i].win_slot])
    else
      $error(
          "WR grant for window slot %0d that holds no staged data", pack_pc_grants.col[i].win_slot
      );

    a_write_latency_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        is_write[i] |-> (cfg_timing.wl >= CK_TIMER_BITS'(MIN_LATENCY))
                        && (cfg_timing.wl <= CK_TIMER_BITS'(MAX_WL)));

    a_head_for_pop :
    assert property (@(posedge clk) disable iff (!rst_n) queue_pop[i] |-> queue_head_valid[i])
    else $error("write burst due with no data in the burst queue");
  end

  a_two_writes_two_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      &is_write |-> (pack_pc_grants.col[0].slot != pack_pc_grants.col[1].slot));

  // A slot is staged again only from the broadcast of its last WR on
  a_stage_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      txq_wdp_stage_valid |-> !staged_q[txq_wdp_stage_slot] || released[txq_wdp_stage_slot])
  else $error("window slot %0d staged while its data is still needed", txq_wdp_stage_slot);

  // Bursts never overlap on the bus
  a_bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(spill_valid_q && lane_start[0]) && !(lane_start[0] && lane_start[1])
      && !(lane_start[1] && lane_start[2]));

  // Whole CK lanes on the pins
  for (genvar lane = 0; lane < CK_PER_CYCLE; lane++) begin : g_lane
    a_lane_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        (phy_wr.valid[lane*UI_PER_CK+:UI_PER_CK] == '0)
        || (phy_wr.valid[lane*UI_PER_CK+:UI_PER_CK] == '1));
  end

  a_idle_pins :
  assert property (@(posedge clk) disable iff (!rst_n) !wdp_busy |=> (phy_wr.valid == '0));

  a_dram_reset_clears_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dram_reset_n |=> (raw_state_q == '0) && (dbi_state_q == '0));

endmodule

bind chw_wdp chw_wdp_checker u_chw_wdp_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_timing         (cfg_timing),
    .txq_wdp_stage_valid(txq_wdp_stage_valid),
    .txq_wdp_stage_slot (txq_wdp_stage_slot),
    .pack_pc_grants     (pack_pc_grants),
    .dram_reset_n       (dram_reset_n),
    .phy_wr             (phy_wr),
    .wdp_busy           (wdp_busy),
    .lane_start         (lane_start),
    .spill_valid_q      (spill_valid_q),
    .queue_pop          (queue_pop),
    .queue_head_valid   (queue_head_valid),
    .raw_state_q        (raw_state_q),
    .dbi_state_q        (dbi_state_q)
);
