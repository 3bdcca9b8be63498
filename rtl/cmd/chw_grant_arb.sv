// Grant arbitration of one channel for one set of enabled sources
//
// The slot packer runs one copy per channel mode and selects the result by
// the mode at the end, because the mode arrives late and decides which
// sources may take part. Within a copy each PC picks its row candidate by
// source priority from those that the registered timer masks allow, the two
// row commands and the column candidates are placed, and MRS and power
// commands are taken when they may have the cycle to themselves.
module chw_grant_arb
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input  logic                                    pack_arb_traffic,
    input  logic                                    pack_arb_maintenance,
    input  logic                                    pack_arb_wdqs,
    input  logic                                    pack_arb_table_valid,
    input  pair_fit_t                               pack_arb_pair_fit,
    input  logic        [1:0][            1:0]      pack_arb_bg_sel,
    input  slot_mask_t  [1:0]                       pack_arb_owned,
    input  logic                                    pack_arb_priority,
    input  row_req_t    [1:0][ROW_SOURCES-1:0]      pack_arb_row_req,
    input  logic        [1:0][ROW_SOURCES-1:0]      pack_arb_row_offer,
    input  logic        [1:0]                       pack_arb_refresh_urgent,
    input  col_req_t    [1:0][COL_SOURCES-1:0]      pack_arb_col_req,
    input  logic        [1:0][COL_SOURCES-1:0]      pack_arb_col_offer,
    input  half_mask_t                              pack_arb_row_legal     [2][ROW_SOURCES],
    input  slot_mask_t                              pack_arb_col_legal     [2][COL_SOURCES],
    input  ready_mask_t                             pack_arb_rrefd_ready,
    input  ready_mask_t                             pack_arb_mrd_ready,
    input  ready_mask_t                             pack_arb_mod_ready,
    input  ready_mask_t                             pack_arb_rdmrs_ready,
    input  ready_mask_t                             pack_arb_exit_ready,
    input  logic                                    pack_arb_spill,
    input  logic        [1:0]                       pack_arb_all_idle,
    input  half_mask_t                              pack_arb_idle_ready    [2],
    input  ready_mask_t                             pack_arb_rfc_ready     [2],
    input  logic                                    pack_arb_mrs_offer,
    input  logic                                    pack_arb_pwr_offer,
    input  logic                                    pack_arb_pwr_exit,
    input  logic                                    pack_arb_pwr_entry,
    input  logic                                    pack_arb_pwr_exit_flag,
    output logic        [1:0]                       arb_pack_row_grant,
    output logic        [1:0][ROW_SOURCES-1:0]      arb_pack_row_select,
    output row_req_t    [1:0]                       arb_pack_select_req,
    output half_t       [1:0]                       arb_pack_row_half,
    output logic                                    arb_pack_row_priority,
    output logic        [1:0][COL_SOURCES-1:0]      arb_pack_col_grant,
    output col_place_t  [1:0][            1:0]      arb_pack_col,
    output logic        [1:0][            1:0][1:0] arb_pack_col_source,
    output logic                                    arb_pack_mrs_take,
    output logic                                    arb_pack_pwr_take,
    output half_t                                   arb_pack_pwr_half
);

  logic refresh_enable;

  assign refresh_enable = pack_arb_maintenance || pack_arb_wdqs;

  // Candidates per PC
  logic [1:0][ROW_SOURCES-1:0] row_valid;
  logic [1:0][COL_SOURCES-1:0] col_valid;
  logic [1:0] urgent;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      row_valid[pc][SRC_REFRESH] = pack_arb_row_offer[pc][SRC_REFRESH] &&
          (pack_arb_maintenance ||
           (pack_arb_wdqs && is_refresh(pack_arb_row_req[pc][SRC_REFRESH].cmd)));
      row_valid[pc][SRC_RECFG] = pack_arb_row_offer[pc][SRC_RECFG] && pack_arb_maintenance;
      row_valid[pc][SRC_TRAIN] = pack_arb_row_offer[pc][SRC_TRAIN] && pack_arb_maintenance;
      row_valid[pc][SRC_TXQ] = pack_arb_row_offer[pc][SRC_TXQ] && pack_arb_traffic;
      for (int src = 0; src < ROW_SOURCES; src++) begin
        if (is_power(pack_arb_row_req[pc][src].cmd)) row_valid[pc][src] = 1'b0;
      end
      urgent[pc] = row_valid[pc][SRC_REFRESH] && pack_arb_refresh_urgent[pc];

      col_valid[pc][COL_TRAIN] = pack_arb_col_offer[pc][COL_TRAIN] && pack_arb_maintenance;
      col_valid[pc][COL_TXQ0] = pack_arb_col_offer[pc][COL_TXQ0] && pack_arb_traffic;
      col_valid[pc][COL_TXQ1] = pack_arb_col_offer[pc][COL_TXQ1] && pack_arb_traffic;
      for (int src = 0; src < COL_SOURCES; src++) begin
        if (!(pack_arb_col_req[pc][src].cmd inside {COL_RD, COL_WR})) col_valid[pc][src] = 1'b0;
      end
    end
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
        cmd  = pack_arb_row_req[pc][src].cmd;
        bank = pack_arb_row_req[pc][src].bank;
        for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
          allowed[half] = pack_arb_exit_ready[half] && pack_arb_mod_ready[half] &&
              !(pack_arb_spill && half == 0);
          if (cmd == ROW_ACT) allowed[half] &= pack_arb_rrefd_ready[half+2];
          if (is_refresh(cmd)) begin
            allowed[half] &= pack_arb_rrefd_ready[half];
            // REF and RFM need a CNOP in their CK when the slot is this PC's
            if (pack_arb_owned[pc][half/2] && column_active) allowed[half] = 1'b0;
          end
        end
        // A PRE never shares a cycle with a column command to its bank
        if (cmd == ROW_PREAB && column_active) allowed = '0;
        if (cmd == ROW_PREPB) begin
          for (int q = 0; q < COL_SOURCES; q++) begin
            if (col_valid[pc][q] && pack_arb_col_req[pc][q].bank == bank) allowed = '0;
          end
        end
        row_legal[pc][src] = row_valid[pc][src] ? (pack_arb_row_legal[pc][src] & allowed) : '0;
      end
    end
  end

  // Source priority
  // An urgent refresh holds back every other row source of its PC.
  logic [1:0][ROW_SOURCES-1:0] row_select;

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
      arb_pack_select_req[pc] = '0;
      for (int src = 0; src < ROW_SOURCES; src++) begin
        if (row_select[pc][src]) begin
          arb_pack_select_req[pc] = pack_arb_row_req[pc][src];
        end
      end
    end
  end

  assign arb_pack_row_select = row_select;

  // Row placement
  logic row_priority;
  row_cmd_e [1:0][ROW_SOURCES-1:0] row_cmd;

  always_comb begin
    row_priority = pack_arb_priority;
    if (urgent[0] && !urgent[1]) row_priority = 1'b0;
    if (urgent[1] && !urgent[0]) row_priority = 1'b1;
    for (int pc = 0; pc < 2; pc++) begin
      for (int src = 0; src < ROW_SOURCES; src++) row_cmd[pc][src] = pack_arb_row_req[pc][src].cmd;
    end
  end

  assign arb_pack_row_priority = row_priority;

  chw_row_place u_row_place (
      .pack_place_cmd     (row_cmd),
      .pack_place_legal   (row_legal),
      .pack_place_select  (row_select),
      .pack_place_priority(row_priority),
      .place_pack_grant   (arb_pack_row_grant),
      .place_pack_half    (arb_pack_row_half)
  );

  // Column placement
  for (genvar pc = 0; pc < 2; pc++) begin : g_col
    slot_mask_t col_legal[COL_SOURCES];
    col_req_t   col_cand [COL_SOURCES];

    always_comb begin
      for (int q = 0; q < COL_SOURCES; q++) begin
        col_cand[q] = pack_arb_col_req[pc][q];
        for (int slot = 0; slot < CK_PER_CYCLE; slot++) begin
          col_legal[q][slot] = pack_arb_col_legal[pc][q][slot] && pack_arb_owned[pc][slot] &&
              pack_arb_exit_ready[2*slot] && pack_arb_mod_ready[2*slot];
        end
      end
    end

    chw_col_place u_col_place (
        .pack_place_cand  (col_cand),
        .pack_place_valid (col_valid[pc]),
        .pack_place_legal (col_legal),
        .pack_place_fit   (pack_arb_pair_fit),
        .pack_place_bg_sel(pack_arb_bg_sel),
        .place_pack_grant (arb_pack_col_grant[pc]),
        .place_pack_col   (arb_pack_col[pc]),
        .place_pack_source(arb_pack_col_source[pc])
    );
  end

  // MRS, with every bank of both PCs precharged
  logic mrs_valid;
  slot_mask_t mrs_legal;

  assign mrs_valid = pack_arb_mrs_offer && refresh_enable;

  always_comb begin
    for (int slot = 0; slot < CK_PER_CYCLE; slot++) begin
      mrs_legal[slot] = (&pack_arb_all_idle) && pack_arb_idle_ready[0][2*slot] &&
          pack_arb_idle_ready[1][2*slot] && pack_arb_rfc_ready[0][2*slot] &&
          pack_arb_rfc_ready[1][2*slot] && pack_arb_mrd_ready[2*slot] &&
          pack_arb_rdmrs_ready[2*slot] && pack_arb_exit_ready[2*slot] &&
          !(pack_arb_spill && slot == 0);
    end
  end

  // Power commands
  logic pwr_entry;
  logic pwr_valid;
  logic other_valid;
  half_mask_t pwr_legal;

  assign pwr_entry   = pack_arb_pwr_entry && pack_arb_maintenance;
  assign pwr_valid   = pack_arb_pwr_offer && (pack_arb_pwr_exit || pwr_entry);
  assign other_valid = (|row_valid) || (|col_valid) || mrs_valid;

  always_comb begin
    for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
      pwr_legal[half] = (half % 2 == 0) && pack_arb_exit_ready[half] && pack_arb_mod_ready[half] &&
          !(pack_arb_spill && half == 0);
      if (pwr_entry) begin
        pwr_legal[half] &= (&pack_arb_all_idle) && pack_arb_idle_ready[0][half] &&
            pack_arb_idle_ready[1][half] && pack_arb_rfc_ready[0][half] &&
            pack_arb_rfc_ready[1][half];
      end
    end
    arb_pack_pwr_half = '0;
    for (int half = HALVES_PER_CYCLE - 1; half >= 0; half--) begin
      if (pwr_legal[half]) arb_pack_pwr_half = half_t'(half);
    end
  end

  // An exit always goes first; an entry only when no other source has a candidate
  assign arb_pack_pwr_take = pack_arb_table_valid && pwr_valid && (|pwr_legal) &&
      ((pack_arb_pwr_exit || pack_arb_pwr_exit_flag) || !other_valid);
  assign arb_pack_mrs_take = pack_arb_table_valid && mrs_valid && (|mrs_legal) &&
      !arb_pack_pwr_take && !(|urgent);

endmodule
