// Directed cases where a pick meets an auto-precharge and an APB write meets
// the reset release

// ---------------------------------------------------------------------------
// Auto-precharge with a row hit already in the window

// Row hits L1 to Ln of bank b, row X, sit behind a deep read queue, with a
// read Z to row Y of the same bank behind them. Two hits picked one cycle
// apart leave the decision on the first one's last burst with no queued hit
// of row X while the second is already in the window, and auto-precharge
// there would close the row under it. In the first family the hits wait for
// the ACT together. In the second a read A opens row X first and the hits
// follow its ACT a swept number of cycles later, so they arrive around A's
// pick. In the third the hits come as a stream with other reads between.
localparam int REVIEW_TOGETHER_PHASES = 12;
localparam int REVIEW_BEHIND_PHASES = 32;
localparam int REVIEW_STREAM_PHASES = 10;
localparam int REVIEW_PHASE_CYCLES = 20_000;

// Commands of one bank of PC0 from a log index, as text, and the number of
// reads that follow an auto-precharge with no ACT between
function automatic string review_bank_pattern(int bank, int row_x, int from_index,
                                              longint base_half, output int early_reads,
                                              output int reads);
  string text;
  bit closed;
  text = "";
  closed = 1;
  early_reads = 0;
  reads = 0;
  for (int k = from_index; k < decoders[0].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[0].log[k];
    if (e.pc != 0) continue;
    if (e.kind inside {DEC_REFAB, DEC_PREAB, DEC_RFMAB}) begin
      text = {text, " ", e.kind.name()};
      closed = 1;
    end
    if (e.bank != bank_t'(bank)) continue;
    case (e.kind)
      DEC_ACT: begin
        text = {
          text, (e.row == row_t'(row_x)) ? " ACT-X@" : " ACT-Y@", grant_time(e.half, base_half)
        };
        closed = 0;
      end
      DEC_PREPB, DEC_REFPB, DEC_RFMPB: begin
        text = {text, " ", e.kind.name()};
        closed = 1;
      end
      DEC_RD: begin
        text = {text, " ", e.auto_pre ? "RDA" : "RD", "@", grant_time(e.half, base_half)};
        if (closed) early_reads++;
        reads++;
        if (e.auto_pre) closed = 1;
      end
      default: ;
    endcase
  end
  return text;
endfunction

// Lines of a phase taken at the port and not yet read, at the last read of
// row X, which counts the queue, the window and the port's pipeline
function automatic int review_lines_waiting(axi_burst sent[$], int from_index, int bank);
  int last;
  int taken;
  int reads;
  longint last_cycle;
  last = -1;
  for (int k = from_index; k < decoders[0].log.size(); k++)
    if (decoders[0].log[k].kind == DEC_ACT && decoders[0].log[k].pc == 0 &&
        decoders[0].log[k].bank == bank_t'(bank) && last >= 0)
      break;
    else if (decoders[0].log[k].kind == DEC_RD && decoders[0].log[k].pc == 0 &&
             decoders[0].log[k].bank == bank_t'(bank))
      last = k;
  if (last < 0) return -1;
  last_cycle = decoders[0].log[last].half / HALVES_PER_CYCLE;
  taken = 0;
  foreach (sent[n]) if (sent[n].t_addr >= 0 && sent[n].t_addr <= last_cycle) taken++;
  reads = 0;
  for (int k = from_index; k <= last; k++)
    if (decoders[0].log[k].kind == DEC_RD && decoders[0].log[k].pc == 0) reads++;
  return taken - reads / 2;
endfunction

task automatic review_ap_phase(string label, int bank, int row_x, int fillers, int opener_gap,
                               int hits, int spacing, int z_gap, int trailing, output bit hung,
                               output int early_reads);
  int start;
  int reads;
  int lines;
  bit busy;
  longint from_half;
  string pattern;
  axi_burst sent[$];
  int filler_row;
  start = decoders[0].log.size();
  filler_row = 1000 + 100 * (row_x - 300);
  from_half = HALVES_PER_CYCLE * (cycle + 1);
  hung = 0;
  busy = 0;

  // Queue filled with reads to other banks, each to a row of its own
  for (int n = 0; n < fillers; n++) begin
    int other;
    other = (bank + 1 + n % (BANKS_PER_SID - 1)) % BANKS_PER_SID;
    sent.push_back(make_burst(0, 0, 4'(2 + n % 8), dram_addr(0, other, filler_row + n, n % 16),
                              0));
    masters[0].submit(sent[$]);
  end

  // Read A opening row X, when the phase has one
  lines = hits + 1;
  if (opener_gap >= 0) begin
    int waited;
    sent.push_back(make_burst(0, 0, 4'(9), dram_addr(0, bank, row_x, 15), 0));
    masters[0].submit(sent[$]);
    waited = 0;
    while (decoders[0].find(DEC_ACT, 0, bank, from_half, start) < 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (opener_gap) @(posedge clk);
    lines++;
  end

  // Hits of row X, then Z to row Y of the same bank unless the gap is
  // negative
  for (int n = 0; n < hits; n++) begin
    sent.push_back(make_burst(0, 0, 4'(10 + n), dram_addr(0, bank, row_x, n), 0));
    masters[0].submit(sent[$]);
    for (int k = 0; k < spacing; k++) begin
      int other;
      other = (bank + 1 + (n * spacing + k) % (BANKS_PER_SID - 1)) % BANKS_PER_SID;
      sent.push_back(make_burst(0, 0, 4'(2 + k),
                                dram_addr(0, other, filler_row + 50 + n * spacing + k, k), 0));
      masters[0].submit(sent[$]);
    end
  end
  if (z_gap >= 0) begin
    repeat (z_gap) @(posedge clk);
    sent.push_back(make_burst(0, 0, 4'(14), dram_addr(0, bank, row_x + 1, 0), 0));
    masters[0].submit(sent[$]);
  end else begin
    lines--;
  end

  // Reads behind Z keep the queue deep while the hits go out
  for (int n = 0; n < trailing; n++) begin
    int other;
    other = (bank + 1 + n % (BANKS_PER_SID - 1)) % BANKS_PER_SID;
    sent.push_back(make_burst(0, 0, 4'(2 + n % 8),
                              dram_addr(0, other, filler_row + 150 + n, n % 16), 0));
    masters[0].submit(sent[$]);
  end

  // A stuck window slot leaves a read open past the phase limit
  wait_idle(REVIEW_PHASE_CYCLES, label);
  busy = any_port_busy();
  pattern = review_bank_pattern(bank, row_x, start, from_half, early_reads, reads);
  $display("tb_hbmc: %s: bank %0d:%s, %0d lines waiting at the last read of row X", label, bank,
           pattern, review_lines_waiting(sent, start, bank));
  if (busy) begin
    hung = 1;
    tb_fail($sformatf("%s: hang", label));
    grant_dump(from_half, HALVES_PER_CYCLE * (cycle + 1), from_half);
    return;
  end
  if (early_reads != 0)
    tb_fail($sformatf("%s: %0d reads of bank %0d after an auto-precharge and no ACT", label,
                      early_reads, bank));
  if (reads != 2 * lines)
    tb_fail($sformatf("%s: %0d reads of bank %0d, want %0d", label, reads, bank, 2 * lines));
endtask

task automatic test_review_ap_hit();
  int phase;
  int early_total;
  reset_dut();
  init_zeroed(-1);
  phase = 0;
  early_total = 0;

  // Hits waiting for the ACT of row X together
  for (int s = 0; s < REVIEW_TOGETHER_PHASES; s++) begin
    int fillers;
    int hits;
    int z_gap;
    int early_reads;
    bit hung;
    fillers = 12 + 8 * (s % 3);
    hits = 2 + (s / 3) % 2;
    z_gap = 2 * (s / 6);
    review_ap_phase($sformatf("phase %0d, %0d fillers, %0d hits, Z gap %0d", phase, fillers, hits,
                              z_gap), (1 + 5 * phase) % BANKS_PER_SID, 300 + 2 * phase, fillers,
                    -1, hits, 0, z_gap, 8, hung, early_reads);
    early_total += early_reads;
    phase++;
    if (hung) return;
  end

  // Hits sent after the ACT for read A, one cycle later per phase
  for (int s = 0; s < REVIEW_BEHIND_PHASES; s++) begin
    int fillers;
    int opener_gap;
    int early_reads;
    bit hung;
    fillers = (s < REVIEW_BEHIND_PHASES / 2) ? 16 : 28;
    opener_gap = s % (REVIEW_BEHIND_PHASES / 2);
    review_ap_phase($sformatf("phase %0d, %0d fillers, hits %0d cycles after the ACT for A", phase,
                              fillers, opener_gap), (1 + 5 * phase) % BANKS_PER_SID,
                    300 + 2 * phase, fillers, opener_gap, 2, 0, 0, 8, hung, early_reads);
    early_total += early_reads;
    phase++;
    if (hung) return;
  end
  // A stream of 12 hits with other banks' reads between them, opened by A
  // ahead of any filler, so the hits are picked as they arrive while the
  // other reads pile up. Odd phases have no Z, which leaves the queue depth
  // as the only call for auto-precharge.
  for (int s = 0; s < REVIEW_STREAM_PHASES; s++) begin
    int spacing;
    int z_gap;
    int early_reads;
    bit hung;
    spacing = s / 2;
    z_gap = (s % 2 == 0) ? 0 : -1;
    review_ap_phase($sformatf("phase %0d, stream of 12 hits, %0d reads between, %s", phase,
                              spacing, (z_gap < 0) ? "no Z" : "Z"),
                    (1 + 5 * phase) % BANKS_PER_SID, 300 + 2 * phase, 0, 0, 12, spacing, z_gap,
                    8, hung, early_reads);
    early_total += early_reads;
    phase++;
    if (hung) return;
  end
  $display("tb_hbmc: %0d phases, %0d reads after an auto-precharge", phase, early_total);
endtask

// ---------------------------------------------------------------------------
// APB write across the reset release

// rst_n rises between rising edges 0 and 1. A write to T_RRD has its setup
// phase at edge SETUP and its access phase from edge SETUP + 1, and holds the
// access phase until PREADY. PREADY at an edge is taken at the falling edge
// before it, where it is settled.
localparam bit [31:0] REVIEW_RRD_VALUE = 32'd7;
localparam int REVIEW_APB_EDGES = 16;

// Setup phase of the T_RRD write, driven by hand around the release
task automatic drive_rrd_setup();
  apb_if.psel <= 1'b1;
  apb_if.penable <= 1'b0;
  apb_if.pwrite <= 1'b1;
  apb_if.paddr <= APB_ADDR_BITS'(REG_T_RRD);
  apb_if.pwdata <= REVIEW_RRD_VALUE;
  apb_if.pstrb <= 4'hf;
  apb_if.pprot <= 3'b000;
endtask

task automatic review_apb_release(int setup_edge);
  string trace;
  string phase_name;
  int done_edge;
  bit done_error;
  bit [31:0] value;

  @(negedge clk);
  apb_if.psel <= 1'b0;
  apb_if.penable <= 1'b0;
  rst_n = 1'b0;
  repeat (6) @(negedge clk);
  trace = $sformatf("edge 0: PREADY %0b (in reset)", apb_if.pready);
  if (setup_edge == 0) drive_rrd_setup();

  // Released half a cycle before edge 1
  @(negedge clk);
  rst_n = 1'b1;
  done_edge = -1;
  done_error = 0;
  for (int edge_index = 1; edge_index <= setup_edge + REVIEW_APB_EDGES; edge_index++) begin
    if (edge_index == setup_edge) drive_rrd_setup();
    if (edge_index == setup_edge + 1) apb_if.penable <= 1'b1;
    #1ps;
    if (edge_index < setup_edge) phase_name = "idle";
    else if (edge_index == setup_edge) phase_name = "setup";
    else phase_name = "access";
    trace = {trace, $sformatf(", edge %0d: %s PREADY %0b", edge_index, phase_name, apb_if.pready)};
    if (edge_index > setup_edge && apb_if.pready) begin
      done_edge  = edge_index;
      done_error = apb_if.pslverr;
    end
    @(posedge clk);
    @(negedge clk);
    if (done_edge >= 0) break;
  end
  apb_if.psel <= 1'b0;
  apb_if.penable <= 1'b0;
  $display("tb_hbmc: write with setup at edge %0d: %s", setup_edge, trace);

  repeat (4) @(posedge clk);
  apb.read(REG_T_RRD, value);
  if (done_edge < 0) begin
    tb_fail($sformatf("setup at edge %0d: no PREADY within %0d access edges", setup_edge,
                      REVIEW_APB_EDGES));
  end else begin
    $display("tb_hbmc: setup at edge %0d: completed at edge %0d with %0d wait states, T_RRD %0d",
             setup_edge, done_edge, done_edge - setup_edge - 1, value);
    if (done_error) tb_fail($sformatf("setup at edge %0d: PSLVERR on a T_RRD write", setup_edge));
    if (value != REVIEW_RRD_VALUE)
      tb_fail($sformatf("setup at edge %0d: write acknowledged at edge %0d but T_RRD reads %0d",
                        setup_edge, done_edge, value));
  end
endtask

task automatic test_review_apb_release();
  reset_dut();
  for (int setup_edge = 0; setup_edge <= 3; setup_edge++) review_apb_release(setup_edge);

  // The controller still comes up and serves a line afterwards
  reset_dut();
  init_zeroed(-1);
  do_burst(make_burst(0, 1, 1, dram_addr(0, 3, 40, 0), 0));
  do_burst(make_burst(0, 0, 1, dram_addr(0, 3, 40, 0), 0));
endtask
