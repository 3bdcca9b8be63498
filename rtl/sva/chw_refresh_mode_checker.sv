// Bound checker for chw_refresh_mode
module chw_refresh_mode_checker
  import chw_pkg::*;
#(
    parameter int SID_BITS        = 2,
    parameter int SPLIT_MARGIN_CK = (64 << SID_BITS) + 31,
    parameter int LIMIT_BITS      = 19
) (
    input logic                  clk,
    input logic                  rst_n,
    input timing_t               cfg_timing,
    input logic                  per_bank,
    input logic                  per_bank_rounds,
    input logic [LIMIT_BITS-1:0] limit_q
);

  localparam int NUM_SIDS = 1 << SID_BITS;

  // Round limit F in half CK, from the timing set
  function automatic int limit_halves(input timing_t t);
    int gap;
    int close;
    gap = int'(t.rfcpb) - 2 * int'(t.rrefd);
    if (gap < 0) gap = 0;
    close = 2 * (int'(t.wl) + 2) + int'(t.wr_h);
    if (int'(t.ras_h) > close) close = int'(t.ras_h);
    return 2 * (2 * BANKS_PER_SID * NUM_SIDS * int'(t.rrefd) + (NUM_SIDS - 1) * gap +
                int'(t.rfcpb) + int'(t.rfcab) + SPLIT_MARGIN_CK) + close + int'(t.rp_h);
  endfunction

  // The choice in a cycle compares the live tREFI with a limit summed from
  // the inputs of LIMIT_STAGES cycles earlier, so it is checked against one
  // snapshot of the timing set wherever the inputs of the limit have held
  // that long. In the cycles between, the specification allows the mix.
  localparam int LIMIT_STAGES = 3;

  function automatic logic limit_inputs_equal(input timing_t a, input timing_t b);
    return a.refi == b.refi && a.rrefd == b.rrefd && a.rfcpb == b.rfcpb && a.rfcab == b.rfcab &&
        a.wl == b.wl && a.ras_h == b.ras_h && a.wr_h == b.wr_h && a.rp_h == b.rp_h;
  endfunction

  // Our own copy of the limit, delayed as the sum stages delay it
  int      limit_d_q  [LIMIT_STAGES];
  int      cycles_q;
  int      stable_q;
  timing_t timing_q;
  logic    expected_q;
  logic    checked_q;
  logic    settled;
  int      limit_now;

  assign limit_now = limit_halves(cfg_timing);
  assign settled = (stable_q >= LIMIT_STAGES - 1) && limit_inputs_equal(cfg_timing, timing_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LIMIT_STAGES; stage++) limit_d_q[stage] <= 0;
      cycles_q   <= 0;
      stable_q   <= 0;
      timing_q   <= '0;
      expected_q <= 1'b0;
      checked_q  <= 1'b0;
    end else begin
      limit_d_q[0] <= limit_now;
      for (int stage = 1; stage < LIMIT_STAGES; stage++) limit_d_q[stage] <= limit_d_q[stage-1];
      if (cycles_q <= LIMIT_STAGES) cycles_q <= cycles_q + 1;
      timing_q <= cfg_timing;
      if (!limit_inputs_equal(cfg_timing, timing_q)) stable_q <= 0;
      else if (stable_q < LIMIT_STAGES) stable_q <= stable_q + 1;
      expected_q <= per_bank && (2 * int'(cfg_timing.refi) > limit_now);
      checked_q  <= settled;
    end
  end

  a_limit_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles_q >= LIMIT_STAGES |-> int'(limit_q) == limit_d_q[LIMIT_STAGES-1])
  else $error("round limit %0d half CK, %0d by the formula", limit_q,
              limit_d_q[LIMIT_STAGES-1]);

  a_rounds_above_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles_q > LIMIT_STAGES && checked_q |-> per_bank_rounds == expected_q)
  else $error("REFpb rounds %0d at tREFI %0d CK against a round limit of %0d half CK",
              per_bank_rounds, $past(cfg_timing.refi), $past(limit_now));

  a_rounds_only_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) per_bank_rounds |-> $past(per_bank))
  else $error("REFpb rounds outside REFpb mode");

  c_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      cycles_q > LIMIT_STAGES && checked_q && per_bank && !per_bank_rounds);

endmodule

bind chw_refresh_mode chw_refresh_mode_checker #(
    .SID_BITS       (SID_BITS),
    .SPLIT_MARGIN_CK(SPLIT_MARGIN_CK),
    .LIMIT_BITS     (SUM_BITS)
) u_chw_refresh_mode_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_timing     (cfg_timing),
    .per_bank       (per_bank),
    .per_bank_rounds(per_bank_rounds),
    .limit_q        (limit_q)
);
