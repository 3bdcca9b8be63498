// Channel-wide command timers and their expiry masks, ACT spill and power state
module chw_chan_timer
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The bank and PC values of the table are used by chw_bank_timer
    input  timer_sets_t             table_sets,
    input  timer_masks_t            table_masks,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_grant_t   [1:0]      pack_chan_row_grant,
    input  col_place_t   [1:0][1:0] pack_chan_col_grant,
    output ready_mask_t             chan_pack_rrefd_ready,
    output ready_mask_t             chan_pack_mrd_ready,
    output ready_mask_t             chan_pack_mod_ready,
    output ready_mask_t             chan_pack_rdmrs_ready,
    output ready_mask_t             chan_pack_exit_ready,
    output logic                    chan_pack_spill,
    output logic                    chan_pack_power_down,
    output logic                    chan_pack_self_refresh,
    output logic                    chan_pack_busy_next
);

  half_count_t rrefd_q;
  half_count_t mrd_q;
  half_count_t mod_q;
  half_count_t rdmrs_q;
  half_count_t exit_q;
  ready_mask_t rrefd_ready_q;
  ready_mask_t mrd_ready_q;
  ready_mask_t mod_ready_q;
  ready_mask_t rdmrs_ready_q;
  ready_mask_t exit_ready_q;
  logic spill_q;
  logic power_down_q;
  logic self_refresh_q;

  half_count_t rrefd_next;
  half_count_t mrd_next;
  half_count_t mod_next;
  half_count_t rdmrs_next;
  half_count_t exit_next;
  ready_mask_t rrefd_ready_next;
  ready_mask_t mrd_ready_next;
  ready_mask_t mod_ready_next;
  ready_mask_t rdmrs_ready_next;
  ready_mask_t exit_ready_next;
  logic spill_next;
  logic enter_power_down;
  logic enter_self_refresh;
  logic leave_power_down;
  logic leave_self_refresh;

  // Every timer here gates the command that sets it, or is set with the same
  // length by each command, so the latest grant simply overwrites it. The
  // masks of the next cycle are the table's masks of the written value, or
  // the counted-down masks of the present one.
  always_comb begin
    logic [RISE_ENTRIES-1:0] read_at;
    rrefd_next = count_down(rrefd_q);
    mrd_next = count_down(mrd_q);
    mod_next = count_down(mod_q);
    rdmrs_next = count_down(rdmrs_q);
    exit_next = count_down(exit_q);
    rrefd_ready_next = decay_mask(rrefd_q);
    mrd_ready_next = decay_mask(mrd_q);
    mod_ready_next = decay_mask(mod_q);
    rdmrs_ready_next = decay_mask(rdmrs_q);
    exit_ready_next = decay_mask(exit_q);
    spill_next = 1'b0;
    enter_power_down = 1'b0;
    enter_self_refresh = 1'b0;
    leave_power_down = 1'b0;
    leave_self_refresh = 1'b0;
    read_at = '0;

    for (int pc = 0; pc < 2; pc++) begin
      row_grant_t row;
      logic [1:0] rise_index;
      row = pack_chan_row_grant[pc];
      rise_index = row.half[2:1];
      if (row.valid) begin
        if (is_per_bank_refresh(row.req.cmd)) begin
          rrefd_next = table_sets.ref_rrefd[rise_index];
          rrefd_ready_next = table_masks.ref_rrefd[rise_index];
        end
        if (row.req.cmd == ROW_PDX) begin
          exit_next = table_sets.exit_xp[rise_index];
          exit_ready_next = table_masks.exit_xp[rise_index];
        end
        if (row.req.cmd == ROW_SRX) begin
          exit_next = table_sets.exit_xs[rise_index];
          exit_ready_next = table_masks.exit_xs[rise_index];
        end
        if (row.req.cmd == ROW_ACT && row.half == half_t'(HALVES_PER_CYCLE - 2)) spill_next = 1'b1;
        if (row.req.cmd == ROW_PDE) enter_power_down = 1'b1;
        if (row.req.cmd == ROW_SRE) enter_self_refresh = 1'b1;
        if (row.req.cmd == ROW_PDX) leave_power_down = 1'b1;
        if (row.req.cmd == ROW_SRX) leave_self_refresh = 1'b1;
      end

      for (int j = 0; j < 2; j++) begin
        col_place_t col;
        col = pack_chan_col_grant[pc][j];
        if (col.valid && col.req.cmd == COL_RD) read_at[col.slot] = 1'b1;
        if (col.valid && col.req.cmd == COL_MRS) begin
          mrd_next = table_sets.mrs_mrd[col.slot];
          mod_next = table_sets.mrs_mod[col.slot];
          mrd_ready_next = table_masks.mrs_mrd[col.slot];
          mod_ready_next = table_masks.mrs_mod[col.slot];
        end
      end
    end

    // tRDMRS counts from the latest read of the cycle
    for (int slot = 0; slot < RISE_ENTRIES; slot++) begin
      if (read_at[slot]) begin
        rdmrs_next = table_sets.rd_rdmrs[slot];
        rdmrs_ready_next = table_masks.rd_rdmrs[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrefd_q <= '0;
      mrd_q <= '0;
      mod_q <= '0;
      rdmrs_q <= '0;
      exit_q <= '0;
      rrefd_ready_q <= '1;
      mrd_ready_q <= '1;
      mod_ready_q <= '1;
      rdmrs_ready_q <= '1;
      exit_ready_q <= '1;
      spill_q <= 1'b0;
      power_down_q <= 1'b0;
      self_refresh_q <= 1'b0;
    end else begin
      rrefd_q <= rrefd_next;
      mrd_q <= mrd_next;
      mod_q <= mod_next;
      rdmrs_q <= rdmrs_next;
      exit_q <= exit_next;
      rrefd_ready_q <= rrefd_ready_next;
      mrd_ready_q <= mrd_ready_next;
      mod_ready_q <= mod_ready_next;
      rdmrs_ready_q <= rdmrs_ready_next;
      exit_ready_q <= exit_ready_next;
      spill_q <= spill_next;
      if (enter_power_down || leave_power_down) power_down_q <= enter_power_down;
      if (enter_self_refresh || leave_self_refresh) self_refresh_q <= enter_self_refresh;
    end
  end

  assign chan_pack_rrefd_ready = rrefd_ready_q;
  assign chan_pack_mrd_ready = mrd_ready_q;
  assign chan_pack_mod_ready = mod_ready_q;
  assign chan_pack_rdmrs_ready = rdmrs_ready_q;
  assign chan_pack_exit_ready = exit_ready_q;
  assign chan_pack_spill = spill_q;
  assign chan_pack_power_down = power_down_q;
  assign chan_pack_self_refresh = self_refresh_q;
  assign chan_pack_busy_next = (|mod_next) || (|exit_next) || spill_next;

endmodule
