// Read/write batching on the write-queue watermarks

localparam int BATCH_HIGH = 16;
localparam int BATCH_LOW = 4;
localparam int BATCH_FIRST_LINES = 12;
localparam int BATCH_SECOND_LINES = 8;
localparam int BATCH_HOLD_CYCLES = 200;

// Commands of one kind on a PC in [from, to) cycles
function automatic int batch_count(int port, cmd_kind_e kind, longint from, longint to);
  return decoders[port/2].count(kind, port % 2, from * HALVES_PER_CYCLE, to * HALVES_PER_CYCLE);
endfunction

// A long read stream runs on every port while writes arrive in two groups,
// with WR_HIGH 16, WR_LOW 4 and the age cap at its largest. Reads and writes
// share the open rows, so writes are row hits too and only the batching can
// hold them back. The first group
// of 12 lines stays below the high watermark, and reads stay eligible, so no
// WR may go on the PC for the 200 cycles that we hold the second group back,
// which is less than the age cap. The second group of 8 lines takes the queue
// to 20, so a batch must start and run without a read until the queue is
// down to the low watermark, which is 32 bursts. The last 4 lines go once the
// reads run out. The hold and the stop are checked by two tests of the same
// traffic, so that each keeps its own result.
task automatic test_batch(bit check_stop);
  axi_burst first[NUM_PORTS];
  axi_burst second[NUM_PORTS];
  longint first_start;
  longint second_start;
  reset_dut();
  init_zeroed(8192);
  apb.write(REG_SCHED0, 32'h0001_00FF);
  apb.write(REG_SCHED1, (32'(BATCH_LOW) << 16) | 32'(BATCH_HIGH));

  // Reads of 384 lines per port, three times over the lower eight column
  // pairs of row 0 in every bank
  foreach (masters[p])
    for (int n = 0; n < 48; n++)
      void'(read_line(p, 32'(((n / 4) % 4 * 64 + n % 4 * 8) * LINE_BYTES), n % 8, 7));
  repeat (60) @(posedge clk);

  // Below the high watermark
  first_start = cycle;
  foreach (masters[p]) begin
    first[p] = make_burst(p, 1, 8, 32'(32 * LINE_BYTES), BATCH_FIRST_LINES - 1);
    masters[p].submit(first[p]);
  end
  repeat (BATCH_HOLD_CYCLES) @(posedge clk);

  // Over it
  second_start = cycle;
  foreach (masters[p]) begin
    second[p] =
        make_burst(p, 1, 9, 32'((32 + BATCH_FIRST_LINES) * LINE_BYTES), BATCH_SECOND_LINES - 1);
    masters[p].submit(second[p]);
  end
  wait_idle(30_000, "reads and writes");
  $display("tb_hbmc: write groups submitted in cycles %0d and %0d, last W beats %0d and %0d",
           first_start, second_start, first[0].t_last_data, second[0].t_last_data);

  foreach (masters[p]) begin
    int writes;
    int reads_after;
    int run;
    int start;
    cmd_decoder decoder;
    if (first[p].t_last_data < 0 || first[p].t_last_data > first_start + 40)
      tb_fail($sformatf("port %0d: first write group not taken within 40 cycles", p));
    writes = batch_count(p, DEC_WR, first_start, second_start + 2);
    reads_after = batch_count(p, DEC_RD, second_start, ALL_TIME / HALVES_PER_CYCLE);
    $display("tb_hbmc: port %0d: %0d WR below the high watermark, %0d RD after it was reached", p,
             writes, reads_after);
    if (!check_stop && writes != 0)
      tb_fail($sformatf(
              "port %0d: %0d WR while %0d write lines waited below WR_HIGH %0d",
              p,
              writes,
              BATCH_FIRST_LINES,
              BATCH_HIGH
              ));
    if (reads_after < 2 * BATCH_HIGH)
      tb_fail($sformatf("port %0d: reads ran out at the second write group", p));

    // The batch: WRs of the PC from the first after the second group, up to
    // the next RD
    decoder = decoders[p/2];
    start = decoder.find(DEC_WR, p % 2, -1, second_start * HALVES_PER_CYCLE);
    run = 0;
    for (int k = start; k >= 0 && k < decoder.log.size(); k++) begin
      if (decoder.log[k].pc != p % 2) continue;
      if (decoder.log[k].kind == DEC_RD) break;
      if (decoder.log[k].kind == DEC_WR) run++;
    end
    $display("tb_hbmc: port %0d: first write batch over the high watermark has %0d WR", p, run);
    if (check_stop && (run < 2 * (BATCH_FIRST_LINES + BATCH_SECOND_LINES - BATCH_LOW) - 2 ||
                       run > 2 * (BATCH_FIRST_LINES + BATCH_SECOND_LINES - BATCH_LOW) + 2))
      tb_fail($sformatf(
              "port %0d: batch of %0d WR, expected %0d lines down to WR_LOW %0d",
              p,
              run,
              BATCH_FIRST_LINES + BATCH_SECOND_LINES - BATCH_LOW,
              BATCH_LOW
              ));
  end

  // Written data back
  foreach (masters[p]) masters[p].submit(make_burst(p, 0, 1, 32'(32 * LINE_BYTES), 19));
  wait_idle(10_000, "read back");
endtask
