// Bound checker for chw_axi_rd_split: AR entry, beat register and ARREADY
module chw_axi_rd_split_checker
  import chw_pkg::*;
  import chw_axi_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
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

bind chw_axi_rd_split chw_axi_rd_split_checker u_chw_axi_rd_split_checker (
    .clk            (clk),
    .rst_n          (rst_n),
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
