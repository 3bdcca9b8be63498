// Bank groups under a programmed T_BG_SEL

function automatic int bank_group(bank_t bank, bit [1:0] select[2]);
  return {bank[select[1]], bank[select[0]]} + 4 * int'(bank >> BA_BITS);
endfunction

// Column pairs of one PC whose bank groups agree under one selection and
// differ under the other: same-kind pairs for tCCD, and for tWTR a read
// close enough to the latest write that tWTRL would still hold it
function automatic void count_disputed_pairs(cmd_decoder decoder, bit [1:0] programmed[2],
                                             bit [1:0] other[2], longint near_halves,
                                             output int ccd_pairs, output int wtr_pairs);
  cmd_entry_t last[2][2];
  bit seen[2][2];
  ccd_pairs = 0;
  wtr_pairs = 0;
  foreach (decoder.log[k]) begin
    cmd_entry_t e;
    int write;
    e = decoder.log[k];
    if (e.kind != DEC_RD && e.kind != DEC_WR) continue;
    write = (e.kind == DEC_WR);
    if (seen[e.pc][write] && bank_group(
            e.bank, programmed
        ) == bank_group(
            last[e.pc][write].bank, programmed
        ) && bank_group(
            e.bank, other
        ) != bank_group(
            last[e.pc][write].bank, other
        ))
      ccd_pairs++;
    if (!write && seen[e.pc][1] && e.half - last[e.pc][1].half < near_halves && bank_group(
            e.bank, programmed
        ) == bank_group(
            last[e.pc][1].bank, programmed
        ) && bank_group(
            e.bank, other
        ) != bank_group(
            last[e.pc][1].bank, other
        ))
      wtr_pairs++;
    last[e.pc][write] = e;
    seen[e.pc][write] = 1;
  end
endfunction

// T_BG_SEL moved off its reset value (BA3 and BA2) to BA1 and BA0, then to
// BA0 and BA3, with the channel model told the same selection. Sequential
// reads under the default map rotate through BA2 and BA3, so they fall in one
// bank group and need tCCDL. Writes each followed by reads of the next lines
// need tWTRL where the reset selection would allow tWTRS, and a read 64 lines
// on (BA0 flipped) is in another group under the first selection only. The test also
// counts the pairs on the bus whose groups the two selections disagree on,
// so that the rule the channel model checks was exercised.
task automatic test_bank_group();
  bit [1:0] reset_select[2] = '{2'd2, 2'd3};
  bit [1:0] selects[2][2] = '{'{2'd0, 2'd1}, '{2'd3, 2'd0}};
  reset_dut();
  init_zeroed(4096);
  foreach (selects[s]) begin
    timing_t t;
    int ccd_pairs;
    int wtr_pairs;
    int from;
    t = standard_timing();
    t.bg_sel[0] = selects[s][0];
    t.bg_sel[1] = selects[s][1];
    update_all_channels(t, 8'h00);
    foreach (decoders[c]) decoders[c].reset();

    // Sequential reads in two streams, then writes each chased by reads
    foreach (masters[p]) begin
      for (int n = 0; n < 4; n++) begin
        void'(read_line(p, 32'(n * 1024), n, 15));
        void'(read_line(p, 32'(4096 + n * 1024), 4 + n, 15));
      end
    end
    wait_idle(20_000, "sequential reads");
    for (int n = 0; n < 24; n++) begin
      foreach (masters[p]) begin
        axi_burst w;
        w = make_burst(p, 1, AXI_ID_BITS'(n % 4), 32'(n * 64), 0);
        masters[p].submit(w);
        wait_burst(w);
        void'(read_line(p, 32'((n + 64) * 64), 4 + n % 4));
        void'(read_line(p, 32'((n + 1) * 64), 4 + n % 4));
        void'(read_line(p, 32'((n + 2) * 64), 4 + n % 4));
      end
      wait_idle(10_000);
    end

    foreach (decoders[c]) begin
      count_disputed_pairs(decoders[c], selects[s], reset_select, 2 * (t.wl + 2 + t.wtrl) + 8,
                           ccd_pairs, wtr_pairs);
      $display("tb_hbmc: BA%0d and BA%0d as bank group, channel %0d: %0d same-kind and %0d %s",
               selects[s][1], selects[s][0], c, ccd_pairs, wtr_pairs,
               "write-read pairs in one group only under this selection");
      if (ccd_pairs < 16 || wtr_pairs < 8)
        tb_fail($sformatf("channel %0d: too few pairs that tell the selections apart", c));
    end
  end
endtask
