// Reset in the middle of traffic, then accesses in the first cycle after it

task automatic test_reset();
  axi_burst first[$];
  bit [31:0] id_value;
  bit id_error;
  reset_dut();
  init_controller(0, 2048);
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 4, p % 2);
  foreach (masters[p])
    for (int n = 0; n < 64; n++) masters[p].submit(make_burst(p, 1, n % 8, 32'(n * 128), 1));
  wait_idle(50_000);
  random_traffic(200, 0, 2048 * LINE_BYTES, 50, 8, 16);
  repeat ($urandom_range(800, 300)) @(posedge clk);

  // Assert reset between clock edges, with bursts open on every port
  #(CLOCK_PERIOD / 3);
  rst_n = 1'b0;
  hold_reset();
  drop_unsent_bursts();

  // Requests presented from the first cycle after the release
  first = submit_first_bursts(32'h40, 1, 2);
  @(negedge clk);
  rst_n = 1'b1;
  apb.transfer(0, REG_ID, 0, 0, id_value, id_error);
  if (id_value != ID_RESET || id_error)
    tb_fail($sformatf("APB read in the first cycle after reset: %h, PSLVERR %0d", id_value, id_error
            ));

  // Registers are back at their defaults, so initialize again
  init_after_reset(first);

  // Traffic runs normally again
  foreach (masters[p])
    for (int n = 0; n < 32; n++) masters[p].submit(make_burst(p, 1, n % 8, 32'(n * 128), 1));
  wait_idle(50_000);
  foreach (masters[p])
    for (int n = 0; n < 32; n++) masters[p].submit(make_burst(p, 0, n % 8, 32'(n * 128), 1));
  wait_idle(50_000);
endtask
