// Command arbitration, slot packing and encoding of one channel
//
// In the grant stage each PC picks one row candidate by source priority from
// those that the registered masks of its bank timer and the channel timers
// allow, and the two PCs' row commands are placed into the six half-slots. Column candidates go into the
// column slots the PC owns in this cycle (even CK for PC0, odd CK for PC1).
// MRS and power commands take a cycle of their own. Grants are registered
// into the broadcast in the next cycle and encoded onto the pins after that.
module chw_slot_pack
  import chw_pkg::*;
  import chw_cmd_pkg::*;
#(
    parameter int SID_BITS = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  timing_t                      cfg_timing,
    /* verilator lint_off UNUSEDSIGNAL */
    // APAR is generated whatever MR0 says, so the data-path options are not needed here
    input  dp_cfg_t                      cfg_dp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  chan_mode_e                   cfg_mode,
    input  col_cand_t    [          1:0] txq_pack_col_cand   [2],
    input  row_cand_t                    txq_pack_row_cand   [2],
    output logic         [          1:0] pack_txq_col_grant  [2],
    output logic                         pack_txq_row_grant  [2],
    input  row_cand_t                    refresh_pack_cand   [2],
    input  logic                         refresh_pack_urgent [2],
    output logic                         pack_refresh_grant  [2],
    input  row_cand_t                    recfg_pack_row_cand [2],
    output logic                         pack_recfg_row_grant[2],
    input  col_cand_t                    recfg_pack_mrs_cand,
    output logic                         pack_recfg_mrs_grant,
    input  row_cand_t                    train_pack_row_cand [2],
    input  col_cand_t                    train_pack_col_cand [2],
    output logic                         pack_train_row_grant[2],
    output logic                         pack_train_col_grant[2],
    output logic                         pack_train_rfc_busy [2],
    input  row_cand_t                    pwr_pack_cand,
    input  logic                         pwr_pack_exit,
    output logic                         pack_pwr_grant,
    output pc_grants_t                   pack_pc_grants      [2],
    output logic         [MAX_BANKS-1:0] pack_bank_open      [2],
    output timer_ready_t                 pack_txq_ready      [2],
    output logic                         pack_chan_busy,
    output phy_cmd_t                     phy_cmd
);

  // Timer table
  timer_sets_t table_sets;
  timer_masks_t table_masks;
  pair_fit_t table_pair_fit;
  logic [1:0][1:0] table_bg_sel;
  logic table_valid;

  chw_cmd_timer_table u_timer_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_timing    (cfg_timing),
      .table_sets    (table_sets),
      .table_masks   (table_masks),
      .table_pair_fit(table_pair_fit),
      .table_bg_sel  (table_bg_sel),
      .table_valid   (table_valid)
  );

  // Channel timers
  row_grant_t [1:0] grant_row;
  col_place_t [1:0][1:0] grant_col;
  ready_mask_t rrefd_ready;
  ready_mask_t mrd_ready;
  ready_mask_t mod_ready;
  ready_mask_t rdmrs_ready;
  ready_mask_t exit_ready;
  logic spill;
  logic power_down;
  logic self_refresh;
  logic chan_busy_next;

  chw_chan_timer u_chan_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .table_sets            (table_sets),
      .table_masks           (table_masks),
      .pack_chan_row_grant   (grant_row),
      .pack_chan_col_grant   (grant_col),
      .chan_pack_rrefd_ready (rrefd_ready),
      .chan_pack_mrd_ready   (mrd_ready),
      .chan_pack_mod_ready   (mod_ready),
      .chan_pack_rdmrs_ready (rdmrs_ready),
      .chan_pack_exit_ready  (exit_ready),
      .chan_pack_spill       (spill),
      .chan_pack_power_down  (power_down),
      .chan_pack_self_refresh(self_refresh),
      .chan_pack_busy_next   (chan_busy_next)
  );

  // Mode cases
  // The mode comes late in the cycle, so the grants are worked out for each
  // mode in parallel and the mode only selects among them.
  localparam int MODE_CASES = 4;
  localparam int CASE_NORMAL = 0;
  localparam int CASE_QUIESCED = 1;
  localparam int CASE_WDQS = 2;
  localparam int CASE_NONE = 3;

  logic in_power;
  logic [MODE_CASES-1:0] case_traffic;
  logic [MODE_CASES-1:0] case_maintenance;
  logic [MODE_CASES-1:0] case_wdqs;
  logic [MODE_CASES-1:0] mode_case;

  assign in_power = power_down || self_refresh;

  always_comb begin
    case_traffic = '0;
    case_maintenance = '0;
    case_wdqs = '0;
    case_traffic[CASE_NORMAL] = !in_power;
    case_maintenance[CASE_NORMAL] = !in_power;
    case_maintenance[CASE_QUIESCED] = !in_power;
    case_wdqs[CASE_WDQS] = !in_power;

    mode_case = '0;
    unique case (cfg_mode)
      MODE_NORMAL: mode_case[CASE_NORMAL] = 1'b1;
      MODE_QUIESCED: mode_case[CASE_QUIESCED] = 1'b1;
      MODE_WDQS_TRAIN: mode_case[CASE_WDQS] = 1'b1;
      default: mode_case[CASE_NONE] = 1'b1;
    endcase
  end

  // Column slot ownership
  // Cycle n carries CK 3n to 3n+2, so PC p owns slot c when n + c + p is even.
  logic cycle_odd_q;
  slot_mask_t [1:0] owned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_odd_q <= 1'b0;
    else cycle_odd_q <= !cycle_odd_q;
  end

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      for (int slot = 0; slot < CK_PER_CYCLE; slot++) begin
        owned[pc][slot] = ((int'(cycle_odd_q) + slot + pc) % 2) == 0;
      end
    end
  end

  // Candidates per PC
  row_req_t [1:0][ROW_SOURCES-1:0] row_req;
  logic [1:0][ROW_SOURCES-1:0] row_offer;
  col_req_t [1:0][COL_SOURCES-1:0] col_req;
  logic [1:0][COL_SOURCES-1:0] col_offer;
  logic [1:0] refresh_urgent;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      row_req[pc][SRC_REFRESH] = refresh_pack_cand[pc].req;
      row_req[pc][SRC_RECFG] = recfg_pack_row_cand[pc].req;
      row_req[pc][SRC_TRAIN] = train_pack_row_cand[pc].req;
      row_req[pc][SRC_TXQ] = txq_pack_row_cand[pc].req;
      row_offer[pc][SRC_REFRESH] = refresh_pack_cand[pc].valid;
      row_offer[pc][SRC_RECFG] = recfg_pack_row_cand[pc].valid;
      row_offer[pc][SRC_TRAIN] = train_pack_row_cand[pc].valid;
      row_offer[pc][SRC_TXQ] = txq_pack_row_cand[pc].valid;
      refresh_urgent[pc] = refresh_pack_urgent[pc];

      col_req[pc][COL_TRAIN] = train_pack_col_cand[pc].req;
      col_req[pc][COL_TXQ0] = txq_pack_col_cand[pc][0].req;
      col_req[pc][COL_TXQ1] = txq_pack_col_cand[pc][1].req;
      col_offer[pc][COL_TRAIN] = train_pack_col_cand[pc].valid;
      col_offer[pc][COL_TXQ0] = txq_pack_col_cand[pc][0].valid;
      col_offer[pc][COL_TXQ1] = txq_pack_col_cand[pc][1].valid;
    end
  end

  // Bank timers
  logic [1:0][ROW_SOURCES-1:0] row_take;
  logic [1:0][1:0][COL_SOURCES-1:0] col_take;
  row_req_t row_query[2][ROW_SOURCES];
  col_req_t col_query[2][COL_SOURCES];
  half_mask_t timer_row_legal[2][ROW_SOURCES];
  slot_mask_t timer_col_legal[2][COL_SOURCES];
  logic [MAX_BANKS-1:0] bank_open[2];
  logic [1:0] all_idle;
  half_mask_t idle_ready[2];
  ready_mask_t rfc_ready[2];
  logic [1:0] refresh_busy_next;
  logic [1:0] rfc_busy;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      for (int src = 0; src < ROW_SOURCES; src++) row_query[pc][src] = row_req[pc][src];
      for (int src = 0; src < COL_SOURCES; src++) col_query[pc][src] = col_req[pc][src];
    end
  end

  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    chw_bank_timer #(
        .SID_BITS(SID_BITS)
    ) u_bank_timer (
        .clk                  (clk),
        .rst_n                (rst_n),
        .table_sets           (table_sets),
        .table_masks          (table_masks),
        .table_bg_sel         (table_bg_sel),
        .pack_timer_row_query (row_query[pc]),
        .timer_pack_row_legal (timer_row_legal[pc]),
        .pack_timer_col_query (col_query[pc]),
        .timer_pack_col_legal (timer_col_legal[pc]),
        .pack_timer_row_grant (grant_row[pc]),
        .pack_timer_row_take  (row_take[pc]),
        .pack_timer_col_grant (grant_col[pc]),
        .pack_timer_col_take  (col_take[pc]),
        .timer_pack_bank_open (bank_open[pc]),
        .timer_pack_all_idle  (all_idle[pc]),
        .timer_pack_idle_ready(idle_ready[pc]),
        .timer_pack_rfc_ready (rfc_ready[pc]),
        .timer_pack_busy_next (refresh_busy_next[pc]),
        .timer_pack_rfc_busy  (rfc_busy[pc]),
        .timer_txq_ready      (pack_txq_ready[pc])
    );
  end

  // Power command decode
  logic pwr_exit;
  logic pwr_entry;

  assign pwr_exit = (pwr_pack_cand.req.cmd == ROW_PDX && power_down) ||
      (pwr_pack_cand.req.cmd == ROW_SRX && self_refresh);
  assign pwr_entry = pwr_pack_cand.req.cmd inside {ROW_PDE, ROW_SRE};

  // MRS slot
  logic   mrs_offer;
  cslot_t mrs_slot;

  assign mrs_offer = recfg_pack_mrs_cand.valid && (recfg_pack_mrs_cand.req.cmd == COL_MRS);

  always_comb begin
    // The last slot is taken when neither earlier one fits
    logic [CK_PER_CYCLE-2:0] mrs_fit;
    for (int slot = 0; slot < CK_PER_CYCLE - 1; slot++) begin
      mrs_fit[slot] = (&all_idle) && idle_ready[0][2*slot] && idle_ready[1][2*slot] &&
          rfc_ready[0][2*slot] && rfc_ready[1][2*slot] && mrd_ready[2*slot] &&
          rdmrs_ready[2*slot] && exit_ready[2*slot] && !(spill && slot == 0);
    end
    mrs_slot = mrs_fit[0] ? 2'd0 : (mrs_fit[1] ? 2'd1 : 2'd2);
  end

  // Arbitration per mode case
  logic priority_q;
  logic [MODE_CASES-1:0][1:0] case_row_grant;
  logic [MODE_CASES-1:0][1:0][ROW_SOURCES-1:0] case_row_select;
  row_req_t [MODE_CASES-1:0][1:0] case_select_req;
  half_t [MODE_CASES-1:0][1:0] case_row_half;
  logic [MODE_CASES-1:0] case_row_priority;
  logic [MODE_CASES-1:0][1:0][COL_SOURCES-1:0] case_col_grant;
  col_place_t [MODE_CASES-1:0][1:0][1:0] case_col;
  logic [MODE_CASES-1:0][1:0][1:0][1:0] case_col_source;
  logic [MODE_CASES-1:0] case_mrs_take;
  logic [MODE_CASES-1:0] case_pwr_take;
  half_t [MODE_CASES-1:0] case_pwr_half;

  for (genvar mode_index = 0; mode_index < MODE_CASES; mode_index++) begin : g_case
    chw_grant_arb u_arb (
        .pack_arb_traffic       (case_traffic[mode_index]),
        .pack_arb_maintenance   (case_maintenance[mode_index]),
        .pack_arb_wdqs          (case_wdqs[mode_index]),
        .pack_arb_table_valid   (table_valid),
        .pack_arb_pair_fit      (table_pair_fit),
        .pack_arb_bg_sel        (table_bg_sel),
        .pack_arb_owned         (owned),
        .pack_arb_priority      (priority_q),
        .pack_arb_row_req       (row_req),
        .pack_arb_row_offer     (row_offer),
        .pack_arb_refresh_urgent(refresh_urgent),
        .pack_arb_col_req       (col_req),
        .pack_arb_col_offer     (col_offer),
        .pack_arb_row_legal     (timer_row_legal),
        .pack_arb_col_legal     (timer_col_legal),
        .pack_arb_rrefd_ready   (rrefd_ready),
        .pack_arb_mrd_ready     (mrd_ready),
        .pack_arb_mod_ready     (mod_ready),
        .pack_arb_rdmrs_ready   (rdmrs_ready),
        .pack_arb_exit_ready    (exit_ready),
        .pack_arb_spill         (spill),
        .pack_arb_all_idle      (all_idle),
        .pack_arb_idle_ready    (idle_ready),
        .pack_arb_rfc_ready     (rfc_ready),
        .pack_arb_mrs_offer     (mrs_offer),
        .pack_arb_pwr_offer     (pwr_pack_cand.valid),
        .pack_arb_pwr_exit      (pwr_exit),
        .pack_arb_pwr_entry     (pwr_entry),
        .pack_arb_pwr_exit_flag (pwr_pack_exit),
        .arb_pack_row_grant     (case_row_grant[mode_index]),
        .arb_pack_row_select    (case_row_select[mode_index]),
        .arb_pack_select_req    (case_select_req[mode_index]),
        .arb_pack_row_half      (case_row_half[mode_index]),
        .arb_pack_row_priority  (case_row_priority[mode_index]),
        .arb_pack_col_grant     (case_col_grant[mode_index]),
        .arb_pack_col           (case_col[mode_index]),
        .arb_pack_col_source    (case_col_source[mode_index]),
        .arb_pack_mrs_take      (case_mrs_take[mode_index]),
        .arb_pack_pwr_take      (case_pwr_take[mode_index]),
        .arb_pack_pwr_half      (case_pwr_half[mode_index])
    );
  end

  // Selection by mode
  // In reset no power command goes either, which only the last case needs.
  logic [1:0] place_row_grant;
  logic [1:0][ROW_SOURCES-1:0] row_select;
  row_req_t [1:0] select_req;
  half_t [1:0] place_row_half;
  logic row_priority;
  logic [1:0][COL_SOURCES-1:0] place_col_grant;
  col_place_t [1:0][1:0] place_col;
  logic [1:0][1:0][1:0] place_col_source;
  logic mrs_take;
  logic pwr_take;
  half_t pwr_half;
  logic mode_reset;

  assign mode_reset = (cfg_mode == MODE_RESET);

  always_comb begin
    place_row_grant = '0;
    row_select = '0;
    select_req = '0;
    place_row_half = '0;
    row_priority = 1'b0;
    place_col_grant = '0;
    place_col = '0;
    place_col_source = '0;
    mrs_take = 1'b0;
    pwr_take = 1'b0;
    pwr_half = '0;
    for (int mode_index = 0; mode_index < MODE_CASES; mode_index++) begin
      if (mode_case[mode_index]) begin
        place_row_grant |= case_row_grant[mode_index];
        row_select |= case_row_select[mode_index];
        select_req |= case_select_req[mode_index];
        place_row_half |= case_row_half[mode_index];
        row_priority |= case_row_priority[mode_index];
        place_col_grant |= case_col_grant[mode_index];
        place_col |= case_col[mode_index];
        place_col_source |= case_col_source[mode_index];
        mrs_take |= case_mrs_take[mode_index];
        pwr_half |= case_pwr_half[mode_index];
        if (mode_index == CASE_NONE) pwr_take |= case_pwr_take[mode_index] && !mode_reset;
        else pwr_take |= case_pwr_take[mode_index];
      end
    end
  end

  // Grants of this cycle
  logic exclusive;
  logic [1:0] row_grant_valid;
  logic [1:0][COL_SOURCES-1:0] col_grant_valid;

  assign exclusive = !table_valid || pwr_take || mrs_take;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      row_grant_valid[pc] = place_row_grant[pc] && !exclusive;
      col_grant_valid[pc] = exclusive ? '0 : place_col_grant[pc];

      grant_row[pc] = '{
          valid: row_grant_valid[pc],
          req: select_req[pc],
          half: place_row_half[pc]
      };
      grant_col[pc] = exclusive ? '0 : place_col[pc];
      if (pwr_take) begin
        grant_row[pc] = '{valid: 1'b1, req: pwr_pack_cand.req, half: pwr_half};
      end
      if (mrs_take) begin
        grant_col[pc][0] = '{valid: 1'b1, req: recfg_pack_mrs_cand.req, slot: mrs_slot};
      end

      // Sources of the grants, for the bank decode in the bank timers
      row_take[pc] = row_grant_valid[pc] ? row_select[pc] : '0;
      for (int j = 0; j < 2; j++) begin
        col_take[pc][j] = '0;
        if (grant_col[pc][j].valid && !mrs_take) col_take[pc][j][place_col_source[pc][j]] = 1'b1;
      end

      pack_refresh_grant[pc]   = row_grant_valid[pc] && row_select[pc][SRC_REFRESH];
      pack_recfg_row_grant[pc] = row_grant_valid[pc] && row_select[pc][SRC_RECFG];
      pack_train_row_grant[pc] = row_grant_valid[pc] && row_select[pc][SRC_TRAIN];
      pack_txq_row_grant[pc]   = row_grant_valid[pc] && row_select[pc][SRC_TXQ];
      pack_train_col_grant[pc] = col_grant_valid[pc][COL_TRAIN];
      pack_txq_col_grant[pc]   = {col_grant_valid[pc][COL_TXQ1], col_grant_valid[pc][COL_TXQ0]};
    end
  end

  assign pack_recfg_mrs_grant = mrs_take;
  assign pack_pwr_grant = pwr_take;

  // Priority alternates after each row grant of the PC that held it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) priority_q <= 1'b0;
    else if (row_grant_valid[row_priority]) priority_q <= !row_priority;
  end

  // Grant broadcast
  pc_grants_t [1:0] broadcast_d;
  pc_grants_t [1:0] broadcast_q;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      broadcast_d[pc].row = grant_row[pc];
      for (int j = 0; j < 2; j++) begin
        // Only the tag fields of the granted candidate travel with the grant
        /* verilator lint_off UNUSEDSIGNAL */
        col_cand_t source;
        /* verilator lint_on UNUSEDSIGNAL */
        unique case (place_col_source[pc][j])
          2'(COL_TXQ0): source = txq_pack_col_cand[pc][0];
          2'(COL_TXQ1): source = txq_pack_col_cand[pc][1];
          default: source = train_pack_col_cand[pc];
        endcase
        if (mrs_take) source = recfg_pack_mrs_cand;
        broadcast_d[pc].col[j] = '{
            valid: grant_col[pc][j].valid,
            req: grant_col[pc][j].req,
            slot: grant_col[pc][j].slot,
            tag: source.tag,
            win_slot: source.win_slot,
            wq_index: source.wq_index,
            last: source.last
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) broadcast_q <= '0;
    else broadcast_q <= broadcast_d;
  end

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      pack_pc_grants[pc] = broadcast_q[pc];
      pack_bank_open[pc] = bank_open[pc];
    end
  end

  // Busy flags
  // Each leaves from a register of its own, because the receivers take them
  // early in the cycle. A REF or RFM still within tRFC marks the start of a
  // deskew window busy.
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= 1'b0;
    else busy_q <= chan_busy_next || (|refresh_busy_next);
  end

  assign pack_chan_busy = busy_q;
  assign pack_train_rfc_busy[0] = rfc_busy[0];
  assign pack_train_rfc_busy[1] = rfc_busy[1];

  // Encode
  chw_cmd_encode u_encode (
      .clk               (clk),
      .rst_n             (rst_n),
      .pack_encode_grants(broadcast_q),
      .phy_cmd           (phy_cmd)
  );

endmodule
