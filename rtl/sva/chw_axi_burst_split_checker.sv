// Bound checker for chw_axi_burst_split
module chw_axi_burst_split_checker
  import chw_pkg::*;
  import chw_axi_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      burst_valid,
    input logic      burst_pop,
    input logic [7:0] burst_len,
    input logic      beat_valid,
    input logic      beat_ready,
    input axi_beat_t beat
);

  logic fire;
  logic [7:0] beats_q;

  assign fire = beat_valid && beat_ready;

  // A held beat keeps its payload
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(beat))
  else $error("burst split: beat changed while held");

  // The burst leaves its FIFO with its last beat only
  a_pop_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_pop |-> burst_valid && fire && beat.last);

  // Beats taken since the first of the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_q <= '0;
    else if (fire) beats_q <= beat.last ? '0 : beats_q + 1'b1;
  end

  // AWLEN + 1 beats, the first flagged first
  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> (beat.first == (beats_q == '0)) && (beat.last == (beats_q == burst_len)))
  else $error("burst split: beat %0d of a burst of length %0d", beats_q, burst_len);

endmodule

bind chw_axi_burst_split chw_axi_burst_split_checker u_chw_axi_burst_split_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .burst_valid(burst_valid),
    .burst_pop  (burst_pop),
    .burst_len  (burst.len),
    .beat_valid (beat_valid),
    .beat_ready (beat_ready),
    .beat       (beat)
);
