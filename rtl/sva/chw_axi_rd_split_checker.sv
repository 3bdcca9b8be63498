// Bound checker for chw_axi_rd_split: AR entry, beat register and ARREADY
module chw_axi_rd_split_checker
  import chw_pkg::*;
  import chw_axi_pkg::*;
#(
    parameter int SID_BITS = 2
) (
    input logic       clk,
    input logic       rst_n,
    input map_cfg_t   cfg_map,
    input logic       s_axi_arvalid,
    input logic       s_axi_arready,
    input logic       pending_valid_q,
    input axi_ax_t    pending_q,
    input logic       beat_valid,
    input logic       beat_insert,
    input logic       beat_ready,
    input axi_beat_t  beat,
    input logic [AXI_ADDR_BITS-1:0] beat_addr,
    input logic [2:0] beat_size,
    input line_halves_t beat_halves,
    input dram_line_t beat_dram_line,
    input logic       beat_decerr,
    input logic       more
);

  logic ready_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_live_q <= 1'b0;
    else ready_live_q <= 1'b1;
  end

  // ARREADY copies the pending entry's emptiness from the second cycle after
  // reset, so an AR is never taken while a burst waits there
  a_arready_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_live_q |-> s_axi_arready == !pending_valid_q);
  a_arready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_live_q |-> !s_axi_arready);

  // A waiting burst holds until the beat register takes it
  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_valid_q && !(beat_ready || !beat_valid) |=> pending_valid_q && $stable(
      pending_q
  ));
  a_pending_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_q |-> beat_valid);

  // The beat offered holds until it is taken
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ) && $stable(
      beat_dram_line
  ) && $stable(
      beat_decerr
  ));
  // The beat's DRAM line is the map of its own line. The AR port and the
  // held bursts go through two copies of the map, so a wrong select between
  // them would show here. A map write between the load and the check is
  // skipped, because the line was mapped with the earlier map.
  map_cfg_t load_map_q;
  dram_line_t ref_dram_line;
  logic ref_decerr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_map_q <= '0;
    else if (!beat_valid || beat_ready) load_map_q <= cfg_map;
  end

  // Reference map, written from the register description
  function automatic dram_line_t map_line(input map_cfg_t map, input axi_line_t line);
    logic [(1 << LINE_ADDR_SEL_BITS)-1:0] padded;
    dram_line_t mapped;
    padded = (1 << LINE_ADDR_SEL_BITS)'(line);
    for (int bit_index = 0; bit_index < LINE_ADDR_BITS; bit_index++) begin
      mapped[bit_index] = padded[map.sel[bit_index]];
    end
    for (int bank_bit = 0; bank_bit < BANK_BITS; bank_bit++) begin
      if (bank_bit < BA_BITS + SID_BITS) begin
        mapped.bank[bank_bit] = mapped.bank[bank_bit] ^ (^(mapped.row & map.xor_mask[bank_bit]));
      end else begin
        mapped.bank[bank_bit] = 1'b0;
      end
    end
    return mapped;
  endfunction

  function automatic logic map_decerr(input map_cfg_t map, input axi_line_t line);
    return ({1'b0, line} >= (AXI_LINE_BITS + 1)'(map.capacity_lines)) ||
        (map.train_row_en && map_line(map, line).row == map.train_row);
  endfunction

  assign ref_dram_line = map_line(cfg_map, beat.line);
  assign ref_decerr = map_decerr(cfg_map, beat.line);

  a_beat_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && cfg_map == load_map_q |->
      beat_dram_line == ref_dram_line && beat_decerr == ref_decerr);

  a_beat_insert :
  assert property (@(posedge clk) disable iff (!rst_n) beat_insert == (beat_valid && !beat_decerr));

  // The beats of a burst follow each other, first to last, with the same ID
  a_burst_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_ready && !beat.last |=> beat_valid && !beat.first && (beat.id == $past(
      beat.id
  )));
  a_burst_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_ready && beat.last |=> !beat_valid || beat.first);
  a_more_is_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) more == (beat_valid && !beat.last));

  // Halves under the beat's byte lanes, from its address up to the end of
  // its aligned size
  function automatic line_halves_t lane_halves(input logic [AXI_ADDR_BITS-1:0] addr,
                                               input logic [2:0] size);
    int first_byte;
    int last_byte;
    line_halves_t halves;
    first_byte = int'(addr[LINE_OFFSET_BITS-1:0]);
    last_byte = (first_byte & ~((1 << size) - 1)) + (1 << size) - 1;
    if (last_byte >= LINE_BYTES) last_byte = LINE_BYTES - 1;
    for (int half = 0; half < LINE_HALVES; half++) begin
      halves[half] = (first_byte < (half + 1) * BURST_BYTES) && (last_byte >= half * BURST_BYTES);
    end
    return halves;
  endfunction

  a_beat_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_halves == lane_halves(beat_addr, beat_size));

endmodule

bind chw_axi_rd_split chw_axi_rd_split_checker #(
    .SID_BITS(SID_BITS)
) u_chw_axi_rd_split_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_map        (cfg_map),
    .s_axi_arvalid  (s_axi_arvalid),
    .s_axi_arready  (s_axi_arready),
    .pending_valid_q(pending_valid_q),
    .pending_q      (pending_q),
    .beat_valid     (beat_valid),
    .beat_insert    (beat_insert),
    .beat_ready     (beat_ready),
    .beat           (beat),
    .beat_addr      (addr_q),
    .beat_size      (ctx_q.size),
    .beat_halves    (beat_halves),
    .beat_dram_line (beat_dram_line),
    .beat_decerr    (beat_decerr),
    .more           (more)
);
