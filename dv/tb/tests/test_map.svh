// Programmed address maps

// A random permutation of the line-address bits onto the DRAM line-address
// bits that the build has, and a random row mask on every bank and SID bit
function automatic void random_map(hbmc_addr_map map);
  int positions[$];
  int sources  [$];
  for (int k = 0; k < LINE_ADDR_BITS; k++) begin
    int sid = k - COL_PAIR_BITS - BA_BITS;
    if (sid >= map.sid_bits && sid < MAX_SID_BITS) continue;
    positions.push_back(k);
  end
  for (int k = 0; k < map.line_bits; k++) sources.push_back(k);
  sources.shuffle();
  foreach (map.sel[k]) map.sel[k] = 0;
  foreach (positions[i]) map.sel[positions[i]] = sources[i];
  for (int b = 0; b < BANK_BITS; b++)
  map.xor_mask[b] = (b < BA_BITS + map.sid_bits) ? ROW_BITS'($urandom()) : '0;
endfunction

task automatic write_map(int port, hbmc_addr_map map);
  for (int n = 0; n < 7; n++) begin
    bit [31:0] value;
    value = 0;
    for (int k = 0; k < 4; k++) if (4 * n + k < LINE_ADDR_BITS) value[8*k+:5] = 5'(map.sel[4*n+k]);
    apb.write(reg_port(port, PORT_MAP_SEL + 4 * n), value);
  end
  for (int b = 0; b < BANK_BITS; b++)
    apb.write(reg_port(port, PORT_MAP_XOR + 4 * b), 32'(map.xor_mask[b]));
endtask

function automatic longint unsigned landing_key(int port, dram_line_t line);
  return (longint'(port) << LINE_ADDR_BITS) | longint'(line);
endfunction

// The first written byte that the channel model's storage does not hold,
// as a message, or an empty string
task automatic first_stored_mismatch(longint unsigned written[$], int written_port[$],
                                     output string message);
  message = "";
  foreach (written[n]) begin
    int p;
    dram_line_t line;
    logic [BURST_UI*DQ_BITS-1:0] data;
    logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
    p = written_port[n];
    line = model.maps[p].map_line(written[n] >> LINE_OFFSET_BITS);
    for (int half = 0; half < 2; half++) begin
      channels[p/2].read_burst(p % 2, line.bank, line.row, 2 * line.col_pair + half, data, ecc);
      for (int k = 0; k < BURST_BYTES; k++) begin
        byte unsigned value;
        longint unsigned addr;
        addr = written[n] + half * BURST_BYTES + k;
        if (model.byte_known(p, addr, value) && data[8*k+:8] !== value) begin
          message = $sformatf(
              "port %0d line %h: bank %0d row %0d col %0d holds %h at byte %0d, expected %h",
              p,
              written[n],
              line.bank,
              line.row,
              2 * line.col_pair + half,
              data[8*k+:8],
              k,
              value
          );
          return;
        end
      end
    end
  end
endtask

// Every port gets its own random map. Full-line INCR writes of up to four
// lines, aligned so that none crosses 4 KB, go to random lines over the whole capacity, then every line
// is read back. The reference model maps each line itself, each RD and WR on
// the command bus must land on a DRAM line that one of those accesses maps
// to, and each written line is found in the channel model's storage at its
// mapped bank, row and column.
task automatic test_map_hash();
  hbmc_addr_map map;
  bit expected[longint unsigned];
  longint unsigned written[$];
  int written_port[$];
  int lines_per_port;
  int commands;
  int waited;
  string mismatch;
  bit [31:0] status;
  lines_per_port = 96;
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_map(model.maps[p]);
    write_map(p, model.maps[p]);
  end
  init_zeroed(model.maps[0].capacity_lines);
  apb.read(REG_MAP_STATUS, status);
  if (status != 0) tb_fail($sformatf("MAP_STATUS %h after legal maps", status));

  // Writes, then reads of the same lines in another order
  foreach (masters[p]) masters[p].set_backpressure(10, 80, 3, p % 2);
  for (int p = 0; p < NUM_PORTS; p++) begin
    axi_burst bursts[$];
    map = model.maps[p];
    for (int n = 0; n < lines_per_port / 4; n++) begin
      longint unsigned line;
      int len;
      len  = $urandom_range(3);
      line = ({$urandom(), $urandom()} % map.capacity_lines) & ~longint'(3);
      for (int k = 0; k <= len; k++) begin
        expected[landing_key(p, map.map_line(line+k))] = 1;
        written.push_back((line + k) << LINE_OFFSET_BITS);
        written_port.push_back(p);
      end
      bursts.push_back(
          make_burst(p, 1, AXI_ID_BITS'(n % 8), AXI_ADDR_BITS'(line << LINE_OFFSET_BITS), 8'(len)));
    end
    foreach (bursts[k]) masters[p].submit(bursts[k]);
    bursts.shuffle();
    foreach (bursts[k])
    masters[p].submit(make_burst(p, 0, AXI_ID_BITS'(8 + k % 8), bursts[k].addr, bursts[k].len));
  end
  wait_idle(60_000, "mapped traffic");

  // Every column command on a line of the traffic
  commands = 0;
  foreach (decoders[c]) begin
    row_t open_row[2][MAX_BANKS];
    foreach (decoders[c].log[k]) begin
      cmd_entry_t e;
      dram_line_t line;
      e = decoders[c].log[k];
      if (e.kind == DEC_ACT) open_row[e.pc][e.bank] = e.row;
      if (e.kind != DEC_RD && e.kind != DEC_WR) continue;
      line.row = open_row[e.pc][e.bank];
      line.bank = e.bank;
      line.col_pair = COL_PAIR_BITS'(e.col >> 1);
      commands++;
      if (!expected.exists(landing_key(2 * c + e.pc, line)))
        tb_fail($sformatf(
                "%s on channel %0d PC%0d bank %0d row %0d col %0d, a line no access maps to",
                e.kind.name(),
                c,
                e.pc,
                e.bank,
                line.row,
                e.col
                ));
    end
  end
  if (commands < 2 * lines_per_port * NUM_PORTS)
    tb_fail($sformatf(
            "only %0d RD and WR commands for %0d lines", commands, lines_per_port * NUM_PORTS));

  // Stored data at each written line's mapped place. B answers a posted
  // write, so the last writes can still be on their way to the DRAM when the
  // ports turn idle. Poll for a while before reporting.
  waited = 0;
  forever begin
    first_stored_mismatch(written, written_port, mismatch);
    if (mismatch == "" || waited >= 2_000) break;
    repeat (16) @(posedge clk);
    waited += 16;
  end
  if (mismatch != "") tb_fail(mismatch);
  $display("tb_hbmc: %0d column commands and %0d written lines checked against the maps, %0d cycles after the ports turned idle",
           commands, written.size(), waited);
endtask
