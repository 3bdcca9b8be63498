// WDQS-to-CK alignment of one channel. We ask the reconfiguration lane to
// set WDQS2CK, run WDQS on both PCs and step each PC's WDQS code upward. At
// every step the DERR bits of a number of cycles are counted after a settling
// time, and the step reads Early when more than half of them are high. A PC
// walks on through Late codes until it has seen an Early one and stops at the
// first Late code after that, so any LOW finds an edge; it fails only when
// the next code would pass HIGH. WDQS runs in whole cycles until both PCs
// have stopped, so the pulse count is even. Then WDQS2CK is cleared, and
// after SETTLE more cycles, so that no late DERR sample is taken for an
// error, the trained codes are reported.
module chw_train_wdqs
  import chw_pkg::*;
  import chw_train_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [DELAY_CODE_BITS-1:0] low,
    input logic [DELAY_CODE_BITS-1:0] high,
    input logic [DELAY_CODE_BITS-1:0] step,
    input logic [                7:0] settle,
    input logic [                7:0] samples,

    // Start
    input logic start_request,
    input logic start_allowed,

    // MR8 through the reconfiguration lane
    output logic mr8_req,
    output logic mr8_wdqs2ck,
    input  logic mr8_ack,

    // PHY
    input  logic       [   CK_PER_CYCLE-1:0] phy_derr   [2],
    input  phy_delay_t                       csr_delay  [2],
    output logic       [   CK_PER_CYCLE-1:0] wdqs_run,
    output logic       [DELAY_CODE_BITS-1:0] wdqs_code  [2],
    output logic                             codes_apply,

    // Status and results
    output logic                busy,
    output logic                running,
    output logic                reporting,
    output logic          [1:0] fail_status,
    output train_result_t       result     [2]
);

  typedef logic [CODE_SUM_BITS-1:0] code_sum_t;
  typedef logic [DERR_COUNT_BITS-1:0] count_t;

  // Steps of zero would never end the sweep, so they count as one
  logic [DELAY_CODE_BITS-1:0] step_size;
  logic [7:0] sample_cycles;
  count_t sample_bits;

  assign step_size = (step == '0) ? DELAY_CODE_BITS'(1) : step;
  assign sample_cycles = (samples == '0) ? 8'd1 : samples;

  // State
  align_state_e state_q;
  align_state_e state_next;
  logic [7:0] timer_q;
  logic mr8_req_q;
  logic [CK_PER_CYCLE-1:0] derr_q[2];
  count_t count_q[2];
  count_t count_next[2];
  logic [DELAY_CODE_BITS-1:0] code_q[2];
  logic [1:0] searching_q;
  logic [1:0] early_seen_q;
  logic [1:0] found_q;
  logic [1:0] fail_q;
  train_result_t result_q[2];

  // Per-PC step decisions, one cycle after the last sample
  logic [1:0] early;
  logic [1:0] stop_found;
  logic [1:0] stop_failed;
  logic [1:0] searching_next;
  logic [DELAY_CODE_BITS-1:0] code_advance[2];
  logic last_sample;
  logic decide;

  assign last_sample = (state_q == ALIGN_SAMPLE) && (timer_q == 8'd1);
  assign decide = (state_q == ALIGN_DECIDE);

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      code_sum_t next_code;
      count_next[pc] = count_q[pc] + count_t'(derr_q[pc][0]) + count_t'(derr_q[pc][1])
          + count_t'(derr_q[pc][2]);
      early[pc] = {count_q[pc], 1'b0} > {1'b0, sample_bits};
      next_code = code_sum_t'(code_q[pc]) + code_sum_t'(step_size);
      code_advance[pc] = next_code[DELAY_CODE_BITS-1:0];
      stop_found[pc] = searching_q[pc] && !early[pc] && early_seen_q[pc];
      stop_failed[pc] = searching_q[pc] && !stop_found[pc] && (next_code > code_sum_t'(high));
      searching_next[pc] = searching_q[pc] && !(decide && (stop_found[pc] || stop_failed[pc]));
    end
  end

  // Next state
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ALIGN_IDLE: if (start_request) state_next = ALIGN_WAIT;
      ALIGN_WAIT: if (start_allowed) state_next = ALIGN_SET;
      ALIGN_SET: begin
        if (mr8_ack) state_next = (low > high) ? ALIGN_CLEAR : ALIGN_SETTLE;
      end
      ALIGN_SETTLE: if (timer_q == '0) state_next = ALIGN_SAMPLE;
      ALIGN_SAMPLE: if (last_sample) state_next = ALIGN_DECIDE;
      ALIGN_DECIDE: state_next = (searching_next == '0) ? ALIGN_CLEAR : ALIGN_SETTLE;
      ALIGN_CLEAR: if (mr8_ack) state_next = ALIGN_TAIL;
      ALIGN_TAIL: if (timer_q == '0) state_next = ALIGN_REPORT;
      ALIGN_REPORT: state_next = ALIGN_IDLE;
      default: state_next = ALIGN_IDLE;
    endcase
  end

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ALIGN_IDLE;
      timer_q <= '0;
      sample_bits <= '0;
      mr8_req_q <= 1'b0;
      derr_q <= '{default: '0};
      count_q <= '{default: '0};
      code_q <= '{default: '0};
      searching_q <= '0;
      early_seen_q <= '0;
      found_q <= '0;
      fail_q <= '0;
      result_q[0] <= '0;
      result_q[1] <= '0;
    end else begin
      state_q <= state_next;
      derr_q <= phy_derr;
      sample_bits <= count_t'(sample_cycles) + (count_t'(sample_cycles) << 1);

      // MR8 requests, each dropped at its acknowledge
      if (state_next inside {ALIGN_SET, ALIGN_CLEAR} && state_next != state_q) mr8_req_q <= 1'b1;
      else if (mr8_ack) mr8_req_q <= 1'b0;

      // First step
      if (state_q == ALIGN_SET && state_next == ALIGN_SETTLE) begin
        code_q <= '{default: low};
        searching_q <= 2'b11;
        early_seen_q <= '0;
        found_q <= '0;
        timer_q <= settle;
      end else if (state_q == ALIGN_SET && state_next == ALIGN_CLEAR) begin
        searching_q <= '0;
        found_q <= '0;
      end

      // Settling and sampling
      if (state_q == ALIGN_SETTLE) begin
        if (timer_q != '0) timer_q <= timer_q - 1'b1;
        else timer_q <= sample_cycles;
        count_q <= '{default: '0};
      end
      if (state_q == ALIGN_SAMPLE) begin
        count_q <= count_next;
        if (!last_sample) timer_q <= timer_q - 1'b1;
        else timer_q <= settle;
      end
      if (state_q == ALIGN_CLEAR) timer_q <= settle;
      if (state_q == ALIGN_TAIL && timer_q != '0) timer_q <= timer_q - 1'b1;

      // Step decisions
      if (decide) begin
        searching_q <= searching_next;
        for (int pc = 0; pc < 2; pc++) begin
          if (searching_q[pc] && early[pc]) early_seen_q[pc] <= 1'b1;
          if (stop_found[pc]) found_q[pc] <= 1'b1;
          if (searching_q[pc] && !stop_found[pc] && !stop_failed[pc]) begin
            code_q[pc] <= code_advance[pc];
          end
        end
      end

      // Results
      for (int pc = 0; pc < 2; pc++) begin
        result_q[pc] <= '0;
        if (state_q == ALIGN_REPORT) begin
          result_q[pc].code <= csr_delay[pc];
          result_q[pc].code.wdqs_code <= code_q[pc];
          result_q[pc].load_wdqs <= found_q[pc];
          result_q[pc].fail <= !found_q[pc];
          result_q[pc].fail_kind <= TRAIN_KIND_WDQS;
        end
      end
      if (state_q == ALIGN_REPORT) fail_q <= ~found_q;
    end
  end

  assign mr8_req = mr8_req_q;
  assign mr8_wdqs2ck = (state_q == ALIGN_SET);
  assign wdqs_run = (state_q inside {ALIGN_SETTLE, ALIGN_SAMPLE, ALIGN_DECIDE}) ? '1 : '0;
  assign wdqs_code[0] = code_q[0];
  assign wdqs_code[1] = code_q[1];
  assign codes_apply = state_q inside {ALIGN_SETTLE, ALIGN_SAMPLE, ALIGN_DECIDE, ALIGN_CLEAR};
  assign busy = (state_q != ALIGN_IDLE) || result_q[0].load_wdqs || result_q[0].fail;
  assign running = !(state_q inside {ALIGN_IDLE, ALIGN_WAIT});
  assign reporting = (state_q == ALIGN_REPORT);
  assign fail_status = fail_q;
  assign result[0] = result_q[0];
  assign result[1] = result_q[1];

endmodule
