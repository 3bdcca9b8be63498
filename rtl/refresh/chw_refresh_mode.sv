// Refresh mode of one channel. REFpb mode pays with REFpb rounds only where
// tREFI is above the round limit F of the live timing set. At or below F the
// rounds of both PCs and one REFab can take a whole tREFI, so we refresh as in
// REFab mode there. F is an upper bound on three times the refresh work of one
// tREFI charge and is summed over four registered stages, which is harmless
// because the timing set changes only at a commit.
module chw_refresh_mode
  import chw_pkg::*;
#(
    parameter int SID_BITS        = 2,
    parameter int SPLIT_MARGIN_CK = (64 << SID_BITS) + 31
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the refresh and row timings enter the limit
    input timing_t cfg_timing,
    // verilator lint_on UNUSEDSIGNAL
    input logic    per_bank,

    output logic per_bank_rounds
);

  localparam int NUM_SIDS = 1 << SID_BITS;
  localparam int SUM_BITS = 19;

  typedef logic [SUM_BITS-1:0] halves_t;

  // Terms in half CK
  halves_t write_close_h;
  halves_t gap_next;
  halves_t close_next;

  assign write_close_h = 2 * (halves_t'(cfg_timing.wl) + 2) + halves_t'(cfg_timing.wr_h);
  assign close_next = (halves_t'(cfg_timing.ras_h) > write_close_h) ?
      halves_t'(cfg_timing.ras_h) : write_close_h;
  assign gap_next = (halves_t'(cfg_timing.rfcpb) > 2 * halves_t'(cfg_timing.rrefd)) ?
      2 * halves_t'(cfg_timing.rfcpb) - 4 * halves_t'(cfg_timing.rrefd) : '0;

  // Sum stages
  halves_t slots_q;
  halves_t gap_q;
  halves_t close_q;
  halves_t fixed_q;
  halves_t rounds_q;
  halves_t rest_q;
  halves_t limit_q;
  logic per_bank_rounds_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= '0;
      gap_q <= '0;
      close_q <= '0;
      fixed_q <= '0;
      rounds_q <= '0;
      rest_q <= '0;
      limit_q <= '0;
      per_bank_rounds_q <= 1'b0;
    end else begin
      slots_q <= halves_t'(cfg_timing.rrefd) * halves_t'(2 * 2 * BANKS_PER_SID * NUM_SIDS);
      gap_q <= gap_next;
      close_q <= close_next;
      fixed_q <= 2 * halves_t'(cfg_timing.rfcpb) + halves_t'(cfg_timing.rp_h) +
          2 * halves_t'(cfg_timing.rfcab) + halves_t'(2 * SPLIT_MARGIN_CK);
      rounds_q <= slots_q + gap_q * halves_t'(NUM_SIDS - 1);
      rest_q <= close_q + fixed_q;
      limit_q <= rounds_q + rest_q;
      per_bank_rounds_q <= per_bank && (2 * halves_t'(cfg_timing.refi) > limit_q);
    end
  end

  assign per_bank_rounds = per_bank_rounds_q;

endmodule
