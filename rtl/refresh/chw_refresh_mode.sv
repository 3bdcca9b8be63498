// Refresh mode of one channel. REFpb mode pays with REFpb rounds only where
// tREFI is above the round limit F of the live timing set. At or below F the
// rounds of both PCs and one REFab can take a whole tREFI, so we refresh as in
// REFab mode there. F is an upper bound on three times the refresh work of one
// tREFI charge and is summed over three registered stages. A commit that
// changes any input of the limit holds REFab mode until the sum has caught
// up, so that the choice never mixes the tREFI of one set with the limit of
// another.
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
  localparam int SUM_STAGES = 3;

  typedef logic [SUM_BITS-1:0] halves_t;

  // Inputs of the limit and of the choice
  typedef struct packed {
    logic [REFI_BITS-1:0]       refi;
    logic [CK_TIMER_BITS-1:0]   rrefd;
    logic [LONG_TIMER_BITS-1:0] rfcpb;
    logic [LONG_TIMER_BITS-1:0] rfcab;
    logic [CK_TIMER_BITS-1:0]   wl;
    logic [HALF_TIMER_BITS-1:0] ras_h;
    logic [HALF_TIMER_BITS-1:0] wr_h;
    logic [HALF_TIMER_BITS-1:0] rp_h;
  } limit_inputs_t;

  limit_inputs_t limit_inputs;
  limit_inputs_t limit_inputs_q;
  logic limit_inputs_changed;
  logic [1:0] settle_count_q;

  assign limit_inputs = '{
          refi: cfg_timing.refi,
          rrefd: cfg_timing.rrefd,
          rfcpb: cfg_timing.rfcpb,
          rfcab: cfg_timing.rfcab,
          wl: cfg_timing.wl,
          ras_h: cfg_timing.ras_h,
          wr_h: cfg_timing.wr_h,
          rp_h: cfg_timing.rp_h
      };
  assign limit_inputs_changed = (limit_inputs != limit_inputs_q);

  // Commit settle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_inputs_q <= '0;
      settle_count_q <= 2'(SUM_STAGES);
    end else begin
      limit_inputs_q <= limit_inputs;
      if (limit_inputs_changed) begin
        settle_count_q <= 2'(SUM_STAGES);
      end else if (settle_count_q != '0) begin
        settle_count_q <= settle_count_q - 2'd1;
      end
    end
  end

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
      per_bank_rounds_q <= per_bank && !limit_inputs_changed && (settle_count_q == '0) &&
          (2 * halves_t'(cfg_timing.refi) > limit_q);
    end
  end

  assign per_bank_rounds = per_bank_rounds_q;

endmodule
