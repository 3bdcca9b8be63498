// Bound checker for chw_slot_pack
module chw_slot_pack_checker
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input timing_t               cfg_timing,
    input chan_mode_e            cfg_mode,
    input col_cand_t  [1:0]      txq_pack_col_cand   [2],
    input row_cand_t             txq_pack_row_cand   [2],
    input logic       [1:0]      pack_txq_col_grant  [2],
    input logic                  pack_txq_row_grant  [2],
    input row_cand_t             refresh_pack_cand   [2],
    input logic                  pack_refresh_grant  [2],
    input row_cand_t             recfg_pack_row_cand [2],
    input logic                  pack_recfg_row_grant[2],
    input logic                  recfg_mrs_valid,
    input col_req_t              recfg_mrs_req,
    input logic                  pack_recfg_mrs_grant,
    input row_cand_t             train_pack_row_cand [2],
    input col_cand_t             train_pack_col_cand [2],
    input logic                  pack_train_row_grant[2],
    input logic                  pack_train_col_grant[2],
    input logic                  pwr_valid,
    input row_req_t              pwr_req,
    input logic                  pack_pwr_grant,
    input pc_grants_t            pack_pc_grants      [2],
    input phy_cmd_t              phy_cmd,
    input row_grant_t [1:0]      grant_row,
    input col_place_t [1:0][1:0] grant_col,
    input slot_mask_t [1:0]      owned,
    input logic                  spill
);

  function automatic half_mask_t occupancy(row_grant_t grant);
    half_mask_t mask;
    int length;
    length = int'(row_length(grant.req.cmd));
    mask   = '0;
    if (grant.valid) begin
      for (int k = 0; k < HALVES_PER_CYCLE; k++) begin
        mask[k] = (k >= int'(grant.half)) && (k < int'(grant.half) + length);
      end
    end
    return mask;
  endfunction

  logic any_row_grant;
  logic any_col_grant;

  assign any_row_grant = pack_refresh_grant[0] || pack_refresh_grant[1] ||
      pack_recfg_row_grant[0] || pack_recfg_row_grant[1] || pack_train_row_grant[0] ||
      pack_train_row_grant[1] || pack_txq_row_grant[0] || pack_txq_row_grant[1];
  assign any_col_grant = (|pack_txq_col_grant[0]) || (|pack_txq_col_grant[1]) ||
      pack_train_col_grant[0] || pack_train_col_grant[1];

  for (genvar pc = 0; pc < 2; pc++) begin : g_pc

    // One row command per PC and cycle, from exactly one source
    a_row_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {
          pack_refresh_grant[pc],
          pack_recfg_row_grant[pc],
          pack_train_row_grant[pc],
          pack_txq_row_grant[pc]
        }
    ))
    else $error("PC%0d: two row grants in one cycle", pc);

    // No grant without a candidate
    a_txq_row_cand :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_txq_row_grant[pc] |-> txq_pack_row_cand[pc].valid)
    else $error("PC%0d: txq row grant without candidate", pc);

    a_refresh_cand :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_refresh_grant[pc] |-> refresh_pack_cand[pc].valid)
    else $error("PC%0d: refresh grant without candidate", pc);

    a_recfg_cand :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_recfg_row_grant[pc] |-> recfg_pack_row_cand[pc].valid)
    else $error("PC%0d: reconfiguration grant without candidate", pc);

    a_train_row_cand :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_row_grant[pc] |-> train_pack_row_cand[pc].valid)
    else $error("PC%0d: training row grant without candidate", pc);

    a_train_col_cand :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_col_grant[pc] |-> train_pack_col_cand[pc].valid)
    else $error("PC%0d: training column grant without candidate", pc);

    for (genvar j = 0; j < 2; j++) begin : g_burst
      a_txq_col_cand :
      assert property (@(posedge clk) disable iff (!rst_n)
          pack_txq_col_grant[pc][j] |-> txq_pack_col_cand[pc][j].valid)
      else $error("PC%0d: txq column grant %0d without candidate", pc, j);

      // Column commands only in this PC's own slots
      a_col_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant_col[pc][j].valid && grant_col[pc][j].req.cmd != COL_MRS |->
          owned[pc][grant_col[pc][j].slot])
      else $error("PC%0d: column command in the other PC's slot", pc);

      // REF and RFM need a CNOP of their own PC in their CK
      a_refresh_cnop :
      assert property (@(posedge clk) disable iff (!rst_n) grant_row[pc].valid && is_refresh(
          grant_row[pc].req.cmd
      ) && grant_col[pc][j].valid |-> grant_col[pc][j].slot != cslot_t'(grant_row[pc].half[2:1]))
      else $error("PC%0d: refresh beside its own column command", pc);
    end

    // Only PRE on a falling edge
    a_falling_pre :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_row[pc].valid && grant_row[pc].half[0] |-> is_precharge(
        grant_row[pc].req.cmd
    ))
    else $error("PC%0d: non-PRE row command on a falling edge", pc);

    // Quiesced and training modes hold the txq back
    a_txq_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_txq_row_grant[pc] || (|pack_txq_col_grant[pc]) |-> cfg_mode == MODE_NORMAL)
    else $error("PC%0d: txq command outside normal mode", pc);

    a_wdqs_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_mode == MODE_WDQS_TRAIN && grant_row[pc].valid |-> is_refresh(
        grant_row[pc].req.cmd
    ))
    else $error("PC%0d: row command other than REF or RFM in WDQS training", pc);

    // A granted command is the candidate of the source it was granted to
    a_txq_row_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_txq_row_grant[pc] |-> grant_row[pc].valid && grant_row[pc].req == txq_pack_row_cand[pc].req)
    else $error("PC%0d: txq row grant carries another command", pc);

    a_refresh_row_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_refresh_grant[pc] |-> grant_row[pc].valid && grant_row[pc].req == refresh_pack_cand[pc].req)
    else $error("PC%0d: refresh grant carries another command", pc);

    a_recfg_row_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_recfg_row_grant[pc] |->
        grant_row[pc].valid && grant_row[pc].req == recfg_pack_row_cand[pc].req)
    else $error("PC%0d: reconfiguration grant carries another command", pc);

    a_train_row_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_row_grant[pc] |->
        grant_row[pc].valid && grant_row[pc].req == train_pack_row_cand[pc].req)
    else $error("PC%0d: training row grant carries another command", pc);

    // No row command goes out without a grant to its source
    a_row_has_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_row[pc].valid |-> pack_refresh_grant[pc] || pack_recfg_row_grant[pc] ||
        pack_train_row_grant[pc] || pack_txq_row_grant[pc] || pack_pwr_grant)
    else $error("PC%0d: row command without a grant", pc);

    // Column commands and column grants match one to one
    for (genvar j = 0; j < 2; j++) begin : g_col_req
      a_txq_col_req :
      assert property (@(posedge clk) disable iff (!rst_n)
          pack_txq_col_grant[pc][j] |->
          (grant_col[pc][0].valid && grant_col[pc][0].req == txq_pack_col_cand[pc][j].req) ||
          (grant_col[pc][1].valid && grant_col[pc][1].req == txq_pack_col_cand[pc][j].req))
      else $error("PC%0d: txq column grant %0d carries another command", pc, j);
    end

    a_train_col_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_train_col_grant[pc] |->
        (grant_col[pc][0].valid && grant_col[pc][0].req == train_pack_col_cand[pc].req) ||
        (grant_col[pc][1].valid && grant_col[pc][1].req == train_pack_col_cand[pc].req))
    else $error("PC%0d: training column grant carries another command", pc);

    a_col_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pack_recfg_mrs_grant |->
        $countones({grant_col[pc][1].valid, grant_col[pc][0].valid}) ==
        $countones({pack_txq_col_grant[pc], pack_train_col_grant[pc]}))
    else $error("PC%0d: column commands and column grants differ in number", pc);

    a_mrs_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_recfg_mrs_grant |-> grant_col[pc][0].valid && grant_col[pc][0].req == recfg_mrs_req)
    else $error("PC%0d: MRS grant carries another command", pc);

    // A granted txq burst reaches the broadcast with its read tag, window
    // slot, write entry and last flag, which route its data
    col_cand_t [1:0] taken_q;
    logic [1:0] taken_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_valid_q <= '0;
        taken_q <= '0;
      end else begin
        taken_valid_q <= pack_txq_col_grant[pc];
        taken_q <= txq_pack_col_cand[pc];
      end
    end

    // Only the routing fields are compared
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic logic carried(col_cand_t cand, col_grant_t grant);
      return grant.valid && grant.req == cand.req && grant.tag == cand.tag &&
          grant.win_slot == cand.win_slot && grant.wq_index == cand.wq_index &&
          grant.last == cand.last;
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar j = 0; j < 2; j++) begin : g_col_tag
      a_col_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          taken_valid_q[j] |-> carried(taken_q[j], pack_pc_grants[pc].col[0]) ||
          carried(taken_q[j], pack_pc_grants[pc].col[1]))
      else $error("PC%0d: txq column grant %0d broadcast with another tag", pc, j);
    end

    // The broadcast is this cycle's grants, one cycle later
    a_broadcast :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 pack_pc_grants[pc].row == $past(
        grant_row[pc]
    ) && pack_pc_grants[pc].col[0].valid == $past(
        grant_col[pc][0].valid
    ) && pack_pc_grants[pc].col[1].valid == $past(
        grant_col[pc][1].valid
    ))
    else $error("PC%0d: grant broadcast differs from the grants", pc);
  end

  // Nothing overlaps an ACT or another row command
  half_mask_t [1:0] occupied;

  assign occupied[0] = occupancy(grant_row[0]);
  assign occupied[1] = occupancy(grant_row[1]);

  a_row_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_row[0].valid && grant_row[1].valid && !is_power(
      grant_row[0].req.cmd
  ) |-> (occupied[0] & occupied[1]) == '0)
  else $error("two row commands share a half-slot");

  a_power_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_pwr_grant |-> grant_row[0] == grant_row[1] && is_power(
      grant_row[0].req.cmd
  ))
  else $error("power command not the same on both PCs");

  a_spill_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) spill |-> !occupied[0][0] && !occupied[1][0])
  else $error("row command on the third edge of an ACT");

  // tRREFD is never met inside one cycle
  a_rrefd_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_row[0].valid && grant_row[1].valid && !is_power(
      grant_row[0].req.cmd
  ) |-> !(is_per_bank_refresh(
      grant_row[0].req.cmd
  ) && (grant_row[1].req.cmd == ROW_ACT || is_refresh(
      grant_row[1].req.cmd
  )) && grant_row[1].half > grant_row[0].half) && !(is_per_bank_refresh(
      grant_row[1].req.cmd
  ) && (grant_row[0].req.cmd == ROW_ACT || is_refresh(
      grant_row[0].req.cmd
  )) && grant_row[0].half > grant_row[1].half))
  else $error("per-bank refresh and a later ACT or refresh of the other PC in one cycle");

  // MRS and power commands own their cycle
  a_mrs_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_recfg_mrs_grant |-> !any_row_grant && !any_col_grant && !pack_pwr_grant)
  else $error("MRS shares its cycle");

  a_mrs_cand :
  assert property (@(posedge clk) disable iff (!rst_n) pack_recfg_mrs_grant |-> recfg_mrs_valid)
  else $error("MRS grant without candidate");

  a_pwr_req :
  assert property (@(posedge clk) disable iff (!rst_n) pack_pwr_grant |-> grant_row[0].req == pwr_req)
  else $error("power grant carries another command");

  a_pwr_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_pwr_grant |-> !any_row_grant && !any_col_grant && pwr_valid)
  else $error("power command shares its cycle or has no candidate");

  // The timer table follows a new timing set two cycles late and holds every
  // grant in the second of them itself. The first relies on the
  // reconfiguration sequencer, which commits in a cycle in which the queue,
  // refresh and training are still held, so no source has a candidate when
  // the new set arrives.
  logic any_grant;

  assign any_grant = any_row_grant || any_col_grant || pack_recfg_mrs_grant || pack_pwr_grant;

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      cfg_timing
  ) |-> !any_grant ##1 !any_grant)
  else $error("grant on a timer table older than the timing set");

  a_reset_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_mode == MODE_RESET |-> !any_row_grant && !any_col_grant && !pack_recfg_mrs_grant &&
      !pack_pwr_grant)
  else $error("grant in reset mode");

  // APAR even on every half, NOPs included
  for (genvar half = 0; half < HALVES_PER_CYCLE; half++) begin : g_parity
    a_apar :
    assert property (@(posedge clk) disable iff (!rst_n)
        phy_cmd.apar[half] == ^{phy_cmd.row[half], phy_cmd.arfu[half],
                                phy_cmd.col[half/2][half%2]})
    else $error("APAR wrong on half %0d", half);
  end

  a_arfu_low :
  assert property (@(posedge clk) disable iff (!rst_n) phy_cmd.arfu == '0)
  else $error("ARFU driven high");

endmodule

bind chw_slot_pack chw_slot_pack_checker u_chw_slot_pack_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_timing          (cfg_timing),
    .cfg_mode            (cfg_mode),
    .txq_pack_col_cand   (txq_pack_col_cand),
    .txq_pack_row_cand   (txq_pack_row_cand),
    .pack_txq_col_grant  (pack_txq_col_grant),
    .pack_txq_row_grant  (pack_txq_row_grant),
    .refresh_pack_cand   (refresh_pack_cand),
    .pack_refresh_grant  (pack_refresh_grant),
    .recfg_pack_row_cand (recfg_pack_row_cand),
    .pack_recfg_row_grant(pack_recfg_row_grant),
    .recfg_mrs_valid     (recfg_pack_mrs_cand.valid),
    .recfg_mrs_req       (recfg_pack_mrs_cand.req),
    .pack_recfg_mrs_grant(pack_recfg_mrs_grant),
    .train_pack_row_cand (train_pack_row_cand),
    .train_pack_col_cand (train_pack_col_cand),
    .pack_train_row_grant(pack_train_row_grant),
    .pack_train_col_grant(pack_train_col_grant),
    .pwr_valid           (pwr_pack_cand.valid),
    .pwr_req             (pwr_pack_cand.req),
    .pack_pwr_grant      (pack_pwr_grant),
    .pack_pc_grants      (pack_pc_grants),
    .phy_cmd             (phy_cmd),
    .grant_row           (grant_row),
    .grant_col           (grant_col),
    .owned               (owned),
    .spill               (spill)
);
