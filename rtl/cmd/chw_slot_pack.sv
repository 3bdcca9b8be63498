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
  logic chan_busy;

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
      .chan_pack_busy        (chan_busy)
  );

  // Mode masks
  logic in_power;
  logic traffic_mode;
  logic maintenance_mode;
  logic refresh_mode;
  logic wdqs_mode;

  assign in_power = power_down || self_refresh;
  assign traffic_mode = (cfg_mode == MODE_NORMAL) && !in_power;
  assign maintenance_mode = (cfg_mode inside {MODE_NORMAL, MODE_QUIESCED}) && !in_power;
  assign wdqs_mode = (cfg_mode == MODE_WDQS_TRAIN) && !in_power;
  assign refresh_mode = maintenance_mode || wdqs_mode;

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
  logic [1:0][ROW_SOURCES-1:0] row_valid;
  col_req_t [1:0][COL_SOURCES-1:0] col_req;
  logic [1:0][COL_SOURCES-1:0] col_valid;
  logic [1:0] urgent;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      row_req[pc][SRC_REFRESH] = refresh_pack_cand[pc].req;
      row_req[pc][SRC_RECFG] = recfg_pack_row_cand[pc].req;
      row_req[pc][SRC_TRAIN] = train_pack_row_cand[pc].req;
      row_req[pc][SRC_TXQ] = txq_pack_row_cand[pc].req;
      row_valid[pc][SRC_REFRESH] = refresh_pack_cand[pc].valid &&
          (maintenance_mode || (wdqs_mode && is_refresh(refresh_pack_cand[pc].req.cmd)));
      row_valid[pc][SRC_RECFG] = recfg_pack_row_cand[pc].valid && maintenance_mode;
      row_valid[pc][SRC_TRAIN] = train_pack_row_cand[pc].valid && maintenance_mode;
      row_valid[pc][SRC_TXQ] = txq_pack_row_cand[pc].valid && traffic_mode;
      for (int src = 0; src < ROW_SOURCES; src++) begin
        if (is_power(row_req[pc][src].cmd)) row_valid[pc][src] = 1'b0;
      end
      urgent[pc] = row_valid[pc][SRC_REFRESH] && refresh_pack_urgent[pc];

      col_req[pc][COL_TRAIN] = train_pack_col_cand[pc].req;
      col_req[pc][COL_TXQ0] = txq_pack_col_cand[pc][0].req;
      col_req[pc][COL_TXQ1] = txq_pack_col_cand[pc][1].req;
      col_valid[pc][COL_TRAIN] = train_pack_col_cand[pc].valid && maintenance_mode;
      col_valid[pc][COL_TXQ0] = txq_pack_col_cand[pc][0].valid && traffic_mode;
      col_valid[pc][COL_TXQ1] = txq_pack_col_cand[pc][1].valid && traffic_mode;
      for (int src = 0; src < COL_SOURCES; src++) begin
        if (!(col_req[pc][src].cmd inside {COL_RD, COL_WR})) col_valid[pc][src] = 1'b0;
      end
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
  logic [1:0] refresh_busy;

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
        .clk                    (clk),
        .rst_n                  (rst_n),
        .table_sets             (table_sets),
        .table_masks            (table_masks),
        .table_bg_sel           (table_bg_sel),
        .pack_timer_row_query   (row_query[pc]),
        .timer_pack_row_legal   (timer_row_legal[pc]),
        .pack_timer_col_query   (col_query[pc]),
        .timer_pack_col_legal   (timer_col_legal[pc]),
        .pack_timer_row_grant   (grant_row[pc]),
        .pack_timer_row_take    (row_take[pc]),
        .pack_timer_col_grant   (grant_col[pc]),
        .pack_timer_col_take    (col_take[pc]),
        .timer_pack_bank_open   (bank_open[pc]),
        .timer_pack_all_idle    (all_idle[pc]),
        .timer_pack_idle_ready  (idle_ready[pc]),
        .timer_pack_rfc_ready   (rfc_ready[pc]),
        .timer_pack_refresh_busy(refresh_busy[pc]),
        .timer_txq_ready        (pack_txq_ready[pc])
    );
  end

  // Channel and same-PC column limits on row candidates
  // A row command yields to any valid column candidate of its own PC that it
  // could collide with. We test candidates, not column grants, so the row and
  // column placements run side by side.
  half_mask_t [1:0][ROW_SOURCES-1:0] row_legal;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      logic column_active;
      column_active = |col_valid[pc];
      for (int src = 0; src < ROW_SOURCES; src++) begin
        row_cmd_e cmd;
        bank_t bank;
        half_mask_t allowed;
        cmd  = row_req[pc][src].cmd;
        bank = row_req[pc][src].bank;
        for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
          allowed[half] = exit_ready[half] && mod_ready[half] && !(spill && half == 0);
          if (cmd == ROW_ACT) allowed[half] &= rrefd_ready[half+2];
          if (is_refresh(cmd)) begin
            allowed[half] &= rrefd_ready[half];
            // REF and RFM need a CNOP in their CK when the slot is this PC's
            if (owned[pc][half/2] && column_active) allowed[half] = 1'b0;
          end
        end
        // A PRE never shares a cycle with a column command to its bank
        if (cmd == ROW_PREAB && column_active) allowed = '0;
        if (cmd == ROW_PREPB) begin
          for (int q = 0; q < COL_SOURCES; q++) begin
            if (col_valid[pc][q] && col_req[pc][q].bank == bank) allowed = '0;
          end
        end
        row_legal[pc][src] = row_valid[pc][src] ? (timer_row_legal[pc][src] & allowed) : '0;
      end
    end
  end

  // Source priority
  // An urgent refresh holds back every other row source of its PC.
  logic [1:0][ROW_SOURCES-1:0] row_select;
  row_req_t [1:0] select_req;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      row_select[pc] = '0;
      if (urgent[pc]) begin
        row_select[pc][SRC_REFRESH] = 1'b1;
      end else if (|row_legal[pc][SRC_RECFG]) begin
        row_select[pc][SRC_RECFG] = 1'b1;
      end else if (|row_legal[pc][SRC_TRAIN]) begin
        row_select[pc][SRC_TRAIN] = 1'b1;
      end else if (|row_legal[pc][SRC_REFRESH]) begin
        row_select[pc][SRC_REFRESH] = 1'b1;
      end else begin
        row_select[pc][SRC_TXQ] = 1'b1;
      end
      select_req[pc] = '0;
      for (int src = 0; src < ROW_SOURCES; src++) begin
        if (row_select[pc][src]) begin
          select_req[pc] = row_req[pc][src];
        end
      end
    end
  end

  // Row placement
  logic priority_q;
  logic row_priority;
  logic [1:0] place_row_grant;
  half_t [1:0] place_row_half;

  always_comb begin
    row_priority = priority_q;
    if (urgent[0] && !urgent[1]) row_priority = 1'b0;
    if (urgent[1] && !urgent[0]) row_priority = 1'b1;
  end

  row_cmd_e [1:0][ROW_SOURCES-1:0] row_cmd;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      for (int src = 0; src < ROW_SOURCES; src++) row_cmd[pc][src] = row_req[pc][src].cmd;
    end
  end

  chw_row_place u_row_place (
      .pack_place_cmd     (row_cmd),
      .pack_place_legal   (row_legal),
      .pack_place_select  (row_select),
      .pack_place_priority(row_priority),
      .place_pack_grant   (place_row_grant),
      .place_pack_half    (place_row_half)
  );

  // Column placement
  logic [1:0][COL_SOURCES-1:0] place_col_grant;
  col_place_t [1:0][1:0] place_col;
  logic [1:0][1:0][1:0] place_col_source;

  for (genvar pc = 0; pc < 2; pc++) begin : g_col
    slot_mask_t col_legal[COL_SOURCES];
    col_req_t   col_cand [COL_SOURCES];

    always_comb begin
      for (int q = 0; q < COL_SOURCES; q++) begin
        col_cand[q] = col_req[pc][q];
        for (int slot = 0; slot < CK_PER_CYCLE; slot++) begin
          col_legal[q][slot] = timer_col_legal[pc][q][slot] && owned[pc][slot] &&
              exit_ready[2*slot] && mod_ready[2*slot];
        end
      end
    end

    chw_col_place u_col_place (
        .pack_place_cand  (col_cand),
        .pack_place_valid (col_valid[pc]),
        .pack_place_legal (col_legal),
        .pack_place_fit   (table_pair_fit),
        .pack_place_bg_sel(table_bg_sel),
        .place_pack_grant (place_col_grant[pc]),
        .place_pack_col   (place_col[pc]),
        .place_pack_source(place_col_source[pc])
    );
  end

  // MRS, with every bank of both PCs precharged
  logic mrs_valid;
  slot_mask_t mrs_legal;
  logic mrs_take;
  cslot_t mrs_slot;

  assign mrs_valid = recfg_pack_mrs_cand.valid && (recfg_pack_mrs_cand.req.cmd == COL_MRS) &&
      refresh_mode;

  always_comb begin
    for (int slot = 0; slot < CK_PER_CYCLE; slot++) begin
      mrs_legal[slot] = (&all_idle) && idle_ready[0][2*slot] && idle_ready[1][2*slot] &&
          rfc_ready[0][2*slot] && rfc_ready[1][2*slot] && mrd_ready[2*slot] &&
          rdmrs_ready[2*slot] && exit_ready[2*slot] && !(spill && slot == 0);
    end
    mrs_slot = mrs_legal[0] ? 2'd0 : (mrs_legal[1] ? 2'd1 : 2'd2);
  end

  // Power commands
  logic pwr_valid;
  logic pwr_exit;
  logic pwr_entry;
  half_mask_t pwr_legal;
  half_t pwr_half;
  logic pwr_take;
  logic other_valid;

  assign pwr_exit = (pwr_pack_cand.req.cmd == ROW_PDX && power_down) ||
      (pwr_pack_cand.req.cmd == ROW_SRX && self_refresh);
  assign pwr_entry = (pwr_pack_cand.req.cmd inside {ROW_PDE, ROW_SRE}) && maintenance_mode;
  assign pwr_valid = pwr_pack_cand.valid && (cfg_mode != MODE_RESET) && (pwr_exit || pwr_entry);
  assign other_valid = (|row_valid) || (|col_valid) || mrs_valid;

  always_comb begin
    for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
      pwr_legal[half] = (half % 2 == 0) && exit_ready[half] && mod_ready[half] &&
          !(spill && half == 0);
      if (pwr_entry) begin
        pwr_legal[half] &= (&all_idle) && idle_ready[0][half] && idle_ready[1][half] &&
            rfc_ready[0][half] && rfc_ready[1][half];
      end
    end
    pwr_half = '0;
    for (int half = HALVES_PER_CYCLE - 1; half >= 0; half--) begin
      if (pwr_legal[half]) pwr_half = half_t'(half);
    end
  end

  // An exit always goes first; an entry only when no other source has a candidate
  assign pwr_take = table_valid && pwr_valid && (|pwr_legal) &&
      ((pwr_exit || pwr_pack_exit) || !other_valid);
  assign mrs_take = table_valid && mrs_valid && (|mrs_legal) && !pwr_take && !(|urgent);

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

  assign pack_chan_busy = chan_busy || (|refresh_busy);

  // tRFC of an all-bank REF or RFM still running, for the start of a deskew
  // window. A mask bit set at half 0 is set at every later half.
  assign pack_train_rfc_busy[0] = !rfc_ready[0][0];
  assign pack_train_rfc_busy[1] = !rfc_ready[1][0];

  // Encode
  chw_cmd_encode u_encode (
      .clk               (clk),
      .rst_n             (rst_n),
      .pack_encode_grants(broadcast_q),
      .phy_cmd           (phy_cmd)
  );

endmodule
