// Unit testbench of chw_txq
//
// The testbench stands in for the AXI port, the command packer and the DRAM.
// Every byte carries a version (the index of the write that produced it, 0 for
// the initial content), so the write buffer, the RMW fills and the memory can
// be followed without data. The grant model grants candidates with random
// delay, keeps its own open rows and rejects any command a bank cannot take.
// At the end every read is checked against the writes inserted before and
// after it and against the reads of its line before it, and the memory against
// the last write of every byte.
module chw_txq_tb #(
    parameter int QUEUE_DEPTH = 64,
    parameter int SID_BITS    = 2
);

  import chw_pkg::*;

  localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int UNKNOWN = -1;

  // Grant model timing in cycles
  localparam int MODEL_RCD = 3;
  localparam int MODEL_RP = 4;
  localparam int MODEL_RAS = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  sched_cfg_t cfg_sched;
  timing_t cfg_timing;
  logic rd_valid;
  logic rd_ready;
  dram_line_t rd_line;
  qidx_t rd_rob_row;
  logic wr_valid;
  logic wr_ready;
  dram_line_t wr_line;
  logic [AXI_STRB_BITS-1:0] wr_strb;
  logic resp_valid;
  qidx_t resp_row;
  logic resp_merged;
  logic resp_settled;
  logic settle_valid;
  qidx_t settle_row;
  logic settle_error;
  logic fill_valid;
  qidx_t fill_row;
  logic fill_half;
  logic fill_uncorrectable;
  logic stage_valid;
  win_t stage_slot;
  qidx_t stage_row;
  col_cand_t [1:0] col_cand;
  row_cand_t row_cand;
  logic [1:0] col_grant;
  logic row_grant;
  pc_grants_t pc_grants;
  logic [MAX_BANKS-1:0] bank_hold;
  logic [MAX_BANKS-1:0] act_block;
  logic [MAX_BANKS-1:0] bank_demand;
  logic quiesce;
  logic idle;
  timer_ready_t timer_ready;

  chw_txq #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SID_BITS   (SID_BITS)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg_sched                 (cfg_sched),
      .cfg_timing                (cfg_timing),
      .axi_txq_rd_valid          (rd_valid),
      .txq_axi_rd_ready          (rd_ready),
      .axi_txq_rd_line           (rd_line),
      .axi_txq_rd_rob_row        (rd_rob_row),
      .axi_txq_wr_valid          (wr_valid),
      .txq_axi_wr_ready          (wr_ready),
      .axi_txq_wr_line           (wr_line),
      .axi_txq_wr_strb           (wr_strb),
      .txq_axi_wr_resp_valid     (resp_valid),
      .txq_axi_wr_resp_row       (resp_row),
      .txq_axi_wr_resp_merged    (resp_merged),
      .txq_axi_wr_resp_settled   (resp_settled),
      .txq_axi_settle_valid      (settle_valid),
      .txq_axi_settle_row        (settle_row),
      .txq_axi_settle_error      (settle_error),
      .rdp_txq_fill_valid        (fill_valid),
      .rdp_txq_fill_row          (fill_row),
      .rdp_txq_fill_half         (fill_half),
      .rdp_txq_fill_uncorrectable(fill_uncorrectable),
      .txq_wdp_stage_valid       (stage_valid),
      .txq_wdp_stage_slot        (stage_slot),
      .txq_wdp_stage_row         (stage_row),
      .txq_pack_col_cand         (col_cand),
      .txq_pack_row_cand         (row_cand),
      .pack_txq_col_grant        (col_grant),
      .pack_txq_row_grant        (row_grant),
      .pack_pc_grants            (pc_grants),
      .pack_txq_ready            (timer_ready),
      .refresh_txq_bank_hold     (bank_hold),
      .refresh_txq_act_block     (act_block),
      .txq_refresh_bank_demand   (bank_demand),
      .recfg_txq_quiesce         (quiesce),
      .txq_recfg_idle            (idle)
  );

  // ---------------------------------------------------------------------------
  // Scenario settings

  string scenario;
  int total_requests;
  int read_percent;
  int write_percent;
  int partial_percent;
  int uncorrectable_percent;
  int col_grant_percent;
  int col_grant_period;
  bit col_grant_serial;
  bit col_grant_alternate;  // two bursts in even cycles, one in odd ones
  int last_col_grant_cycle;
  int row_grant_percent;
  int banks_used;
  int rows_used;
  int cols_used;
  int errors;
  int cycle;
  int first_write;
  int first_read;
  int row_base;

  // ---------------------------------------------------------------------------
  // Model state

  typedef struct {
    dram_line_t line;
    int cycle;
    int rob;
    int version[LINE_BYTES];
    bit got[2];
    bit done;
    int done_cycle;
  } read_rec_t;

  typedef struct {
    dram_line_t line;
    logic [AXI_STRB_BITS-1:0] strb;
    int cycle;
    int group;
  } write_rec_t;

  typedef struct {
    int due;
    int row;
    bit half;
    bit uncorrectable;
    int version[BURST_BYTES];
  } fill_rec_t;

  read_rec_t reads[$];
  write_rec_t writes[$];
  fill_rec_t fills[$];
  int rob_read[QUEUE_DEPTH];
  bit rob_busy[QUEUE_DEPTH];
  int mem[longint];
  bit group_dropped[int];
  int group_count;

  // Write buffer rows, as the port keeps them
  int wbuf[QUEUE_DEPTH][LINE_BYTES];
  bit written[QUEUE_DEPTH][LINE_BYTES];
  bit row_active[QUEUE_DEPTH];
  dram_line_t row_line[QUEUE_DEPTH];
  int row_group[QUEUE_DEPTH];
  bit row_reported_settled[QUEUE_DEPTH];
  bit row_staged[QUEUE_DEPTH];
  int row_stage_cycle[QUEUE_DEPTH];
  bit row_filled[QUEUE_DEPTH][2];
  bit row_issued[QUEUE_DEPTH][2];
  bit row_fail_expected[QUEUE_DEPTH];
  int snapshot[WINDOW_DEPTH][LINE_BYTES];

  // Grant model banks
  bit bank_open[NUM_BANKS];
  int bank_row[NUM_BANKS];
  int bank_act_cycle[NUM_BANKS];
  int bank_close_cycle[NUM_BANKS];
  int hold_since[NUM_BANKS];
  pc_grants_t grants_next;

  // Insert bookkeeping
  int pending_write;
  int requests_sent;
  bit traffic_on;
  bit fixed_line_valid;
  dram_line_t fixed_read_line;
  int same_cycle_cases;
  int pre_granted_cycle[NUM_BANKS];
  int row_pre_count[NUM_BANKS];
  int write_granted_cycle;
  bit directed_read;
  dram_line_t directed_read_line;
  bit directed_write;
  dram_line_t directed_write_line;
  logic [AXI_STRB_BITS-1:0] directed_write_strb;

  function automatic longint mem_key(dram_line_t line, int byte_index);
    return longint'(line) * LINE_BYTES + byte_index;
  endfunction

  function automatic int mem_get(dram_line_t line, int byte_index);
    longint key = mem_key(line, byte_index);
    return mem.exists(key) ? mem[key] : 0;
  endfunction

  function automatic dram_line_t make_line(int bank, int row, int col_pair);
    dram_line_t line;
    line.bank = bank_t'(bank);
    line.row = row_t'(row);
    line.col_pair = col_pair[COL_PAIR_BITS-1:0];
    return line;
  endfunction

  function automatic dram_line_t random_line();
    int bank = $urandom_range(banks_used - 1);
    // Spread the banks over bank groups and SIDs
    bank = (bank * 5) % NUM_BANKS;
    return make_line(bank, row_base + $urandom_range(rows_used - 1), $urandom_range(cols_used - 1));
  endfunction

  function automatic logic [AXI_STRB_BITS-1:0] random_strb();
    int pick = $urandom_range(99);
    logic [AXI_STRB_BITS-1:0] strb;
    if (pick < partial_percent) begin
      strb = {$urandom, $urandom};
      case ($urandom_range(
          3
      ))
        0: strb[63:32] = '0;
        1: strb[31:0] = '0;
        2: strb[63:32] = '1;
        default: ;
      endcase
      if (strb == '0) strb[0] = 1'b1;
    end else if (pick < partial_percent + 2) begin
      strb = '0;
    end else if (pick < partial_percent + 12) begin
      strb = $urandom_range(1) ? {32'hffffffff, 32'h0} : {32'h0, 32'hffffffff};
    end else begin
      strb = '1;
    end
    return strb;
  endfunction

  function automatic bit half_touched(int row, int half);
    for (int b = 0; b < BURST_BYTES; b++) if (written[row][half*BURST_BYTES+b]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit half_full(int row, int half);
    for (int b = 0; b < BURST_BYTES; b++) if (!written[row][half*BURST_BYTES+b]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit row_settled_expected(int row);
    for (int h = 0; h < 2; h++) begin
      if (half_touched(row, h) && !half_full(row, h) && !row_filled[row][h]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A write that would leave a half partly written and unfilled
  function automatic bit merge_unsettles(int row, logic [AXI_STRB_BITS-1:0] strb);
    for (int h = 0; h < 2; h++) begin
      bit any = 1'b0;
      bit all = 1'b1;
      for (int b = 0; b < BURST_BYTES; b++) begin
        bit set = written[row][h*BURST_BYTES+b] || strb[h*BURST_BYTES+b];
        any |= set;
        all &= set;
      end
      if (any && !all && !row_filled[row][h]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Port model: insert results, settle reports, staging and fills

  task automatic take_stage();
    int row;
    if (!stage_valid) return;
    row = int'(stage_row);
    if (!row_active[row]) fail($sformatf("stage of inactive row %0d", row));
    if (row_staged[row]) fail($sformatf("row %0d staged twice", row));
    if (!row_reported_settled[row]) fail($sformatf("row %0d staged before it settled", row));
    row_staged[row] = 1'b1;
    row_stage_cycle[row] = cycle;
    // The write buffer is read now, before this cycle's writes land
    for (int b = 0; b < LINE_BYTES; b++) snapshot[stage_slot][b] = wbuf[row][b];
  endtask

  task automatic take_resp();
    int row;
    write_rec_t w;
    if (pending_write < 0) begin
      if (resp_valid) fail("insert result without an insert");
      return;
    end
    if (!resp_valid) begin
      fail("insert result missing");
      pending_write = -1;
      return;
    end
    row = int'(resp_row);
    w   = writes[pending_write];
    if (resp_merged) begin
      if (!row_active[row] || row_line[row] != w.line)
        fail($sformatf("merge into row %0d of another line", row));
      if (row_staged[row]) fail($sformatf("merge into row %0d after its pick", row));
      if (row_fail_expected[row]) fail($sformatf("merge into failed row %0d", row));
      if (row_reported_settled[row] && merge_unsettles(row, w.strb))
        fail($sformatf("merge leaves settled row %0d partly written", row));
    end else if (w.strb != '0) begin
      int youngest;
      if (row_active[row]) fail($sformatf("new entry in live row %0d", row));
      // A write merges only into the youngest entry of its line; an older
      // entry may still be open while a younger one waits for it
      youngest = -1;
      for (int r = 0; r < QUEUE_DEPTH; r++) begin
        if (row_active[r] && row_line[r] == w.line &&
            (youngest < 0 || row_group[r] > row_group[youngest])) begin
          youngest = r;
        end
      end
      for (int r = 0; r < QUEUE_DEPTH; r++) begin
        if (r == youngest && !row_staged[r] && !row_fail_expected[r] &&
            !(row_reported_settled[r] && merge_unsettles(
                r, w.strb
            ))) begin
          fail($sformatf("write to open row %0d got a new entry", r));
        end
        if (row_active[r] && row_line[r] == w.line && row_staged[r] && row_stage_cycle[r] == cycle) begin
          same_cycle_cases++;
        end
      end
      row_active[row] = 1'b1;
      row_line[row] = w.line;
      row_group[row] = group_count++;
      row_staged[row] = 1'b0;
      row_filled[row] = '{0, 0};
      row_issued[row] = '{0, 0};
      row_fail_expected[row] = 1'b0;
      for (int b = 0; b < LINE_BYTES; b++) begin
        wbuf[row][b] = UNKNOWN;
        written[row][b] = 1'b0;
      end
    end
    if (w.strb != '0 || resp_merged) begin
      writes[pending_write].group = row_group[row];
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (w.strb[b]) begin
          wbuf[row][b] = pending_write + 1;
          written[row][b] = 1'b1;
        end
      end
      if (resp_settled != row_settled_expected(row)) begin
        fail($sformatf(
             "row %0d settled %0b, expected %0b", row, resp_settled, row_settled_expected(row)));
      end
      row_reported_settled[row] = resp_settled;
    end else begin
      writes[pending_write].group = -1;
      if (!resp_settled) fail("empty write not settled");
    end
    pending_write = -1;
  endtask

  task automatic take_settle();
    int row;
    if (!settle_valid) return;
    row = int'(settle_row);
    if (!row_active[row]) fail($sformatf("settle of inactive row %0d", row));
    if (row_reported_settled[row]) fail($sformatf("row %0d settled twice", row));
    if (settle_error != row_fail_expected[row]) begin
      fail($sformatf(
           "row %0d settle error %0b, expected %0b", row, settle_error, row_fail_expected[row]));
    end
    if (settle_error) begin
      group_dropped[row_group[row]] = 1'b1;
      row_active[row] = 1'b0;
    end else begin
      if (!row_settled_expected(row)) fail($sformatf("row %0d reported settled too early", row));
      row_reported_settled[row] = 1'b1;
    end
  endtask

  // The queue registers a fill result before using it, so the model applies
  // a fill one cycle after driving it, before that cycle's inserts
  fill_rec_t last_fill;
  bit last_fill_valid;

  task automatic drive_fill();
    int pick = -1;
    if (last_fill_valid) begin
      apply_fill(last_fill);
      last_fill_valid = 1'b0;
    end
    fill_valid = 1'b0;
    fill_row = '0;
    fill_half = 1'b0;
    fill_uncorrectable = 1'b0;
    for (int i = 0; i < fills.size(); i++) begin
      if (fills[i].due <= cycle && (pick < 0 || fills[i].due < fills[pick].due)) pick = i;
    end
    if (pick < 0) return;
    begin
      fill_rec_t f = fills[pick];
      fills.delete(pick);
      fill_valid = 1'b1;
      fill_row = qidx_t'(f.row);
      fill_half = f.half;
      fill_uncorrectable = f.uncorrectable;
      last_fill = f;
      last_fill_valid = 1'b1;
    end
  endtask

  task automatic apply_fill(fill_rec_t f);
    begin
      if (f.uncorrectable) begin
        if (!half_full(f.row, f.half)) row_fail_expected[f.row] = 1'b1;
      end else begin
        for (int b = 0; b < BURST_BYTES; b++) begin
          int index = f.half * BURST_BYTES + b;
          if (!written[f.row][index]) wbuf[f.row][index] = f.version[b];
        end
        row_filled[f.row][f.half] = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Grant model

  function automatic bit bank_on_row(dram_line_t line);
    return bank_open[line.bank] && bank_row[line.bank] == int'(line.row);
  endfunction

  // With serial grants, at most one column command goes in a cycle and none
  // in the cycle after it, the first candidate first, as the packer places
  // two bursts of one bank group
  //
  // With a grant period, each candidate port is granted only in its own
  // cycle of the period, half a period apart
  function automatic bit col_phase(int port);
    if (col_grant_period == 0) return 1'b1;
    return (cycle % col_grant_period) == port * col_grant_period / 2;
  endfunction

  task automatic check_and_grant();
    logic [1:0] grant = '0;
    logic row_ok;
    pc_grants_t next;
    next = '0;

    // Interlock seen at the outputs
    if (row_cand.valid && row_cand.req.cmd == ROW_PREPB) begin
      for (int k = 0; k < 2; k++) begin
        if (col_cand[k].valid && col_cand[k].req.bank == row_cand.req.bank) begin
          fail($sformatf("PRE and column command offered to bank %0d together", row_cand.req.bank));
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (col_cand[k].valid && col_cand[k].req.auto_pre && col_cand[1-k].valid &&
          col_cand[1-k].req.bank == col_cand[k].req.bank) begin
        fail($sformatf("auto-precharge beside another request to bank %0d", col_cand[k].req.bank));
      end
    end
    if (col_cand[0].valid && col_cand[1].valid && col_cand[0].win_slot == col_cand[1].win_slot) begin
      fail("both candidates from one window slot");
    end

    // Column candidates, in slot order
    for (int k = 0; k < 2; k++) begin
      col_cand_t c = col_cand[k];
      dram_line_t line;
      int half;
      bit legal = 1'b1;
      if (!c.valid) continue;
      half = c.req.col[0];
      if (c.req.cmd == COL_RD && c.tag.dest == TAG_ROB) begin
        int rob = int'(c.tag.index);
        if (!rob_busy[rob]) begin
          fail($sformatf("read of idle ROB row %0d", rob));
          continue;
        end
        line = reads[rob_read[rob]].line;
        if (reads[rob_read[rob]].got[half])
          fail($sformatf("ROB row %0d half %0d offered again", rob, half));
        if (c.tag.half != c.req.col[0]) fail("tag half differs from CA0");
      end else begin
        int row = int'(c.wq_index);
        if (!row_active[row]) begin
          fail($sformatf("column command for inactive row %0d", row));
          continue;
        end
        line = row_line[row];
        if (!half_touched(row, half)) fail($sformatf("row %0d half %0d has no strobes", row, half));
        if (c.req.cmd == COL_WR) begin
          if (!row_staged[row]) fail($sformatf("WR of row %0d before staging", row));
          if (row_issued[row][half])
            fail($sformatf("WR of row %0d half %0d offered again", row, half));
        end else if (c.tag.dest != TAG_RMW || int'(c.tag.index) != row) begin
          fail("RMW read with a wrong tag");
        end
      end
      if (c.req.bank != line.bank || c.req.col[COL_BITS-1:1] != line.col_pair) begin
        fail("column address differs from the request");
      end
      if (!bank_on_row(line)) begin
        fail($sformatf("column command to bank %0d not open on row %0d", line.bank, line.row));
        legal = 1'b0;
      end
      if (col_grant_serial && (grant != '0 || last_col_grant_cycle == cycle - 1)) legal = 1'b0;
      if (col_grant_alternate && cycle % 2 == 1 && grant != '0) legal = 1'b0;
      if (legal && cycle >= bank_act_cycle[line.bank] + MODEL_RCD && col_phase(k) && $urandom_range(
              99
          ) < col_grant_percent) begin
        grant[k] = 1'b1;
        last_col_grant_cycle = cycle;
        next.col[k].valid = 1'b1;
        next.col[k].req = c.req;
        next.col[k].tag = c.tag;
        next.col[k].win_slot = c.win_slot;
        next.col[k].wq_index = c.wq_index;
        next.col[k].last = c.last;
        grant_column(c, line, half);
      end
    end

    // Row candidate
    row_ok = 1'b0;
    if (row_cand.valid) begin
      int bank = int'(row_cand.req.bank);
      if (row_cand.req.cmd == ROW_ACT) begin
        if (bank_open[bank]) fail($sformatf("ACT to open bank %0d", bank));
        if (bank_hold[bank] && cycle - hold_since[bank] > 2)
          fail($sformatf("ACT to held bank %0d", bank));
        row_ok = !bank_open[bank] && cycle >= bank_close_cycle[bank] + MODEL_RP;
      end else if (row_cand.req.cmd == ROW_PREPB) begin
        if (!bank_open[bank]) fail($sformatf("PRE to closed bank %0d", bank));
        row_ok = bank_open[bank] && cycle >= bank_act_cycle[bank] + MODEL_RAS;
      end else begin
        fail("row candidate is neither ACT nor PRE");
      end
      if (row_ok && $urandom_range(99) < row_grant_percent) begin
        row_grant = 1'b1;
        next.row.valid = 1'b1;
        next.row.req = row_cand.req;
        if (row_cand.req.cmd == ROW_ACT) begin
          bank_open[bank] = 1'b1;
          bank_row[bank] = int'(row_cand.req.row);
          bank_act_cycle[bank] = cycle;
        end else begin
          bank_open[bank] = 1'b0;
          bank_close_cycle[bank] = cycle;
          pre_granted_cycle[bank] = cycle;
          row_pre_count[bank]++;
        end
      end
    end
    col_grant   = grant;
    grants_next = next;
  endtask

  task automatic grant_column(col_cand_t c, dram_line_t line, int half);
    if (c.req.cmd == COL_WR) begin
      int row = int'(c.wq_index);
      for (int b = 0; b < BURST_BYTES; b++) begin
        int index = half * BURST_BYTES + b;
        if (snapshot[c.win_slot][index] == UNKNOWN) begin
          fail($sformatf("WR of row %0d carries an unfilled byte %0d", row, index));
        end
        mem[mem_key(line, index)] = snapshot[c.win_slot][index];
      end
      row_issued[row][half] = 1'b1;
      if (c.last) begin
        for (int h = 0; h < 2; h++) begin
          if (half_touched(row, h) && !row_issued[row][h])
            fail($sformatf("row %0d half %0d never written", row, h));
        end
        row_active[row] = 1'b0;
        write_granted_cycle = cycle;
      end
    end else if (c.tag.dest == TAG_RMW) begin
      fill_rec_t f;
      f.due = cycle + $urandom_range(3, 14);
      f.row = int'(c.wq_index);
      f.half = half;
      f.uncorrectable = ($urandom_range(99) < uncorrectable_percent);
      for (int b = 0; b < BURST_BYTES; b++) f.version[b] = mem_get(line, half * BURST_BYTES + b);
      fills.push_back(f);
    end else begin
      int rob = int'(c.tag.index);
      int index = rob_read[rob];
      for (int b = 0; b < BURST_BYTES; b++) begin
        reads[index].version[half*BURST_BYTES+b] = mem_get(line, half * BURST_BYTES + b);
      end
      reads[index].got[half] = 1'b1;
      if (reads[index].got[0] && reads[index].got[1]) begin
        reads[index].done = 1'b1;
        reads[index].done_cycle = cycle;
        rob_busy[rob] = 1'b0;
      end
    end
    if (c.req.auto_pre) begin
      bank_open[line.bank] = 1'b0;
      bank_close_cycle[line.bank] = cycle;
      pre_granted_cycle[line.bank] = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic

  function automatic int free_rob();
    for (int r = 0; r < QUEUE_DEPTH; r++) if (!rob_busy[r]) return r;
    return -1;
  endfunction

  task automatic issue_read(dram_line_t line);
    int rob = free_rob();
    read_rec_t r;
    rd_valid = 1'b0;
    if (rob < 0) return;
    rd_valid = 1'b1;
    rd_line = line;
    rd_rob_row = qidx_t'(rob);
    if (!rd_ready) return;
    r.line  = line;
    r.cycle = cycle;
    r.rob   = rob;
    r.got   = '{0, 0};
    r.done  = 1'b0;
    for (int b = 0; b < LINE_BYTES; b++) r.version[b] = UNKNOWN;
    rob_read[rob] = reads.size();
    rob_busy[rob] = 1'b1;
    reads.push_back(r);
    requests_sent++;
  endtask

  task automatic issue_write(dram_line_t line, logic [AXI_STRB_BITS-1:0] strb);
    write_rec_t w;
    wr_valid = 1'b1;
    wr_line  = line;
    wr_strb  = strb;
    if (!wr_ready) return;
    w.line = line;
    w.strb = strb;
    w.cycle = cycle;
    w.group = -1;
    pending_write = writes.size();
    writes.push_back(w);
    requests_sent++;
  endtask

  function automatic void clear_requests();
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    rd_line = '0;
    rd_rob_row = '0;
    wr_line = '0;
    wr_strb = '0;
  endfunction

  task automatic drive_traffic();
    clear_requests();
    if (directed_read || directed_write) begin
      if (directed_read) issue_read(directed_read_line);
      if (directed_write) issue_write(directed_write_line, directed_write_strb);
      directed_read  = 1'b0;
      directed_write = 1'b0;
      return;
    end
    if (!traffic_on || requests_sent >= total_requests) return;
    if ($urandom_range(99) < read_percent)
      issue_read(fixed_line_valid ? fixed_read_line : random_line());
    if ($urandom_range(99) < write_percent) issue_write(random_line(), random_strb());
  endtask

  // ---------------------------------------------------------------------------
  // Cycle step, at the falling edge so that registered outputs are stable

  bit trace;

  task automatic trace_cycle();
    if (!trace) return;
    if (resp_valid)
      $display(
          "%0d resp row %0d merged %0b settled %0b", cycle, resp_row, resp_merged, resp_settled
      );
    if (stage_valid) $display("%0d stage row %0d slot %0d", cycle, stage_row, stage_slot);
    if (settle_valid) $display("%0d settle row %0d error %0b", cycle, settle_row, settle_error);
    if (wr_valid && wr_ready) $display("%0d write insert line %h strb %h", cycle, wr_line, wr_strb);
    if (rd_valid && rd_ready)
      $display("%0d read insert line %h rob %0d", cycle, rd_line, rd_rob_row);
    for (int k = 0; k < 2; k++) begin
      if (col_cand[k].valid)
        $display(
            "%0d cand%0d %s bank %0d col %0d ap %0b last %0b wq %0d tag %0d grant %0b",
            cycle,
            k,
            col_cand[k].req.cmd.name(),
            col_cand[k].req.bank,
            col_cand[k].req.col,
            col_cand[k].req.auto_pre,
            col_cand[k].last,
            col_cand[k].wq_index,
            col_cand[k].tag.index,
            col_grant[k]
        );
    end
    if (row_cand.valid)
      $display(
          "%0d row %s bank %0d row %0d grant %0b",
          cycle,
          row_cand.req.cmd.name(),
          row_cand.req.bank,
          row_cand.req.row,
          row_grant
      );
    $display("%0d wq valid %h rq count %0d wq count %0d mode %0b rd_ready %0b", cycle,
             dut.u_wrq.valid_q, dut.u_rdq.count, dut.u_wrq.count, dut.write_mode_q, rd_ready);
  endtask

  task automatic step();
    pc_grants   = grants_next;
    grants_next = '0;
    row_grant   = 1'b0;
    take_stage();
    take_resp();
    take_settle();
    drive_fill();
    check_and_grant();
    drive_traffic();
    trace_cycle();
    for (int b = 0; b < NUM_BANKS; b++) if (!bank_hold[b]) hold_since[b] = cycle;
    cycle++;
    update_ready();
  endtask

  // Bank readiness as a bank timer registers it for the next cycle: a PRE
  // bit for a grant one cycle later, ACT and column bits for two cycles later
  task automatic update_ready();
    timer_ready = '0;
    timer_ready.pc_act = 1'b1;
    timer_ready.pc_act_next = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      timer_ready.act[b] = !bank_open[b] && cycle + 2 >= bank_close_cycle[b] + MODEL_RP;
      timer_ready.pre[b] = bank_open[b] && cycle + 1 >= bank_act_cycle[b] + MODEL_RAS;
      timer_ready.rd[b]  = bank_open[b] && cycle + 2 >= bank_act_cycle[b] + MODEL_RCD;
      timer_ready.wr[b]  = timer_ready.rd[b];
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  function automatic bit drained();
    if (pending_write >= 0 || fills.size() != 0 || last_fill_valid) return 1'b0;
    for (int r = 0; r < QUEUE_DEPTH; r++) if (rob_busy[r] || row_active[r]) return 1'b0;
    return idle && !col_cand[0].valid && !col_cand[1].valid;
  endfunction

  task automatic run_until_drained(int limit);
    int start = cycle;
    traffic_on = 1'b1;
    while (requests_sent < total_requests || !drained()) begin
      run_cycles(1);
      if (cycle - start > limit) begin
        fail("traffic did not drain");
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // End-of-test checks

  // A write inserted after a read reaches it only through a merge into an
  // entry of its line that was already queued when the read was inserted
  function automatic bit write_group_before(int group, int read_cycle);
    if (group < 0) return 1'b0;
    for (int w = first_write; w < writes.size(); w++) begin
      if (writes[w].group == group && writes[w].cycle <= read_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic final_checks();
    int expected  [longint];
    int last_write[longint];
    // Memory holds the last kept write of every byte
    for (int w = first_write; w < writes.size(); w++) begin
      if (writes[w].group < 0 || group_dropped.exists(writes[w].group)) continue;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (writes[w].strb[b]) expected[mem_key(writes[w].line, b)] = w + 1;
      end
    end
    foreach (expected[key]) begin
      if (!mem.exists(key) || mem[key] != expected[key]) begin
        fail($sformatf(
             "memory byte %0d holds version %0d, expected %0d",
             key,
             mem.exists(
                 key
             ) ? mem[key] : 0,
             expected[key]
             ));
      end
    end
    foreach (mem[key]) begin
      if (!expected.exists(key) && mem[key] > first_write)
        fail($sformatf("memory byte %0d holds dropped data", key));
    end

    // Every read sees every kept write inserted before it, or newer data
    for (int r = first_read; r < reads.size(); r++) begin
      if (!reads[r].done) begin
        fail($sformatf("read %0d never completed", r));
        continue;
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        int floor_version = 0;
        int version = reads[r].version[b];
        for (int w = first_write; w < writes.size() && writes[w].cycle < reads[r].cycle; w++) begin
          if (writes[w].line == reads[r].line && writes[w].strb[b] && writes[w].group >= 0 &&
              !group_dropped.exists(
                  writes[w].group
              )) begin
            floor_version = w + 1;
          end
        end
        if (version < floor_version) begin
          fail(
              $sformatf(
              "read %0d byte %0d returned version %0d, older than %0d", r, b, version, floor_version
              ));
        end
        if (version > 0 && writes[version-1].cycle > reads[r].cycle &&
            !write_group_before(writes[version-1].group, reads[r].cycle)) begin
          fail($sformatf("read %0d byte %0d returned version %0d, written after the read", r, b,
                         version));
        end
        if (version > 0 && (writes[version-1].line != reads[r].line || group_dropped.exists(
                writes[version-1].group
            ))) begin
          fail($sformatf("read %0d byte %0d returned foreign or dropped version %0d", r, b, version
               ));
        end
      end
    end
    // A later read of a line never returns an older version than an earlier one
    for (int r = first_read; r < reads.size(); r++) begin
      for (int e = first_read; e < r; e++) begin
        if (!reads[r].done || !reads[e].done || reads[e].line != reads[r].line) continue;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (reads[r].version[b] < reads[e].version[b]) begin
            fail($sformatf("read %0d byte %0d returned version %0d, older than read %0d's %0d", r,
                           b, reads[r].version[b], e, reads[e].version[b]));
            break;
          end
        end
      end
    end

    if (dut.u_rdq.count != 0 || dut.u_wrq.count != 0) begin
      fail($sformatf(
           "queues not empty at the end: %0d reads, %0d writes, valid %h %h",
           dut.u_rdq.count,
           dut.u_wrq.count,
           dut.u_rdq.valid_q,
           dut.u_wrq.valid_q
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed scenarios

  // One cycle with a given insert; the insert is retried while not ready
  task automatic step_with_read(dram_line_t line);
    int sent = requests_sent;
    do begin
      directed_read = 1'b1;
      directed_read_line = line;
      run_cycles(1);
    end while (requests_sent == sent);
  endtask

  task automatic step_with_write(dram_line_t line, logic [AXI_STRB_BITS-1:0] strb);
    int sent = requests_sent;
    do begin
      directed_write = 1'b1;
      directed_write_line = line;
      directed_write_strb = strb;
      run_cycles(1);
    end while (requests_sent == sent);
  endtask

  task automatic wait_drained();
    int start = cycle;
    while (!drained() && cycle - start < 5000) run_cycles(1);
    if (!drained()) fail("requests did not drain");
  endtask

  task automatic open_row(int bank, int row);
    traffic_on = 1'b0;
    step_with_read(make_line(bank, row, 0));
    wait_drained();
  endtask

  task automatic idle_cycles(int count);
    traffic_on = 1'b0;
    run_cycles(count);
  endtask

  // Idle page-hit read: picked in its insert cycle, offered in the next
  task automatic scenario_latency();
    col_grant_percent = 100;
    row_grant_percent = 100;
    for (int n = 0; n < 8; n++) begin
      int bank = (n * 7) % NUM_BANKS;
      int index;
      open_row(bank, 3);
      idle_cycles(4);
      index = reads.size();
      step_with_read(make_line(bank, 3, n % 16));
      @(negedge clk);
      if (!(col_cand[0].valid && col_cand[0].tag.index == qidx_t'(reads[index].rob) &&
            col_cand[0].tag.dest == TAG_ROB)) begin
        fail("idle page-hit read not offered in the cycle after its insert");
      end
      step();
      wait_drained();
    end
  endtask

  // A page-hit read inserted in the cycle a refresh hold on its bank falls.
  // The queue sees the hold a cycle late, so the read must not be picked in
  // that cycle (a_pick_not_held). A first read to the row waits in the window
  // with its column grants refused, which keeps the PRE of the hold away
  // from the bank, so the bypass could take the second read.
  task automatic scenario_hold_release();
    col_grant_percent = 100;
    row_grant_percent = 100;
    for (int n = 0; n < 8; n++) begin
      int bank = (n * 5) % NUM_BANKS;
      int sent;
      open_row(bank, 4);
      idle_cycles(4);
      col_grant_percent = 0;
      step_with_read(make_line(bank, 4, 2 * n));
      run_cycles(2);
      bank_hold[bank] = 1'b1;
      run_cycles(3 + n % 3);
      sent = requests_sent;
      directed_read = 1'b1;
      directed_read_line = make_line(bank, 4, 2 * n + 1);
      @(negedge clk);
      bank_hold[bank] = 1'b0;
      step();
      if (requests_sent == sent) fail("read not inserted in the cycle the hold fell");
      col_grant_percent = 100;
      wait_drained();
    end
  endtask

  // A row hit arrives around the cycle the PRE of a conflict is offered
  task automatic scenario_interlock();
    col_grant_percent = 100;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd255;
    for (int offset = 0; offset < 12; offset++) begin
      int bank = 2;
      open_row(bank, 1);
      idle_cycles(8);
      step_with_read(make_line(bank, 7, 1));
      for (int d = 0; d < offset; d++)
      step_with_read(make_line((bank + 4 + 4 * (d % 2)) % NUM_BANKS, 9, d));
      step_with_read(make_line(bank, 1, 2));
      wait_drained();
    end
  endtask

  // Continuous row hits to one bank with refresh hold and with an aged request
  task automatic scenario_starvation();
    int bank = 3;
    int start;
    col_grant_percent = 100;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd24;
    open_row(bank, 1);
    // Slow column grants keep the queue full of row hits
    col_grant_percent = 30;
    fixed_line_valid = 1'b1;
    fixed_read_line = make_line(bank, 1, 0);
    read_percent = 100;
    write_percent = 0;
    total_requests = 1 << 30;
    traffic_on = 1'b1;
    run_cycles(60);

    // Urgent refresh: the bank must be precharged within the bound
    pre_granted_cycle[bank] = -1;
    bank_hold[bank] = 1'b1;
    start = cycle;
    while (pre_granted_cycle[bank] < 0 && cycle - start < 60) begin
      fixed_read_line.col_pair = COL_PAIR_BITS'($urandom);
      run_cycles(1);
    end
    if (pre_granted_cycle[bank] < 0) fail("held bank not precharged within 60 cycles");
    else $display("held bank precharged %0d cycles after hold", pre_granted_cycle[bank] - start);
    run_cycles(20);
    bank_hold[bank] = 1'b0;
    run_cycles(60);

    // Aged request for another row in the same bank
    begin
      int index = reads.size();
      int overtaken = 0;
      traffic_on = 1'b0;
      step_with_read(make_line(bank, 9, 5));
      traffic_on = 1'b1;
      start = cycle;
      while (!reads[index].done && cycle - start < 1000) begin
        fixed_read_line.col_pair = COL_PAIR_BITS'($urandom);
        run_cycles(1);
      end
      // Younger row hits may pass it only until it ages
      for (int r = index + 1; r < reads.size(); r++) begin
        if (reads[r].done && reads[r].done_cycle < reads[index].done_cycle) overtaken++;
      end
      if (!reads[index].done) fail("aged request held off by row hits for 1000 cycles");
      else if (overtaken > int'(cfg_sched.age_cap) + 16) begin
        fail($sformatf("aged request overtaken by %0d younger row hits", overtaken));
      end else begin
        $display("aged request done %0d cycles after insert, overtaken by %0d younger hits",
                 cycle - start, overtaken);
      end
    end
    traffic_on = 1'b0;
    fixed_line_valid = 1'b0;
    wait_drained();
  endtask

  // Aged reads that all hit the open row. A row is closed only for a request
  // to another row, for refresh or after the idle time, so the bank must see
  // no PRE while the hits wait for slow column grants and age.
  task automatic scenario_aged_hit();
    int bank = 5;
    col_grant_percent = 100;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd24;
    open_row(bank, 4);
    row_pre_count[bank] = 0;

    col_grant_percent = 30;
    fixed_line_valid = 1'b1;
    fixed_read_line = make_line(bank, 4, 0);
    read_percent = 100;
    write_percent = 0;
    total_requests = 1 << 30;
    traffic_on = 1'b1;
    for (int i = 0; i < 300; i++) begin
      fixed_read_line.col_pair = COL_PAIR_BITS'($urandom);
      run_cycles(1);
    end
    if (row_pre_count[bank] != 0) begin
      fail($sformatf("%0d PRE granted to a bank whose queued requests all hit its open row",
                     row_pre_count[bank]));
    end else begin
      $display("no PRE in 300 cycles of aged row hits");
    end

    traffic_on = 1'b0;
    fixed_line_valid = 1'b0;
    wait_drained();
  endtask

  // An aged write against young read hits to another bank. The reads start
  // after the write, so while half of them wait for column grants they are
  // still young when the write ages, and in read mode the aged write must
  // then win the pick. A read to a bank whose ACT is blocked keeps the queue
  // from switching to writes before the stream starts.
  task automatic scenario_aged_write();
    int read_bank = 3;
    int write_bank = 6;
    int blocked_bank = 9;
    int start;
    col_grant_percent = 100;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd32;
    open_row(write_bank, 2);
    open_row(read_bank, 1);
    act_block[blocked_bank] = 1'b1;
    step_with_read(make_line(blocked_bank, 7, 1));

    col_grant_percent   = 50;
    write_granted_cycle = -1;
    step_with_write(make_line(write_bank, 2, 5), '1);
    start = cycle;
    fixed_line_valid = 1'b1;
    fixed_read_line = make_line(read_bank, 1, 0);
    read_percent = 100;
    write_percent = 0;
    total_requests = 1 << 30;
    traffic_on = 1'b1;
    while (write_granted_cycle < 0 && cycle - start < 1000) begin
      fixed_read_line.col_pair = COL_PAIR_BITS'($urandom);
      run_cycles(1);
    end
    if (write_granted_cycle < 0) fail("aged write held off by young read hits for 1000 cycles");
    else if (write_granted_cycle - start > 3 * int'(cfg_sched.age_cap) / 2) begin
      fail($sformatf("aged write granted %0d cycles after insert", write_granted_cycle - start));
    end else begin
      $display("aged write granted %0d cycles after insert", write_granted_cycle - start);
    end
    traffic_on = 1'b0;
    fixed_line_valid = 1'b0;
    act_block[blocked_bank] = 1'b0;
    col_grant_percent = 100;
    wait_drained();
  endtask

  // Quiesce under traffic: the window drains and stays empty
  // Row hits queued behind a full window across four bank groups. Once the
  // column grants resume the window drains one line per cycle, and from its
  // first pick on the queue must refill it in every cycle.
  task automatic scenario_back_to_back();
    int lines = QUEUE_DEPTH / 2;
    int picks = 0;
    int busy_cycles = 0;
    col_grant_percent = 100;
    row_grant_percent = 100;
    for (int g = 0; g < 4; g++) open_row(4 * g, 2);
    idle_cycles(4);
    col_grant_percent = 0;
    for (int n = 0; n < lines; n++) step_with_read(make_line(4 * (n % 4), 2, n / 4));
    idle_cycles(4);
    col_grant_percent = 100;
    while (busy_cycles < 4 * lines) begin
      @(negedge clk);
      if (dut.u_rdq.count == 0) begin
        step();
        break;
      end
      if (dut.read_take) picks++;
      if (picks != 0) busy_cycles++;
      step();
    end
    $display("back-to-back hits: %0d picks in %0d cycles", picks, busy_cycles);
    if (picks != busy_cycles) fail("the window was not refilled in every cycle");
    wait_drained();
  endtask

  // A conflict PRE and an auto-precharge to one bank around the same cycle.
  // The read of the open row carries auto-precharge because a read of
  // another row waits, and the page logic may choose the conflict PRE as the
  // auto-precharge is granted; the grant model fails a PRE to a closed bank.
  task automatic scenario_pre_beside_auto_pre();
    int auto_pre_cases = 0;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd255;
    for (int n = 0; n < 24; n++) begin
      int bank = (n * 3) % NUM_BANKS;
      col_grant_percent = 100;
      open_row(bank, 1);
      idle_cycles(n % 4);
      col_grant_percent = 30 + 10 * (n % 5);
      step_with_read(make_line(bank, 1, 3));
      for (int d = 0; d < n % 3; d++) step_with_read(make_line(bank, 1, 4 + d));
      step_with_read(make_line(bank, 6, 1));
      while (!drained()) begin
        @(negedge clk);
        for (int k = 0; k < 2; k++) begin
          if (col_cand[k].valid && col_cand[k].req.auto_pre && col_cand[k].req.bank == bank_t'(bank))
            auto_pre_cases += (col_grant_percent > 0);
        end
        step();
      end
    end
    col_grant_percent = 100;
    $display("auto-precharge offers beside a conflict: %0d", auto_pre_cases);
    if (auto_pre_cases == 0) fail("no read carried auto-precharge");
  endtask

  task automatic scenario_quiesce();
    int start;
    traffic_on = 1'b1;
    run_cycles(300);
    quiesce = 1'b1;
    start   = cycle;
    while (!idle && cycle - start < 100) run_cycles(1);
    if (!idle) fail("window did not drain under quiesce");
    run_cycles(2);
    for (int n = 0; n < 100; n++) begin
      if (stage_valid || col_cand[0].valid || col_cand[1].valid || !idle)
        fail("window active while quiesced");
      run_cycles(1);
    end
    if (dut.u_rdq.count == 0 && dut.u_wrq.count == 0) fail("quiesce test had nothing queued");
    quiesce = 1'b0;
  endtask

  // A write to a line in each cycle around the pick of the line's entry
  task automatic scenario_merge_race();
    row_grant_percent = 100;
    for (int offset = 0; offset < 20; offset++) begin
      dram_line_t line = make_line(5, 2, offset % 16);
      // Slow grants in the second round keep the older entry's WR waiting
      col_grant_percent = (offset < 10) ? 100 : 20;
      open_row(5, 2);
      idle_cycles(4);
      step_with_write(line, '1);
      for (int d = 0; d < offset % 10; d++) step_with_write(make_line(9, 4, d), '1);
      step_with_write(line, {32'h0, 32'hffff0000});
      step_with_write(line, {32'h00ff00ff, 32'h0});
      wait_drained();
    end
    if (same_cycle_cases == 0) fail("no insert met the pick of its line in the same cycle");
    else $display("inserts in the pick cycle of their line: %0d", same_cycle_cases);
  endtask

  // Merges into a settled entry, and merges that settle an entry whose RMW
  // fill is still to be picked or already in flight
  task automatic scenario_settle_merge();
    col_grant_percent = 100;
    row_grant_percent = 100;
    for (int n = 0; n < 8; n++) begin
      int bank = (n * 3) % NUM_BANKS;
      int start;
      open_row(bank, 6);
      idle_cycles(4);

      // A settled entry takes no write that would leave a half partly
      // written. Quiesce holds the picks, so the entries meet in the queue.
      quiesce = 1'b1;
      uncorrectable_percent = 100;
      step_with_write(make_line(bank, 6, 0), {32'h0, 32'hffffffff});
      step_with_write(make_line(bank, 6, 0), {32'h0000ffff, 32'h0});
      quiesce = 1'b0;
      wait_drained();
      uncorrectable_percent = 0;

      // Two halves of one burst, back to back
      quiesce = 1'b1;
      step_with_write(make_line(bank, 6, 1), {48'h0, 16'hffff});
      step_with_write(make_line(bank, 6, 1), {32'h0, 32'hffff0000});
      quiesce = 1'b0;
      wait_drained();

      // The second half arrives while the fill is in flight
      step_with_write(make_line(bank, 6, 2), {48'h0, 16'hffff});
      start = cycle;
      while (fills.size() == 0 && cycle - start < 200) run_cycles(1);
      if (fills.size() == 0) fail("RMW read never granted");
      step_with_write(make_line(bank, 6, 2), {32'h0, 32'hffff0000});
      wait_drained();
    end
  endtask

  // Batch direction by the watermark rule, from the requests the testbench
  // has queued. Only valid while nothing has been picked yet.
  function automatic bit write_batch_expected();
    int reads_queued = 0;
    int writes_queued = 0;
    foreach (rob_busy[r]) reads_queued += rob_busy[r];
    foreach (row_active[r]) writes_queued += row_active[r] && !row_staged[r];
    return writes_queued != 0 && (writes_queued >= int'(cfg_sched.wr_high_wm) || reads_queued == 0);
  endfunction

  // A read and a write to two closed banks, inserted in one cycle while every
  // ACT is blocked. When the block lifts both need an ACT at once, and the
  // first one offered must serve the current batch.
  task automatic act_order_case(dram_line_t read_line, dram_line_t write_line,
                                logic [AXI_STRB_BITS-1:0] strb, int wait_cycles);
    int sent = requests_sent;
    int start;
    bit write_batch;
    act_block = '1;
    traffic_on = 1'b0;
    directed_read = 1'b1;
    directed_read_line = read_line;
    directed_write = 1'b1;
    directed_write_line = write_line;
    directed_write_strb = strb;
    run_cycles(1);
    if (requests_sent != sent + 2) fail("read and write not inserted in one cycle");
    run_cycles(wait_cycles);
    if (row_cand.valid) fail("row command offered while every ACT is blocked");

    write_batch = write_batch_expected();
    act_block = '0;
    start = cycle;
    while (!row_cand.valid && cycle - start < 20) run_cycles(1);
    if (!row_cand.valid || row_cand.req.cmd != ROW_ACT) begin
      fail("no ACT offered after the block lifted");
    end else if (row_cand.req.bank != (write_batch ? write_line.bank : read_line.bank)) begin
      fail($sformatf(
           "first ACT to bank %0d in a %s batch", row_cand.req.bank, write_batch ? "write" : "read"
           ));
    end
    wait_drained();
  endtask

  task automatic scenario_act_order();
    col_grant_percent = 100;
    row_grant_percent = 100;

    // Read batch: the write needs an RMW fill, which may issue in a read batch
    cfg_sched.age_cap = 8'd255;
    act_order_case(make_line(1, 2, 0), make_line(6, 3, 1), 64'h0000_0000_0000_ff00, 6);

    // Write batch at a high watermark of one: the read may issue only once
    // aged, so both requests are aged when the block lifts
    cfg_sched.age_cap = 8'd8;
    cfg_sched.wr_high_wm = 1;
    cfg_sched.wr_low_wm = 0;
    act_order_case(make_line(9, 4, 2), make_line(12, 5, 3), '1, 16);
  endtask

  // Reads and writes of one line queued behind a window that the held column
  // grants keep full, so the read offers are not taken for some cycles. Half
  // of the rounds run in a write batch, in which the reads go only because a
  // write of their line waits for them. Every read must return the line as it
  // stood at its insert, and the write must not reach the line between the
  // bursts of a read.
  task automatic scenario_line_order();
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd255;
    for (int n = 0; n < 40; n++) begin
      int bank = (n * 3) % NUM_BANKS;
      dram_line_t line = make_line(bank, 5, n % 8);
      col_grant_percent = 100;
      cfg_sched.wr_high_wm = (n % 2) ? 1 : (QIDX_BITS + 1)'(QUEUE_DEPTH * 3 / 4);
      cfg_sched.wr_low_wm = (n % 2) ? 0 : (QIDX_BITS + 1)'(QUEUE_DEPTH / 4);
      open_row(bank, 5);
      idle_cycles(4);
      if (n % 4 < 2) begin
        col_grant_percent = 0;
        for (int f = 0; f < WINDOW_DEPTH; f++) begin
          step_with_read(make_line(bank, 5, 8 + f));
        end
      end
      step_with_read(line);
      step_with_read(line);
      if (n % 3 == 0) step_with_read(line);
      step_with_write(line, (n % 5 == 0) ? {32'h0, 32'hffff00ff} : '1);
      if (n % 2 == 0) step_with_read(line);
      idle_cycles(n % 7);
      col_grant_percent = (n % 8 < 4) ? 100 : 50;
      wait_drained();
    end
    cfg_sched.wr_high_wm = (QIDX_BITS + 1)'(QUEUE_DEPTH * 3 / 4);
    cfg_sched.wr_low_wm = (QIDX_BITS + 1)'(QUEUE_DEPTH / 4);
  endtask

  // Row hits of one bank behind column grants that come at a fixed period,
  // so the window takes picks only at an even spacing. A read inserted into
  // the full queue waits for the older ones, and once it is aged no younger
  // read of its row may pass it.
  task automatic scenario_offer_cadence();
    int bank = 6;
    col_grant_percent = 100;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd16;
    open_row(bank, 2);
    fixed_line_valid = 1'b1;
    fixed_read_line = make_line(bank, 2, 0);
    read_percent = 100;
    write_percent = 0;
    total_requests = 1 << 30;
    for (int round = 0; round < 6; round++) begin
      int index;
      int start;
      int overtaken = 0;
      col_grant_period = (round % 2) ? 8 : 4;
      traffic_on = 1'b1;
      repeat (300 + 3 * round) begin
        fixed_read_line.col_pair = COL_PAIR_BITS'($urandom);
        run_cycles(1);
      end
      index = reads.size();
      traffic_on = 1'b0;
      step_with_read(make_line(bank, 2, round));
      traffic_on = 1'b1;
      start = cycle;
      while (!reads[index].done && cycle - start < 4000) begin
        fixed_read_line.col_pair = COL_PAIR_BITS'($urandom);
        run_cycles(1);
      end
      for (int r = index + 1; r < reads.size(); r++) begin
        if (reads[r].done && (!reads[index].done || reads[r].done_cycle < reads[index].done_cycle))
          overtaken++;
      end
      if (!reads[index].done) begin
        fail($sformatf("read held off for 4000 cycles at a grant period of %0d, %0d younger passed",
                       col_grant_period, overtaken));
      end else if (overtaken > int'(cfg_sched.age_cap) + WINDOW_DEPTH) begin
        fail($sformatf("read overtaken by %0d younger row hits at a grant period of %0d",
                       overtaken, col_grant_period));
      end else begin
        $display("grant period %0d: read done %0d cycles after insert, overtaken by %0d",
                 col_grant_period, cycle - start, overtaken);
      end
      traffic_on = 1'b0;
      col_grant_period = 0;
      wait_drained();
    end
    fixed_line_valid = 1'b0;
  endtask

  // Row hits of one bank on four lines, granted one burst every second
  // cycle with the first candidate first. Reads of a line wait for each
  // other in the window, so picks often find no slot waiting. The queue
  // picks these reads oldest first, so only the window can reorder them, by
  // fewer reads than it has slots.
  task automatic scenario_window_order();
    int bank = 6;
    int worst = 0;
    int start_read;
    col_grant_percent = 100;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd16;
    open_row(bank, 2);
    col_grant_serial = 1'b1;
    fixed_line_valid = 1'b1;
    fixed_read_line = make_line(bank, 2, 0);
    read_percent = 100;
    write_percent = 0;
    total_requests = 1 << 30;
    start_read = reads.size();
    traffic_on = 1'b1;
    repeat (3000) begin
      fixed_read_line.col_pair = COL_PAIR_BITS'($urandom_range(3));
      run_cycles(1);
    end
    traffic_on = 1'b0;
    wait_drained();
    col_grant_serial = 1'b0;
    fixed_line_valid = 1'b0;
    for (int r = start_read; r < reads.size(); r++) begin
      int overtaken = 0;
      for (int y = r + 1; y < reads.size(); y++) begin
        if (reads[y].done_cycle < reads[r].done_cycle) overtaken++;
      end
      if (overtaken > worst) worst = overtaken;
    end
    if (worst >= WINDOW_DEPTH) begin
      fail($sformatf("a read overtaken by %0d younger row hits", worst));
    end else begin
      $display("%0d reads, at most %0d younger reads finished before an older one",
               reads.size() - start_read, worst);
    end
  endtask

  // Row hits of the four bank groups of SID 0 keep both candidate registers
  // busy. A read of SID 1, which can follow neither register 2 CK later, is
  // inserted among them and must still be served. By default each register
  // is granted one burst every second cycle, the two on alternate cycles.
  // +period=N spaces them N cycles apart, +alternate grants two bursts in
  // even cycles and one in odd ones (the first register first), as a PC's
  // column slots come, and +serial one burst every second cycle.
  task automatic scenario_window_partner();
    int other_bank = 16;
    int period = 2;
    void'($value$plusargs("period=%d", period));
    col_grant_alternate = $test$plusargs("alternate");
    col_grant_serial = $test$plusargs("serial");
    col_grant_percent = 100;
    row_grant_percent = 100;
    cfg_sched.age_cap = 8'd16;
    for (int group = 0; group < 4; group++) open_row(4 * group, 2);
    open_row(other_bank, 2);
    fixed_line_valid = 1'b1;
    read_percent = 100;
    write_percent = 0;
    total_requests = 1 << 30;
    for (int round = 0; round < 4; round++) begin
      int index;
      int start;
      int picked;
      col_grant_period = period;
      traffic_on = 1'b1;
      repeat (200 + 7 * round) begin
        fixed_read_line = make_line(4 * $urandom_range(3), 2, $urandom_range(15));
        run_cycles(1);
      end
      index = reads.size();
      traffic_on = 1'b0;
      step_with_read(make_line(other_bank, 2, round));
      traffic_on = 1'b1;
      start = cycle;
      picked = -1;
      while (!reads[index].done && cycle - start < 4000) begin
        fixed_read_line = make_line(4 * $urandom_range(3), 2, $urandom_range(15));
        run_cycles(1);
        if (picked < 0 && dut.u_window.pick_fire &&
            dut.u_window.pick_req.line.bank == bank_t'(other_bank))
          picked = cycle;
      end
      if (!reads[index].done) begin
        fail($sformatf("read of SID 1 held off for 4000 cycles by row hits of SID 0 (round %0d)",
                       round));
      end else begin
        $display("round %0d: read of SID 1 done %0d cycles after insert, %0d after its pick", round,
                 cycle - start, cycle - picked);
      end
      traffic_on = 1'b0;
      col_grant_period = 0;
      wait_drained();
    end
    fixed_line_valid = 1'b0;
    col_grant_alternate = 1'b0;
    col_grant_serial = 1'b0;
  endtask

  // Random traffic while SCHED0.BG_AWARE is written every few cycles, as
  // firmware may do under traffic. A load decided under one setting shows in
  // the candidate registers in the cycle the next one takes effect.
  task automatic scenario_bg_aware_toggle();
    bit stop = 1'b0;
    fork
      run_until_drained(WATCHDOG_CYCLES);
      begin
        while (!stop) begin
          repeat ($urandom_range(1, 12)) @(negedge clk);
          cfg_sched.bg_aware = $urandom_range(1);
        end
      end
    join_any
    stop = 1'b1;
    cfg_sched.bg_aware = 1'b1;
  endtask

  // Reset in mid-traffic, then an insert in the first cycle the queue accepts
  // one. What was in flight is dropped, so the checks cover only the traffic
  // after the reset, which goes to other rows.
  task automatic scenario_reset();
    traffic_on = 1'b1;
    run_cycles(400);
    @(negedge clk);
    rst_n = 1'b0;
    rd_valid = 1'b1;
    wr_valid = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (rd_ready || wr_ready) fail("insert accepted during reset");
      if (col_cand[0].valid || col_cand[1].valid || row_cand.valid)
        fail("command offered during reset");
    end
    foreach (rob_busy[r]) rob_busy[r] = 1'b0;
    foreach (row_active[r]) row_active[r] = 1'b0;
    foreach (bank_open[b]) bank_open[b] = 1'b0;
    fills.delete();
    last_fill_valid = 1'b0;
    pending_write = -1;
    grants_next = '0;
    pc_grants = '0;
    col_grant = '0;
    row_grant = 1'b0;
    fill_valid = 1'b0;
    first_write = writes.size();
    first_read = reads.size();
    row_base = rows_used;
    requests_sent = 0;
    rst_n = 1'b1;
    read_percent = 100;
    write_percent = 100;
    while (!rd_ready || !wr_ready) run_cycles(1);
    run_cycles(1);
    if (writes.size() == first_write || reads.size() == first_read) fail("no insert after reset");
    read_percent  = 50;
    write_percent = 50;
    run_until_drained(WATCHDOG_CYCLES);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("requests=%d", total_requests)) total_requests = 3000;
    trace = $test$plusargs("trace");
    read_percent = 50;
    write_percent = 50;
    partial_percent = 30;
    uncorrectable_percent = 0;
    col_grant_percent = 60;
    col_grant_period = 0;
    col_grant_serial = 1'b0;
    col_grant_alternate = 1'b0;
    last_col_grant_cycle = -10;
    row_grant_percent = 50;
    banks_used = 6;
    rows_used = 3;
    cols_used = 4;
    errors = 0;
    cycle = 0;
    first_write = 0;
    first_read = 0;
    row_base = 0;
    pending_write = -1;
    requests_sent = 0;
    traffic_on = 1'b0;
    fixed_line_valid = 1'b0;
    fixed_read_line = '0;
    same_cycle_cases = 0;
    directed_read = 1'b0;
    directed_write = 1'b0;
    group_count = 0;
    grants_next = '0;
    foreach (rob_busy[r]) rob_busy[r] = 1'b0;
    foreach (row_active[r]) row_active[r] = 1'b0;
    foreach (bank_open[b]) begin
      bank_open[b] = 1'b0;
      bank_row[b] = 0;
      bank_act_cycle[b] = -100;
      bank_close_cycle[b] = -100;
      pre_granted_cycle[b] = -1;
      hold_since[b] = 0;
    end

    cfg_sched = '0;
    cfg_sched.age_cap = 8'd64;
    cfg_sched.wr_high_wm = (QIDX_BITS + 1)'(QUEUE_DEPTH * 3 / 4);
    cfg_sched.wr_low_wm = (QIDX_BITS + 1)'(QUEUE_DEPTH / 4);
    cfg_sched.idle_close = 8'd0;
    cfg_sched.bg_aware = 1'b1;
    cfg_timing = '0;
    cfg_timing.bg_sel[1] = 2'd3;
    cfg_timing.bg_sel[0] = 2'd2;
    // Only the queue checker's wait bound reads these, at the standard set
    cfg_timing.ras_h = 95;
    cfg_timing.rp_h = 43;
    cfg_timing.rcdrd = 20;
    cfg_timing.faw = 25;
    cfg_timing.rrefd = 12;
    cfg_timing.rfcpb = 172;
    clear_requests();
    fill_valid = 1'b0;
    fill_row = '0;
    fill_half = 1'b0;
    fill_uncorrectable = 1'b0;
    col_grant = '0;
    row_grant = 1'b0;
    pc_grants = '0;
    bank_hold = '0;
    act_block = '0;
    quiesce = 1'b0;
    update_ready();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (scenario)
      "random": run_until_drained(WATCHDOG_CYCLES);
      "rmw": begin
        partial_percent = 80;
        uncorrectable_percent = 15;
        rows_used = 2;
        cols_used = 3;
        run_until_drained(WATCHDOG_CYCLES);
      end
      "hotspot": begin
        banks_used = 2;
        rows_used = 2;
        cols_used = 2;
        partial_percent = 50;
        uncorrectable_percent = 5;
        cfg_sched.age_cap = 8'd6;
        cfg_sched.idle_close = 8'd3;
        run_until_drained(WATCHDOG_CYCLES);
      end
      "latency": scenario_latency();
      "hold_release": scenario_hold_release();
      "interlock": scenario_interlock();
      "starvation": scenario_starvation();
      "aged_write": scenario_aged_write();
      "aged_hit": scenario_aged_hit();
      "quiesce": begin
        scenario_quiesce();
        run_until_drained(WATCHDOG_CYCLES);
      end
      "merge_race": scenario_merge_race();
      "settle_merge": scenario_settle_merge();
      "reset": scenario_reset();
      "act_order": scenario_act_order();
      "back_to_back": scenario_back_to_back();
      "line_order": scenario_line_order();
      "pre_beside_auto_pre": scenario_pre_beside_auto_pre();
      "offer_cadence": scenario_offer_cadence();
      "window_order": scenario_window_order();
      "window_partner": scenario_window_partner();
      "bg_aware_toggle": begin
        banks_used = 8;
        col_grant_percent = 80;
        scenario_bg_aware_toggle();
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    idle_cycles(4);
    final_checks();
    $display("scenario %s: %0d reads, %0d writes, %0d cycles, %0d errors", scenario, reads.size(),
             writes.size(), cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES + 20000) @(posedge clk);
    $fatal(1, "watchdog: scenario %s still running after %0d cycles", scenario, cycle);
  end

endmodule

// Large build
module chw_txq_tb_q64;
  chw_txq_tb #(
      .QUEUE_DEPTH(64),
      .SID_BITS   (2)
  ) tb ();
endmodule

// Small build
module chw_txq_tb_q32;
  chw_txq_tb #(
      .QUEUE_DEPTH(32),
      .SID_BITS   (0)
  ) tb ();
endmodule
