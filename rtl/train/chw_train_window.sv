// Deskew windows of one PC. A window holds the PC's queue, waits until its
// issue window is empty, closes bank 0 if the queue left it open, opens the
// training row, writes patterns A and B to columns 0 and 1, reads both back
// and closes the row before the hold is released. The sweep's codes reach
// the PHY only once the queue and the PC's data paths are idle, so the last
// host burst has left the pins. We stop issuing
// as soon as the close-out would no longer fit into DESKEW_LENGTH, so an
// aborted window still ends in time.
module chw_train_window
  import chw_pkg::*;
  import chw_train_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic    [11:0] length,
    input logic    [15:0] gap,
    input row_t           train_row,
    // Only the latencies and the close-out timings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_t        cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sweep steps
    input  logic        start_allowed,
    input  logic        step_req,
    output logic        step_done,
    output logic        step_aborted,
    output group_mask_t step_pass,

    // Queue hold
    output logic txq_hold,
    input  logic txq_idle,
    input  logic txq_bank_wait,

    // Command path
    output row_cand_t row_cand,
    input  logic      row_grant,
    output col_cand_t col_cand,
    input  logic      col_grant,
    input  logic      bank_open,
    input  logic      act_block,

    // Compare results
    input logic        result_valid,
    input group_mask_t result_fail,

    // Window state
    output logic codes_apply,
    output logic window_open,
    output logic window_wanted,
    output logic [1:0] reads_issued,
    output logic [1:0] reads_returned
);

  localparam int COL_STEPS = 4;

  typedef logic [ELAPSED_BITS-1:0] ck_t;

  // Close-out budget and length in CK, in two registered stages from the
  // settings. The length is kept from the start of a window to its release,
  // so a DESKEW_LENGTH write governs the next window only.
  ck_t read_close_q;
  ck_t write_close_q;
  ck_t ras_close_q;
  ck_t reserve_d;
  ck_t reserve_q;
  ck_t length_ck_q;
  logic length_enable;

  always_comb begin
    reserve_d = read_close_q;
    if (write_close_q > reserve_d) reserve_d = write_close_q;
    if (ras_close_q > reserve_d) reserve_d = ras_close_q;
    reserve_d = reserve_d + ck_t'(CLOSE_MARGIN_CK);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_close_q  <= '0;
      write_close_q <= '0;
      ras_close_q   <= '0;
      reserve_q     <= '0;
      length_ck_q   <= '0;
    end else begin
      read_close_q <= ck_t'(cfg_timing.rl) + ck_t'(READ_RETURN_CK);
      write_close_q <= ck_t'(cfg_timing.wl) + ((ck_t'(cfg_timing.wr_h) + ck_t'(1)) >> 1)
          + ck_t'(WRITE_RETURN_CK);
      ras_close_q <= ((ck_t'(cfg_timing.ras_h) + ck_t'(1)) >> 1) + ck_t'(WRITE_RETURN_CK);
      reserve_q <= reserve_d;
      if (length_enable) length_ck_q <= ck_t'(length) + (ck_t'(length) << 1);
    end
  end

  // State
  window_state_e state_q;
  window_state_e state_next;
  logic [SETTLE_BITS-1:0] settle_q;
  ck_t elapsed_q;
  logic [15:0] gap_left_q;
  logic released_q;
  logic hold_q;
  logic apply_q;
  logic pre_needed_q;
  logic pre_done_q;
  logic act_done_q;
  logic [2:0] col_step_q;
  logic [1:0] issued_q;
  logic [1:0] returned_q;
  group_mask_t fail_q;
  logic aborted_q;
  row_cand_t row_cand_q;
  row_cand_t row_offer_q;
  col_cand_t col_cand_q;

  // Grants of this cycle
  logic pre_granted;
  logic act_granted;
  logic close_granted;
  logic read_granted;
  logic last_granted;
  logic [2:0] col_step_next;
  logic [1:0] issued_next;
  logic [1:0] returned_next;

  assign pre_granted   = row_grant && (state_q == WIN_OPEN) && !pre_done_q && pre_needed_q;
  assign act_granted   = row_grant && (state_q == WIN_OPEN) && !pre_granted;
  assign close_granted = row_grant && (state_q == WIN_CLOSE);
  assign read_granted  = col_grant && col_cand_q.req.cmd == COL_RD;
  assign col_step_next = col_step_q + 3'(col_grant);
  assign issued_next   = issued_q + 2'(read_granted);
  assign returned_next = returned_q + 2'(result_valid);
  assign last_granted  = col_grant && (col_step_q == 3'(COL_STEPS - 1));

  // Deadline: stop issuing once the close-out no longer fits. It is decided
  // a cycle ahead from the next elapsed time to keep the adder off the state
  // path.
  logic deadline_q;
  logic abort_now;
  logic gap_done;
  logic start;

  assign abort_now = deadline_q && !aborted_q && !last_granted &&
      ((state_q == WIN_HOLD) || ((state_q == WIN_OPEN) && (col_step_q != 3'(COL_STEPS))));
  assign gap_done = (gap_left_q == '0);
  // A window starts only once every request to bank 0 that was queued under
  // the last hold has been picked, because it closes any row the queue opens
  // there. Otherwise a short DESKEW_GAP shuts bank 0 out for a whole sweep.
  assign start = (state_q == WIN_IDLE) && !released_q && step_req && gap_done && start_allowed &&
      !txq_bank_wait;
  assign length_enable = (state_q == WIN_IDLE) && !start;

  // Next state
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      WIN_IDLE:  if (start) state_next = WIN_HOLD;
      WIN_HOLD: begin
        if (abort_now) state_next = WIN_CLOSE;
        else if (settle_q == '0 && txq_idle) state_next = WIN_OPEN;
      end
      WIN_OPEN: begin
        if (abort_now || last_granted) state_next = WIN_READS;
      end
      WIN_READS: if (returned_next == issued_q) state_next = WIN_CLOSE;
      WIN_CLOSE: begin
        if (!act_done_q || close_granted) state_next = WIN_IDLE;
      end
      default:   state_next = WIN_IDLE;
    endcase
  end

  // Candidates for the next cycle. Both outcomes of this cycle's grants are
  // worked out from registered state first, and the grants only pick one.
  // Every candidate is withdrawn at its grant and once the window aborts.
  logic pre_done_next;
  logic act_done_next;
  logic abort_pending;
  logic open_stays;
  logic open_first;
  logic close_first;
  logic [2:0] col_step_after;
  row_cand_t row_first;
  row_cand_t row_hold;
  row_cand_t row_after_grant;
  row_cand_t row_cand_next;
  col_cand_t col_first;
  col_cand_t col_hold;
  col_cand_t col_after_grant;
  col_cand_t col_after_act;
  col_cand_t col_cand_next;

  assign pre_done_next = pre_done_q || pre_granted;
  assign act_done_next = act_done_q || act_granted;
  assign abort_pending = deadline_q && !aborted_q;
  assign open_stays = (state_q == WIN_OPEN) && !abort_pending;
  assign open_first = (state_q == WIN_HOLD) && !abort_pending && (settle_q == '0) && txq_idle;
  assign close_first = (state_q == WIN_READS) && (returned_next == issued_q) && act_done_q;
  assign col_step_after = col_step_q + 3'd1;

  function automatic col_cand_t column_step(input logic [1:0] col_step);
    column_step = '0;
    column_step.valid = 1'b1;
    column_step.req.cmd = col_step[1] ? COL_RD : COL_WR;
    column_step.req.bank = '0;
    column_step.req.col = col_t'(col_step[0]);
    column_step.tag.dest = TAG_TRAIN;
    column_step.tag.index = qidx_t'(col_step[0]);
    column_step.tag.half = col_step[0];
  endfunction

  // Row: PREpb if bank 0 is open, then ACT, and PREpb at the close
  always_comb begin
    row_first = '0;
    row_first.valid = 1'b1;
    row_first.req.cmd = bank_open ? ROW_PREPB : ROW_ACT;
    row_first.req.row = bank_open ? '0 : train_row;

    row_hold = '0;
    row_after_grant = '0;
    unique case (state_q)
      WIN_HOLD:  if (open_first) row_hold = row_first;
      WIN_OPEN: begin
        if (open_stays) begin
          row_hold = row_cand_q;
          if (row_cand_q.req.cmd == ROW_PREPB) begin
            row_after_grant.valid   = 1'b1;
            row_after_grant.req.cmd = ROW_ACT;
            row_after_grant.req.row = train_row;
          end
        end
      end
      WIN_READS: begin
        if (close_first) begin
          row_hold.valid   = 1'b1;
          row_hold.req.cmd = ROW_PREPB;
        end
      end
      WIN_CLOSE: row_hold = row_cand_q;
      default:   ;
    endcase
  end

  assign row_cand_next = row_grant ? row_after_grant : row_hold;

  // Column: WR of both patterns, then RD of both, from the cycle after the ACT
  always_comb begin
    col_first = column_step(2'd0);
    col_hold = '0;
    col_after_grant = '0;
    col_after_act = '0;
    if (open_stays) begin
      col_hold = col_cand_q;
      col_after_act = col_first;
      if (col_step_after != 3'(COL_STEPS)) col_after_grant = column_step(col_step_after[1:0]);
    end
  end

  always_comb begin
    if (col_grant) col_cand_next = col_after_grant;
    else if (act_granted) col_cand_next = col_after_act;
    else col_cand_next = col_hold;
  end

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WIN_IDLE;
      settle_q <= '0;
      elapsed_q <= '0;
      gap_left_q <= '0;
      released_q <= 1'b0;
      hold_q <= 1'b0;
      apply_q <= 1'b0;
      pre_needed_q <= 1'b0;
      pre_done_q <= 1'b0;
      act_done_q <= 1'b0;
      col_step_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      fail_q <= '0;
      aborted_q <= 1'b0;
      row_cand_q <= '0;
      row_offer_q <= '0;
      col_cand_q <= '0;
      deadline_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (start) deadline_q <= reserve_q >= length_ck_q;
      else deadline_q <= (elapsed_q + ck_t'(CK_PER_CYCLE) + reserve_q) >= length_ck_q;
      row_cand_q  <= row_cand_next;
      row_offer_q <= (row_cand_next.req.cmd == ROW_ACT && act_block) ? '0 : row_cand_next;
      col_cand_q  <= col_cand_next;
      released_q  <= (state_q != WIN_IDLE) && (state_next == WIN_IDLE);

      // Window start
      if (start) begin
        hold_q <= 1'b1;
        settle_q <= SETTLE_BITS'(QUIESCE_SETTLE_CYCLES);
        elapsed_q <= '0;
        pre_needed_q <= 1'b0;
        pre_done_q <= 1'b0;
        act_done_q <= 1'b0;
        col_step_q <= '0;
        issued_q <= '0;
        returned_q <= '0;
        fail_q <= '0;
        aborted_q <= 1'b0;
      end else if (state_q != WIN_IDLE) begin
        if (settle_q != '0) settle_q <= settle_q - 1'b1;
        if (elapsed_q <= ~ck_t'(0) - ck_t'(CK_PER_CYCLE)) begin
          elapsed_q <= elapsed_q + ck_t'(CK_PER_CYCLE);
        end
        pre_done_q <= pre_done_next;
        act_done_q <= act_done_next;
        col_step_q <= col_step_next;
        issued_q   <= issued_next;
        returned_q <= returned_next;
        if (result_valid) fail_q <= fail_q | result_fail;
        if (abort_now) aborted_q <= 1'b1;
      end

      // Bank state and codes from the moment the queue and data paths are idle
      if (state_q == WIN_HOLD && state_next == WIN_OPEN) begin
        pre_needed_q <= bank_open;
        apply_q <= 1'b1;
      end

      // Release. The gap after a window is the DESKEW_GAP of its last cycle.
      if (state_q != WIN_IDLE && state_next == WIN_IDLE) begin
        hold_q <= 1'b0;
        apply_q <= 1'b0;
        gap_left_q <= gap;
      end else if (gap_left_q != '0) begin
        gap_left_q <= gap_left_q - 1'b1;
      end
    end
  end

  // Step report in the cycle after the release, to keep the grants off the
  // sweep's arithmetic
  assign step_done = released_q;
  assign step_aborted = aborted_q;
  assign step_pass = ~fail_q;

  assign txq_hold = hold_q;
  // An ACT waits while refresh blocks or holds bank 0 (RAAMMT or urgent work).
  // The offer is registered with the block of the cycle before, as the
  // queue's row candidate is, so the slot packer reads a register.
  assign row_cand = row_offer_q;
  assign col_cand = col_cand_q;
  assign codes_apply = apply_q;
  assign window_open = (state_q != WIN_IDLE);
  assign window_wanted = (state_q == WIN_IDLE) && step_req && gap_done;
  assign reads_issued = issued_q;
  assign reads_returned = returned_q;

endmodule
