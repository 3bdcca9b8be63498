// Reset with every port and the register port in mid-transfer, then the
// first accepting cycle of each port

// Every output that must be idle while rst_n is low, apart from the command
// bus, which the decoders follow
function automatic void reset_outputs_idle(string when);
  if (apb_if.pready) tb_fail($sformatf("%s: PREADY high in reset", when));
  if (irq) tb_fail($sformatf("%s: irq high in reset", when));
  if (phy_reset_n != '0) tb_fail($sformatf("%s: phy_reset_n high in reset", when));
  foreach (phy_wr[p])
    if (phy_wr[p].valid != '0) tb_fail($sformatf("%s: write data valid on port %0d", when, p));
  foreach (phy_rd_en[p])
    if (phy_rd_en[p] != '0) tb_fail($sformatf("%s: read enable on port %0d", when, p));
endfunction

task automatic test_reset_edges();
  axi_burst first[$];
  bit [31:0] id_value;
  bit id_error;
  int hold;
  int waited;
  int open_bursts;
  int compared;
  longint release_cycle;
  longint reset_cycle;
  bit apb_done;
  bit exact_edge;

  exact_edge = 0;
  void'($value$plusargs("EDGE=%d", exact_edge));
  reset_dut();
  init_controller(0, 2048);
  foreach (masters[p]) masters[p].set_backpressure(10, 70, 4, p % 2);
  random_traffic(200, 0, 2048 * LINE_BYTES, 50, 8, 16);

  // Wait until every port has bursts open, then a little longer
  waited = 0;
  forever begin
    bit all_busy;
    all_busy = 1;
    foreach (masters[p])
      if (masters[p].wr_open.size() + masters[p].rd_open.size() == 0) all_busy = 0;
    if (all_busy || waited > 5000) break;
    @(posedge clk);
    waited++;
  end
  repeat ($urandom_range(40, 5)) @(posedge clk);
  foreach (masters[p])
    if (masters[p].wr_open.size() + masters[p].rd_open.size() == 0)
      tb_fail($sformatf("port %0d has no burst open when reset is asserted", p));

  // An APB read whose access phase has begun when reset falls, so it can end
  // only after the release
  apb_done = 0;
  fork
    begin
      apb.transfer(0, REG_ID, 0, 0, id_value, id_error);
      apb_done = 1;
    end
  join_none
  @(posedge clk);
  #(CLOCK_PERIOD / 3);
  rst_n = 1'b0;
  open_bursts = 0;
  foreach (masters[p]) open_bursts += masters[p].in_flight();
  $display("tb_hbmc: reset asserted at cycle %0d with %0d bursts open", cycle, open_bursts);
  reset_cycle = cycle;
  #1ps;
  reset_outputs_idle("just after rst_n fell");
  hold = $urandom_range(12, 3);
  for (int n = 0; n < hold; n++) begin
    @(posedge clk);
    #1ps;
    reset_outputs_idle($sformatf("cycle %0d of reset", n));
  end
  if (apb_done) tb_fail("the APB read completed while rst_n was low");
  drop_unsent_bursts();

  // A read and a write on every port, presented from the first cycle after
  // the release and without idle gaps
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  first = submit_first_bursts(32'h80, 3, 4);
  @(negedge clk);
  rst_n = 1'b1;
  release_cycle = cycle;

  // Only RNOP and CNOP on the command bus from the first edge in reset to
  // the release
  foreach (decoders[c])
    for (int kind = DEC_ACT; kind <= DEC_MRS; kind++) begin
      cmd_kind_e named;
      named = cmd_kind_e'(kind);
      if (decoders[c].count(named, -1, HALVES_PER_CYCLE * (reset_cycle + 1),
                            HALVES_PER_CYCLE * (release_cycle + 1)) != 0)
        tb_fail($sformatf("channel %0d: %s on the command bus in reset", c, named.name()));
    end

  // The interrupted APB read completes after the release
  for (int n = 0; n < 8 && !apb_done; n++) @(posedge clk);
  if (!apb_done) tb_fail("the APB read open across reset did not complete after the release");
  else if (id_value != ID_RESET || id_error)
    tb_fail($sformatf("APB read open across reset: %h, PSLVERR %0d", id_value, id_error));
  wait fork;

  // The interface gives the fourth rising edge after the release as the
  // first that can take an address, and the ports accept at once after
  // reset. +EDGE=1 holds AR and AW to that edge, otherwise they must only
  // come no earlier and within eight cycles.
  repeat (8) @(posedge clk);
  foreach (first[k]) begin
    longint accepted;
    accepted = first[k].t_addr - release_cycle;
    $display("tb_hbmc: %s: address accepted at rising edge %0d after the release",
             first[k].describe(), accepted + 1);
    if (first[k].t_addr < 0)
      tb_fail($sformatf("%s: address not accepted within 8 cycles of the release",
                        first[k].describe()));
    else if (accepted < 3 || (exact_edge && accepted != 3))
      tb_fail($sformatf("%s: address accepted at rising edge %0d after the release, want 4",
                        first[k].describe(), accepted + 1));
  end

  // Registers are back at their defaults, so initialize again
  init_after_reset(first);

  // Traffic runs normally again, and lines written after the reset read back
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 4, p % 2);
  random_traffic(40, 0, 2048 * LINE_BYTES, 50, 8, 8);
  wait_idle(50_000, "traffic after reset");
  foreach (masters[p])
    for (int n = 0; n < 16; n++) masters[p].submit(make_burst(p, 1, n % 8, 32'(n * 128), 1));
  wait_idle(50_000, "writes after reset");
  compared = model.checked_bytes;
  foreach (masters[p])
    for (int n = 0; n < 16; n++) masters[p].submit(make_burst(p, 0, n % 8, 32'(n * 128), 1));
  wait_idle(50_000, "reads after reset");
  if (model.checked_bytes == compared) tb_fail("no read data was compared after the reset");
endtask
