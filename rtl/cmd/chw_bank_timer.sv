// Bank state and command timers of one pseudo channel
//
// Every timer holds the half, counted from half 0 of the current cycle, at
// which its constraint expires. Each cycle we turn the timers into "expired by
// half k" masks, pick out each candidate's masks by bank, and report the halves
// or column slots at which it is legal. Grants write values that the timer
// table summed ahead. Where a timer gates the command that sets it, the old
// value has expired by the grant, so the new value is written without a compare
// and the grant path holds at most one compare.
module chw_bank_timer
  import chw_pkg::*;
  import chw_cmd_pkg::*;
#(
    parameter int SID_BITS = 2,
    localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS,
    localparam int SIDS = 1 << SID_BITS,
    // SID-indexed state is padded to what a SID index can name
    localparam int SID_ENTRIES = (SID_BITS > 0) ? SIDS : 2,
    localparam int SID_INDEX_BITS = (SID_BITS > 0) ? SID_BITS : 1,
    localparam int BANK_INDEX_BITS = BA_BITS + SID_BITS
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The channel-wide values of the table are used by chw_chan_timer
    input  timer_sets_t                                     table_sets,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [            1:0][            1:0] table_bg_sel,
    input  row_req_t                                        pack_timer_row_query   [ROW_SOURCES],
    output half_mask_t                                      timer_pack_row_legal   [ROW_SOURCES],
    input  col_req_t                                        pack_timer_col_query   [COL_SOURCES],
    output slot_mask_t                                      timer_pack_col_legal   [COL_SOURCES],
    input  row_grant_t                                      pack_timer_row_grant,
    input  logic         [ROW_SOURCES-1:0]                  pack_timer_row_take,
    input  col_place_t   [            1:0]                  pack_timer_col_grant,
    input  logic         [            1:0][COL_SOURCES-1:0] pack_timer_col_take,
    output logic         [  MAX_BANKS-1:0]                  timer_pack_bank_open,
    output logic                                            timer_pack_all_idle,
    output ready_mask_t                                     timer_pack_idle_ready,
    output ready_mask_t                                     timer_pack_rfc_ready,
    output logic                                            timer_pack_refresh_busy,
    output timer_ready_t                                    timer_txq_ready
);

  typedef struct packed {
    ready_mask_t act;
    ready_mask_t pre;
    ready_mask_t rd;
    ready_mask_t wr;
    ready_mask_t close;
  } bank_ready_t;

  typedef logic [BANK_INDEX_BITS-1:0] local_bank_t;

  // Timer state
  logic [NUM_BANKS-1:0] open_q;
  logic [NUM_BANKS-1:0] auto_pre_q;
  bank_timers_t [NUM_BANKS-1:0] bank_q;
  half_count_t [BANK_GROUPS-1:0] group_rd_q;
  half_count_t [BANK_GROUPS-1:0] group_wr_q;
  half_count_t [SIDS-1:0] sid_rd_q;
  half_count_t rrd_q;
  half_count_t [FAW_ACTS-1:0] faw_q;
  half_count_t rfc_q;
  half_count_t refpb_q;
  half_count_t round_q;
  half_count_t pc_rd_q;
  half_count_t pc_wr_q;
  logic [SID_ENTRIES-1:0][BANKS_PER_SID-1:0] round_done_q;

  function automatic half_count_t count_down(half_count_t value);
    return (value > half_count_t'(HALVES_PER_CYCLE)) ? value - half_count_t'(HALVES_PER_CYCLE) : '0;
  endfunction

  // Bit k is set when the timer has expired by half k of this cycle
  function automatic ready_mask_t ready_by(half_count_t value);
    ready_mask_t mask;
    logic high_zero;
    high_zero = (value[HALF_COUNT_BITS-1:HALF_INDEX_BITS] == '0);
    for (int k = 0; k < HALF_LIMIT; k++) begin
      mask[k] = high_zero && (value[HALF_INDEX_BITS-1:0] <= HALF_INDEX_BITS'(k));
    end
    return mask;
  endfunction

  function automatic half_count_t max2(half_count_t a, half_count_t b);
    return (a > b) ? a : b;
  endfunction

  // The SID bits this build lacks are zero in every request
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic local_bank_t local_bank(bank_t bank);
    return bank[BANK_INDEX_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SID_INDEX_BITS-1:0] sid_index(local_bank_t bank);
    return (SID_BITS > 0) ? SID_INDEX_BITS'(bank >> BA_BITS) : '0;
  endfunction

  // Expiry masks
  bank_ready_t [NUM_BANKS-1:0] bank_ready;
  ready_mask_t [BANK_GROUPS-1:0] group_rd_ready;
  ready_mask_t [BANK_GROUPS-1:0] group_wr_ready;
  ready_mask_t [SIDS-1:0] sid_rd_ready;
  ready_mask_t rrd_ready;
  ready_mask_t act_ready;
  ready_mask_t rfc_ready;
  ready_mask_t round_ready;
  ready_mask_t preab_ready;
  ready_mask_t idle_ready;
  ready_mask_t pc_rd_ready;
  ready_mask_t pc_wr_ready;

  // A bank closed by auto-precharge reopens no earlier than ACT + RAS + tRP.
  // PREab waits for the tRAS, tRTP and tWR of every bank, also of one whose
  // auto-precharge has not started yet, because that bank is still open.
  always_comb begin
    preab_ready = '1;
    idle_ready  = '1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_ready[b].act = ready_by(bank_q[b].act);
      bank_ready[b].pre = ready_by(bank_q[b].pre);
      bank_ready[b].rd = ready_by(bank_q[b].rd);
      bank_ready[b].wr = ready_by(bank_q[b].wr);
      bank_ready[b].close = auto_pre_q[b] ? ready_by(bank_q[b].ap_close) : '1;
      preab_ready &= bank_ready[b].pre;
      idle_ready &= bank_ready[b].act & bank_ready[b].close;
    end
    for (int g = 0; g < BANK_GROUPS; g++) begin
      group_rd_ready[g] = ready_by(group_rd_q[g]);
      group_wr_ready[g] = ready_by(group_wr_q[g]);
    end
    for (int s = 0; s < SIDS; s++) sid_rd_ready[s] = ready_by(sid_rd_q[s]);
    rrd_ready   = ready_by(rrd_q);
    act_ready   = rrd_ready & ready_by(faw_q[FAW_ACTS-1]);
    rfc_ready   = ready_by(rfc_q);
    round_ready = ready_by(round_q);
    pc_rd_ready = ready_by(pc_rd_q);
    pc_wr_ready = ready_by(pc_wr_q);
  end

  // Row queries
  always_comb begin
    for (int q = 0; q < ROW_SOURCES; q++) begin
      local_bank_t bank;
      logic bank_open;
      logic refreshed;
      ready_mask_t reopen_by;
      ready_mask_t pre_by;
      half_mask_t legal;
      bank = local_bank(pack_timer_row_query[q].bank);
      bank_open = open_q[bank];
      reopen_by = bank_ready[bank].act & bank_ready[bank].close;
      pre_by = bank_ready[bank].pre;
      refreshed = round_done_q[sid_index(bank)][bank[BA_BITS-1:0]];
      legal = '0;
      for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
        logic rising;
        rising = (half % 2 == 0);
        unique case (pack_timer_row_query[q].cmd)
          ROW_ACT:
          legal[half] = rising && !bank_open && reopen_by[half+2] && act_ready[half+2] &&
              rfc_ready[half+2];
          ROW_PREPB: legal[half] = pre_by[half];
          ROW_PREAB: legal[half] = preab_ready[half];
          ROW_REFPB:
          legal[half] = rising && !bank_open && !refreshed && reopen_by[half] &&
              rrd_ready[half] && rfc_ready[half] && round_ready[half];
          ROW_RFMPB:
          legal[half] = rising && !bank_open && reopen_by[half] && rrd_ready[half] &&
              rfc_ready[half] && round_ready[half];
          ROW_REFAB: legal[half] = rising && !(|open_q) && idle_ready[half] && rfc_ready[half];
          ROW_RFMAB:
          legal[half] = rising && !(|open_q) && idle_ready[half] && rfc_ready[half] &&
              round_ready[half];
          default: legal[half] = 1'b0;
        endcase
      end
      timer_pack_row_legal[q] = legal;
    end
  end

  // Column queries
  always_comb begin
    for (int q = 0; q < COL_SOURCES; q++) begin
      local_bank_t bank;
      logic [1:0] group;
      logic [SID_INDEX_BITS-1:0] sid;
      slot_mask_t legal;
      bank  = local_bank(pack_timer_col_query[q].bank);
      group = bank_group(bank[BA_BITS-1:0], table_bg_sel);
      sid   = sid_index(bank);
      legal = '0;
      for (int slot = 0; slot < CK_PER_CYCLE; slot++) begin
        unique case (pack_timer_col_query[q].cmd)
          COL_RD:
          legal[slot] = open_q[bank] && bank_ready[bank].rd[2*slot] &&
              pc_rd_ready[2*slot] && group_rd_ready[group][2*slot] &&
              sid_rd_ready[sid][2*slot];
          COL_WR:
          legal[slot] = open_q[bank] && bank_ready[bank].wr[2*slot] &&
              pc_wr_ready[2*slot] && group_wr_ready[group][2*slot];
          default: legal[slot] = 1'b0;
        endcase
      end
      timer_pack_col_legal[q] = legal;
    end
  end

  // Row grant values
  row_grant_t row_grant;
  logic [1:0] rise_index;
  logic row_act;
  logic row_refpb;
  logic row_pb_refresh;
  logic row_ab_refresh;
  local_bank_t row_bank;
  half_count_t row_reopen_set;

  assign row_grant = pack_timer_row_grant;
  assign rise_index = row_grant.half[2:1];
  assign row_bank = local_bank(row_grant.req.bank);
  assign row_act = row_grant.valid && (row_grant.req.cmd == ROW_ACT);
  assign row_refpb = row_grant.valid && (row_grant.req.cmd == ROW_REFPB);
  assign row_pb_refresh = row_grant.valid && is_per_bank_refresh(row_grant.req.cmd);
  assign row_ab_refresh = row_grant.valid && (row_grant.req.cmd inside {ROW_REFAB, ROW_RFMAB});

  always_comb begin
    if (row_act) row_reopen_set = table_sets.act_rc[rise_index];
    else if (row_pb_refresh) row_reopen_set = table_sets.ref_rfcpb[rise_index];
    else row_reopen_set = table_sets.pre_rp[row_grant.half];
  end

  // Column grant values
  // Two column grants of one PC are the same kind, so the later slot writes
  // the larger value and wins every timer they share.
  logic [1:0] col_rd;
  logic [1:0] col_wr;
  local_bank_t [1:0] col_bank;
  logic [1:0][1:0] col_group;
  logic [1:0][SID_INDEX_BITS-1:0] col_sid;
  half_count_t [1:0] col_pre_set;
  half_count_t [1:0] col_reopen_set;
  half_count_t [1:0] col_group_rd_set;
  half_count_t [1:0] col_pc_rd_set;
  half_count_t [1:0] col_pc_wr_set;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      col_place_t grant;
      cslot_t slot;
      grant = pack_timer_col_grant[j];
      slot = grant.slot;
      col_rd[j] = grant.valid && (grant.req.cmd == COL_RD);
      col_wr[j] = grant.valid && (grant.req.cmd == COL_WR);
      col_bank[j] = local_bank(grant.req.bank);
      col_group[j] = bank_group(col_bank[j][BA_BITS-1:0], table_bg_sel);
      col_sid[j] = sid_index(col_bank[j]);
      col_pre_set[j] = col_wr[j] ? table_sets.wr_wr[slot] : table_sets.rd_rtp[slot];
      col_reopen_set[j] = col_wr[j] ? table_sets.wr_ap[slot] : table_sets.rd_ap[slot];
      col_group_rd_set[j] = col_wr[j] ? table_sets.wr_wtrl[slot] : table_sets.rd_ccdl[slot];
      col_pc_rd_set[j] = col_wr[j] ? table_sets.wr_wtrs[slot] : table_sets.rd_ccds[slot];
      col_pc_wr_set[j] = col_wr[j] ? table_sets.wr_ccds[slot] : table_sets.rd_rtw[slot];
    end
  end

  // Bank decode of every query, ahead of the grant
  // The grant only selects among these, so no bank compare follows placement.
  logic [ROW_SOURCES-1:0][NUM_BANKS-1:0] row_query_act;
  logic [ROW_SOURCES-1:0][NUM_BANKS-1:0] row_query_reopen;
  logic [ROW_SOURCES-1:0] row_query_preab;
  logic [COL_SOURCES-1:0][NUM_BANKS-1:0] col_query_hit;
  logic [COL_SOURCES-1:0][NUM_BANKS-1:0] col_query_close;

  always_comb begin
    for (int q = 0; q < ROW_SOURCES; q++) begin
      row_cmd_e cmd;
      local_bank_t bank;
      cmd = pack_timer_row_query[q].cmd;
      bank = local_bank(pack_timer_row_query[q].bank);
      row_query_preab[q] = (cmd == ROW_PREAB);
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic match;
        match = (bank == BANK_INDEX_BITS'(b));
        row_query_act[q][b] = match && (cmd == ROW_ACT);
        row_query_reopen[q][b] = match && (cmd inside {ROW_ACT, ROW_PREPB, ROW_REFPB, ROW_RFMPB});
      end
    end
    for (int q = 0; q < COL_SOURCES; q++) begin
      local_bank_t bank;
      logic access;
      bank   = local_bank(pack_timer_col_query[q].bank);
      access = pack_timer_col_query[q].cmd inside {COL_RD, COL_WR};
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic match;
        match = access && (bank == BANK_INDEX_BITS'(b));
        col_query_hit[q][b] = match;
        col_query_close[q][b] = match && pack_timer_col_query[q].auto_pre;
      end
    end
  end

  // Grants per bank
  logic [NUM_BANKS-1:0] bank_act_hit;
  logic [NUM_BANKS-1:0] bank_reopen_hit;
  logic [NUM_BANKS-1:0][1:0] bank_col_hit;
  logic [NUM_BANKS-1:0][1:0] bank_close_hit;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_act_hit[b] = 1'b0;
      bank_reopen_hit[b] = 1'b0;
      for (int q = 0; q < ROW_SOURCES; q++) begin
        bank_act_hit[b] |= pack_timer_row_take[q] && row_query_act[q][b];
        bank_reopen_hit[b] |= pack_timer_row_take[q] &&
            (row_query_reopen[q][b] || row_query_preab[q]);
      end
      for (int j = 0; j < 2; j++) begin
        bank_col_hit[b][j]   = 1'b0;
        bank_close_hit[b][j] = 1'b0;
        for (int q = 0; q < COL_SOURCES; q++) begin
          bank_col_hit[b][j] |= pack_timer_col_take[j][q] && col_query_hit[q][b];
          bank_close_hit[b][j] |= pack_timer_col_take[j][q] && col_query_close[q][b];
        end
      end
    end
  end

  // Bank timers
  // Each bank sees at most one grant that sets its reopen timer: a PRE never
  // shares a cycle with a column command to its bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      auto_pre_q <= '0;
      bank_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic act_hit;
        logic reopen_hit;
        logic [1:0] col_hit;
        logic [1:0] close_hit;
        half_count_t reopen_set;
        half_count_t pre_set;
        bank_timers_t next;
        act_hit = bank_act_hit[b];
        reopen_hit = bank_reopen_hit[b];
        col_hit = bank_col_hit[b];
        close_hit = bank_close_hit[b];
        reopen_set = close_hit[1] ? col_reopen_set[1] :
            (close_hit[0] ? col_reopen_set[0] : row_reopen_set);
        pre_set = col_hit[1] ? col_pre_set[1] :
            (col_hit[0] ? col_pre_set[0] : table_sets.act_ras[rise_index]);

        next.act = count_down(bank_q[b].act);
        next.pre = count_down(bank_q[b].pre);
        next.rd = count_down(bank_q[b].rd);
        next.wr = count_down(bank_q[b].wr);
        next.ap_close = count_down(bank_q[b].ap_close);
        if (reopen_hit || (|close_hit)) next.act = max2(next.act, reopen_set);
        if (act_hit || (|col_hit)) next.pre = max2(next.pre, pre_set);
        if (act_hit) begin
          next.rd = table_sets.act_rcdrd[rise_index];
          next.wr = table_sets.act_rcdwr[rise_index];
          next.ap_close = table_sets.act_ap_ras[rise_index];
        end

        if ((|bank_q[b]) || reopen_hit || (|col_hit)) begin
          bank_q[b] <= next;
        end
        if (act_hit || reopen_hit || (|close_hit)) begin
          open_q[b] <= act_hit;
        end
        if (act_hit || (|close_hit)) begin
          auto_pre_q[b] <= !act_hit;
        end
      end
    end
  end

  // Readiness for the queue
  // Each bit compares this cycle's timer with a fixed horizon and is cleared
  // when a grant of this cycle moves the timer, so no grant value reaches a
  // compare. A bank whose state changes is not ready for one cycle.
  localparam half_count_t ACT_HORIZON = half_count_t'(READY_ACT_HALVES);
  localparam half_count_t PRE_HORIZON = half_count_t'(READY_PRE_HALVES);
  localparam half_count_t COL_HORIZON = half_count_t'(READY_COL_HALVES);
  localparam half_count_t PC_HORIZON = half_count_t'(READY_PC_HALVES);
  localparam half_count_t PC_SET_HORIZON = half_count_t'(READY_PC_HALVES - HALVES_PER_CYCLE);

  timer_ready_t ready_q;
  timer_ready_t ready_d;

  always_comb begin
    logic state_touch;
    ready_d = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      state_touch = bank_act_hit[b] || bank_reopen_hit[b] || (|bank_close_hit[b]);
      ready_d.act[b] = !state_touch && bank_q[b].act <= ACT_HORIZON &&
          (!auto_pre_q[b] || bank_q[b].ap_close <= ACT_HORIZON);
      ready_d.pre[b] = !state_touch && !(|bank_col_hit[b]) && bank_q[b].pre <= PRE_HORIZON;
      ready_d.rd[b] = !state_touch && bank_q[b].rd <= COL_HORIZON;
      ready_d.wr[b] = !state_touch && bank_q[b].wr <= COL_HORIZON;
    end

    // An ACT of this cycle moves the tFAW window by one entry, and an ACT or
    // REFpb of this cycle sets tRRD from the table
    if (row_act) begin
      ready_d.pc_act = faw_q[FAW_ACTS-2] <= PC_HORIZON &&
          table_sets.act_rrd[rise_index] <= PC_SET_HORIZON;
      ready_d.pc_act_next = faw_q[FAW_ACTS-3] <= PC_HORIZON;
    end else if (row_pb_refresh) begin
      ready_d.pc_act = faw_q[FAW_ACTS-1] <= PC_HORIZON &&
          table_sets.ref_rrd[rise_index] <= PC_SET_HORIZON;
      ready_d.pc_act_next = faw_q[FAW_ACTS-2] <= PC_HORIZON;
    end else begin
      ready_d.pc_act = faw_q[FAW_ACTS-1] <= PC_HORIZON && rrd_q <= PC_HORIZON;
      ready_d.pc_act_next = faw_q[FAW_ACTS-2] <= PC_HORIZON;
    end
    ready_d.pc_act = ready_d.pc_act && !row_ab_refresh && rfc_q <= PC_HORIZON;
    ready_d.pc_act_next = ready_d.pc_act_next && ready_d.pc_act;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= '0;
    else ready_q <= ready_d;
  end

  assign timer_txq_ready = ready_q;

  // Timers set by both kinds of column command keep the larger value. The
  // compares of the counted-down value with every value a grant could write
  // are made from flops, so the grant only selects a result.
  typedef logic [1:0][RISE_ENTRIES-1:0] keep_t;  // [write][slot]

  function automatic keep_t keeps_over(half_count_t value, rise_set_t read_set,
                                       rise_set_t write_set);
    keep_t keep;
    for (int slot = 0; slot < RISE_ENTRIES; slot++) begin
      keep[0][slot] = count_down(value) > read_set[slot];
      keep[1][slot] = count_down(value) > write_set[slot];
    end
    return keep;
  endfunction

  function automatic half_count_t column_update(half_count_t value, keep_t keep, logic write,
                                                cslot_t slot, half_count_t set);
    return keep[write][slot] ? count_down(value) : set;
  endfunction

  keep_t [BANK_GROUPS-1:0] group_rd_keep;
  keep_t pc_rd_keep;
  keep_t pc_wr_keep;
  logic last_col;

  always_comb begin
    for (int g = 0; g < BANK_GROUPS; g++) begin
      group_rd_keep[g] = keeps_over(group_rd_q[g], table_sets.rd_ccdl, table_sets.wr_wtrl);
    end
    pc_rd_keep = keeps_over(pc_rd_q, table_sets.rd_ccds, table_sets.wr_wtrs);
    pc_wr_keep = keeps_over(pc_wr_q, table_sets.rd_rtw, table_sets.wr_ccds);
  end

  // Bank group and SID timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rd_q <= '0;
      group_wr_q <= '0;
      sid_rd_q   <= '0;
    end else begin
      for (int g = 0; g < BANK_GROUPS; g++) begin
        logic [1:0] hit;
        logic [1:0] write_hit;
        for (int j = 0; j < 2; j++) begin
          hit[j] = (col_rd[j] || col_wr[j]) && (col_group[j] == 2'(g));
          write_hit[j] = col_wr[j] && (col_group[j] == 2'(g));
        end
        if ((|group_rd_q[g]) || (|hit)) begin
          if (|hit) begin
            group_rd_q[g] <= column_update(
                group_rd_q[g],
                group_rd_keep[g],
                hit[1] ? col_wr[1] : col_wr[0],
                pack_timer_col_grant[hit[1]].slot,
                col_group_rd_set[hit[1]]
            );
          end else begin
            group_rd_q[g] <= count_down(group_rd_q[g]);
          end
        end
        if ((|group_wr_q[g]) || (|write_hit)) begin
          group_wr_q[g] <= write_hit[1] ? table_sets.wr_ccdl[pack_timer_col_grant[1].slot] :
              (write_hit[0] ? table_sets.wr_ccdl[pack_timer_col_grant[0].slot] :
                 count_down(group_wr_q[g]));
        end
      end
      for (int s = 0; s < SIDS; s++) begin
        logic [1:0] hit;
        for (int j = 0; j < 2; j++) begin
          hit[j] = col_rd[j] && (col_sid[j] != SID_INDEX_BITS'(s));
        end
        if ((|sid_rd_q[s]) || (|hit)) begin
          sid_rd_q[s] <= hit[1] ? table_sets.rd_ccdr[pack_timer_col_grant[1].slot] :
              (hit[0] ? table_sets.rd_ccdr[pack_timer_col_grant[0].slot] :
                 count_down(sid_rd_q[s]));
        end
      end
    end
  end

  // Pseudo-channel timers
  // tRRD, tFAW, tRFCab and the refresh round gate the commands that set them,
  // so a grant writes them directly. The read and write timers are set by both
  // kinds of column command and keep the larger value.
  logic [1:0] col_any;

  assign col_any  = col_rd | col_wr;
  assign last_col = col_any[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrd_q   <= '0;
      faw_q   <= '0;
      rfc_q   <= '0;
      refpb_q <= '0;
      pc_rd_q <= '0;
      pc_wr_q <= '0;
    end else begin
      if (row_act) rrd_q <= table_sets.act_rrd[rise_index];
      else if (row_pb_refresh) rrd_q <= table_sets.ref_rrd[rise_index];
      else rrd_q <= count_down(rrd_q);

      if (row_act) begin
        faw_q[0] <= table_sets.act_faw[rise_index];
        for (int i = 1; i < FAW_ACTS; i++) faw_q[i] <= count_down(faw_q[i-1]);
      end else begin
        for (int i = 0; i < FAW_ACTS; i++) faw_q[i] <= count_down(faw_q[i]);
      end

      rfc_q   <= row_ab_refresh ? table_sets.ref_rfcab[rise_index] : count_down(rfc_q);
      refpb_q <= row_pb_refresh ? table_sets.ref_rfcpb[rise_index] : count_down(refpb_q);

      if (|col_any) begin
        pc_rd_q <= column_update(
            pc_rd_q,
            pc_rd_keep,
            col_wr[last_col],
            pack_timer_col_grant[last_col].slot,
            col_pc_rd_set[last_col]
        );
        pc_wr_q <= column_update(
            pc_wr_q,
            pc_wr_keep,
            col_wr[last_col],
            pack_timer_col_grant[last_col].slot,
            col_pc_wr_set[last_col]
        );
      end else begin
        pc_rd_q <= count_down(pc_rd_q);
        pc_wr_q <= count_down(pc_wr_q);
      end
    end
  end

  // REFpb rounds
  // The REFpb that completes a SID round clears the round and holds every
  // REFpb and RFM of this PC for tRFCpb; a REFab starts every round afresh.
  logic round_complete;
  logic [SID_INDEX_BITS-1:0] row_sid;

  assign row_sid = sid_index(row_bank);

  always_comb begin
    logic [BANKS_PER_SID-1:0] done;
    done = round_done_q[row_sid];
    done[row_bank[BA_BITS-1:0]] = 1'b1;
    round_complete = row_refpb && (&done);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_done_q <= '0;
      round_q <= '0;
    end else begin
      round_q <= round_complete ? table_sets.ref_rfcpb[rise_index] : count_down(round_q);
      if (row_grant.valid && (row_grant.req.cmd == ROW_REFAB)) begin
        round_done_q <= '0;
      end else if (round_complete) begin
        round_done_q[row_sid] <= '0;
      end else if (row_refpb) begin
        round_done_q[row_sid][row_bank[BA_BITS-1:0]] <= 1'b1;
      end
    end
  end

  // Status
  always_comb begin
    timer_pack_bank_open = '0;
    timer_pack_bank_open[NUM_BANKS-1:0] = open_q;
  end

  assign timer_pack_all_idle = !(|open_q);
  assign timer_pack_idle_ready = idle_ready;
  assign timer_pack_rfc_ready = rfc_ready;
  assign timer_pack_refresh_busy = (|rfc_q) || (|refpb_q);

endmodule
