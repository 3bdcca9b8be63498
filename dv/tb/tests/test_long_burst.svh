// INCR bursts past 64 beats

// INCR of the given beats at the largest size, or a random smaller one, that
// keeps it inside one 4 KB page of [base, base + pages * 4096)
function automatic axi_burst long_incr(int port, bit is_write, int beats,
                                       bit [AXI_ADDR_BITS-1:0] base, int pages);
  axi_burst b;
  int largest;
  int unsigned bytes;
  bit [AXI_ADDR_BITS-1:0] page;
  largest = 0;
  while ((beats << (largest + 1)) <= 4096 && largest < 6) largest++;
  b = make_burst(
      port,
      is_write,
      AXI_ID_BITS'($urandom_range(
          3
      )),
      0,
      beats - 1,
      $urandom_range(
          1
      ) ? largest : $urandom_range(
          largest)
  );
  bytes = b.total_bytes();
  page = base + AXI_ADDR_BITS'(4096 * $urandom_range(pages - 1));
  b.addr = page + AXI_ADDR_BITS'($urandom_range(4096 - bytes));
  if ($urandom_range(3) != 0) b.addr &= ~AXI_ADDR_BITS'(b.beat_bytes() - 1);
  if (is_write) b.fill_random($urandom_range(2) != 0);
  return b;
endfunction

// Writes and reads of 65 to 256 beats, the two ends included, over four
// 4 KB pages of every port with backpressure, then every page read back as
// one 256-beat burst of 16 bytes. The reference model checks every beat.
task automatic test_long_burst();
  int beats[$];
  int long_bursts;
  reset_dut();
  init_zeroed(4096);
  foreach (masters[p]) begin
    masters[p].set_backpressure(15, 70, 4, p % 2);
    masters[p].w_idle_pct = 20;
  end

  for (int n = 0; n < 8; n++) beats.push_back(n < 2 ? 65 + 191 * n : $urandom_range(65, 256));
  long_bursts = 0;
  foreach (beats[n]) begin
    foreach (masters[p]) begin
      masters[p].submit(long_incr(p, 1, beats[n], 32'h8000, 4));
      masters[p].submit(long_incr(p, 0, beats[(n+5)%beats.size()], 32'h8000, 4));
      long_bursts += 2;
    end
  end
  wait_idle(100_000, "long bursts");

  foreach (masters[p]) begin
    masters[p].set_backpressure(0, 100, 0, 0);
    for (int page = 0; page < 4; page++) begin
      masters[p].submit(make_burst(p, 0, AXI_ID_BITS'(page % 4), 32'h8000 + 32'(page * 4096), 255, 4
                        ));
      long_bursts++;
    end
  end
  wait_idle(50_000, "read back");
  $display("tb_hbmc: %0d bursts of 65 to 256 beats", long_bursts);
endtask
