// Deskew sweep of one PC. A sweep first tries the current codes in one
// window; if any group fails, a coarse grid of write and read codes finds a
// passing pair for each group. Then the write code is swept with each
// group's read code held at its pair, and the read code with the write codes
// at their new centres. Each step is one window; the centre of a group's eye
// is (first pass + last pass) >> 1. With DBI on in a direction, a wrong DBI
// sample inverts its whole byte, so that direction is swept twice: first T0,
// T1, T3 and T4 with T2 and T5 held at their pairs, then T2 and T5. We report
// once at the end: the codes of the groups that passed both sweeps are
// loaded, the others are reported failed and keep the codes the registers
// hold. A sweep needs the training row, or it fails at once.
module chw_train_sweep
  import chw_pkg::*;
  import chw_train_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [DELAY_CODE_BITS-1:0] low,
    input logic [DELAY_CODE_BITS-1:0] high,
    input logic [DELAY_CODE_BITS-1:0] step,
    input logic [DELAY_CODE_BITS-1:0] coarse,
    input logic [               23:0] interval,
    input logic                       row_enable,
    input logic                       wr_dbi,
    input logic                       rd_dbi,

    // Starts and reports
    input logic       start_request,
    input logic       report_block,
    input phy_delay_t csr_delay,

    // Window steps
    output logic         step_req,
    output group_codes_t step_wr_code,
    output group_codes_t step_rd_code,
    input  logic         step_done,
    input  logic         step_aborted,
    input  group_mask_t  step_pass,

    // Status and result
    output logic          busy,
    output logic          fail_status,
    output train_result_t result
);

  typedef logic [CODE_SUM_BITS-1:0] code_sum_t;

  // Settings for the step arithmetic, registered to keep the register
  // block's wires off it. Steps of zero would never end a sweep, so they
  // count as one.
  logic [DELAY_CODE_BITS-1:0] high_q;
  logic [DELAY_CODE_BITS-1:0] step_size;
  logic [DELAY_CODE_BITS-1:0] coarse_size;
  logic range_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
      step_size <= DELAY_CODE_BITS'(1);
      coarse_size <= DELAY_CODE_BITS'(1);
      range_empty <= 1'b0;
    end else begin
      high_q <= high;
      step_size <= (step == '0) ? DELAY_CODE_BITS'(1) : step;
      coarse_size <= (coarse == '0) ? DELAY_CODE_BITS'(1) : coarse;
      range_empty <= low > high;
    end
  end

  // State
  sweep_phase_e phase_q;
  sweep_phase_e phase_next;
  group_codes_t start_wr_q;
  group_codes_t start_rd_q;
  logic [DELAY_CODE_BITS-1:0] outer_q;
  logic [DELAY_CODE_BITS-1:0] inner_q;
  logic [DELAY_CODE_BITS-1:0] code_q;
  group_mask_t have_pair_q;
  group_codes_t pair_wr_q;
  group_codes_t pair_rd_q;
  logic wr_dbi_q;
  logic rd_dbi_q;
  group_mask_t seen_q;
  group_codes_t first_q;
  group_codes_t last_q;
  group_mask_t wr_ok_q;
  group_codes_t centre_wr_q;
  group_mask_t rd_ok_q;
  group_codes_t centre_rd_q;
  logic [ABORT_BITS-1:0] aborts_q;
  logic abandoned_q;
  train_kind_e abandon_kind_q;
  logic disabled_q;
  logic report_second_q;
  logic fail_status_q;
  logic [23:0] interval_count_q;
  train_result_t result_q;

  // Failures at the end of a sweep
  group_mask_t write_fail;
  group_mask_t read_fail;
  logic second_report;

  assign write_fail = ~wr_ok_q;
  assign read_fail = wr_ok_q & ~rd_ok_q;
  assign second_report = !(abandoned_q || disabled_q) && (write_fail != '0) && (read_fail != '0);

  // Starts
  logic periodic_due_q;
  logic start;

  logic runnable;

  assign runnable = row_enable;
  assign start = (phase_q == SWEEP_IDLE) && (start_request || periodic_due_q);

  // Step arithmetic
  code_sum_t code_next;
  code_sum_t inner_next;
  code_sum_t outer_next;
  logic code_last;
  logic inner_last;
  logic outer_last;

  assign code_next  = code_sum_t'(code_q) + code_sum_t'(step_size);
  assign inner_next = code_sum_t'(inner_q) + code_sum_t'(coarse_size);
  assign outer_next = code_sum_t'(outer_q) + code_sum_t'(coarse_size);
  assign code_last  = code_next > code_sum_t'(high_q);
  assign inner_last = inner_next > code_sum_t'(high_q);
  assign outer_last = outer_next > code_sum_t'(high_q);

  // Pass bookkeeping of the write and read sweeps
  group_mask_t counted;
  group_mask_t seen_d;
  group_codes_t first_d;
  group_codes_t last_d;
  group_codes_t centre_d;
  group_mask_t new_pair;
  logic evaluate;
  logic abandon;

  assign evaluate = step_done && !step_aborted;
  assign abandon  = step_done && step_aborted && (aborts_q == ABORT_BITS'(MAX_ABORTS - 1));
  assign new_pair = step_pass & ~have_pair_q;

  // Groups on the swept code in each pass
  group_mask_t swept;
  logic write_pass;
  logic read_pass;
  logic write_last_pass;
  logic read_last_pass;

  assign write_pass = phase_q inside {SWEEP_WRITE, SWEEP_WRITE_DBI};
  assign read_pass = phase_q inside {SWEEP_READ, SWEEP_READ_DBI};
  assign write_last_pass = (phase_q == SWEEP_WRITE_DBI) || (phase_q == SWEEP_WRITE && !wr_dbi_q);
  assign read_last_pass = (phase_q == SWEEP_READ_DBI) || (phase_q == SWEEP_READ && !rd_dbi_q);

  always_comb begin
    unique case (phase_q)
      SWEEP_WRITE: swept = wr_dbi_q ? ~DBI_GROUPS : '1;
      SWEEP_READ: swept = rd_dbi_q ? ~DBI_GROUPS : '1;
      SWEEP_WRITE_DBI, SWEEP_READ_DBI: swept = DBI_GROUPS;
      default: swept = '0;
    endcase
  end

  always_comb begin
    counted = '0;
    if (write_pass) counted = step_pass & have_pair_q & swept;
    if (read_pass) counted = step_pass & wr_ok_q & swept;
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      first_d[group] = (counted[group] && !seen_q[group]) ? code_q : first_q[group];
      last_d[group] = counted[group] ? code_q : last_q[group];
      centre_d[group] = DELAY_CODE_BITS'((code_sum_t'(first_d[group])
          + code_sum_t'(last_d[group])) >> 1);
    end
    seen_d = seen_q | counted;
  end

  // Next phase
  always_comb begin
    phase_next = phase_q;
    unique case (phase_q)
      SWEEP_IDLE: begin
        if (start) phase_next = runnable ? SWEEP_CHECK : SWEEP_REPORT;
      end
      SWEEP_CHECK: begin
        if (abandon) phase_next = SWEEP_REPORT;
        else if (evaluate) begin
          if (range_empty) phase_next = SWEEP_REPORT;
          else if (step_pass == '1) phase_next = SWEEP_WRITE;
          else phase_next = SWEEP_COARSE;
        end
      end
      SWEEP_COARSE: begin
        if (abandon) phase_next = SWEEP_REPORT;
        else if (evaluate) begin
          if ((have_pair_q | new_pair) == '1) phase_next = SWEEP_WRITE;
          else if (inner_last && outer_last) phase_next = SWEEP_WRITE;
        end
      end
      SWEEP_WRITE: begin
        if (abandon) phase_next = SWEEP_REPORT;
        else if (evaluate && code_last) phase_next = wr_dbi_q ? SWEEP_WRITE_DBI : SWEEP_READ;
      end
      SWEEP_WRITE_DBI: begin
        if (abandon) phase_next = SWEEP_REPORT;
        else if (evaluate && code_last) phase_next = SWEEP_READ;
      end
      SWEEP_READ: begin
        if (abandon) phase_next = SWEEP_REPORT;
        else if (evaluate && code_last) phase_next = rd_dbi_q ? SWEEP_READ_DBI : SWEEP_REPORT;
      end
      SWEEP_READ_DBI: begin
        if (abandon || (evaluate && code_last)) phase_next = SWEEP_REPORT;
      end
      SWEEP_REPORT: begin
        if (!report_block && (report_second_q || !second_report)) phase_next = SWEEP_IDLE;
      end
      default: phase_next = SWEEP_IDLE;
    endcase
  end

  // Reports. The first carries the loads and the write failures (or the
  // read failures when there are none); a second follows for read failures.
  train_result_t report_d;
  logic report_now;

  assign report_now = (phase_q == SWEEP_REPORT) && !report_block;

  always_comb begin
    report_d = '0;
    report_d.code = csr_delay;
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      if (rd_ok_q[group]) begin
        report_d.code.wr_code[group] = centre_wr_q[group];
        report_d.code.rd_code[group] = centre_rd_q[group];
      end
    end
    if (report_now) begin
      if (disabled_q) begin
        report_d.fail = 1'b1;
        report_d.fail_kind = TRAIN_KIND_WRITE;
      end else if (abandoned_q) begin
        report_d.fail = 1'b1;
        report_d.fail_kind = abandon_kind_q;
        report_d.fail_groups = '1;
      end else if (report_second_q) begin
        report_d.fail = 1'b1;
        report_d.fail_kind = TRAIN_KIND_READ;
        report_d.fail_groups = read_fail;
      end else begin
        report_d.load_wr = 1'b1;
        report_d.load_rd = 1'b1;
        if (write_fail != '0) begin
          report_d.fail = 1'b1;
          report_d.fail_kind = TRAIN_KIND_WRITE;
          report_d.fail_groups = write_fail;
        end else if (read_fail != '0) begin
          report_d.fail = 1'b1;
          report_d.fail_kind = TRAIN_KIND_READ;
          report_d.fail_groups = read_fail;
        end
      end
    end
  end

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= SWEEP_IDLE;
      start_wr_q <= '0;
      start_rd_q <= '0;
      outer_q <= '0;
      inner_q <= '0;
      code_q <= '0;
      have_pair_q <= '0;
      pair_wr_q <= '0;
      pair_rd_q <= '0;
      wr_dbi_q <= 1'b0;
      rd_dbi_q <= 1'b0;
      seen_q <= '0;
      first_q <= '0;
      last_q <= '0;
      wr_ok_q <= '0;
      centre_wr_q <= '0;
      rd_ok_q <= '0;
      centre_rd_q <= '0;
      aborts_q <= '0;
      abandoned_q <= 1'b0;
      abandon_kind_q <= TRAIN_KIND_WRITE;
      disabled_q <= 1'b0;
      report_second_q <= 1'b0;
      fail_status_q <= 1'b0;
      interval_count_q <= '0;
      periodic_due_q <= 1'b0;
      result_q <= '0;
    end else begin
      phase_q  <= phase_next;
      result_q <= report_now ? report_d : '0;

      // Start
      if (start) begin
        start_wr_q <= csr_delay.wr_code;
        start_rd_q <= csr_delay.rd_code;
        have_pair_q <= '0;
        wr_ok_q <= '0;
        rd_ok_q <= '0;
        aborts_q <= '0;
        abandoned_q <= 1'b0;
        disabled_q <= !runnable;
        report_second_q <= 1'b0;
        outer_q <= low;
        inner_q <= low;
        wr_dbi_q <= wr_dbi;
        rd_dbi_q <= rd_dbi;
      end

      // Aborted windows repeat their step
      if (step_done) begin
        if (step_aborted) aborts_q <= aborts_q + 1'b1;
        else aborts_q <= '0;
      end
      if (abandon) begin
        abandoned_q <= 1'b1;
        abandon_kind_q <= read_pass ? TRAIN_KIND_READ : TRAIN_KIND_WRITE;
      end

      // Current codes pass everywhere
      if (phase_q == SWEEP_CHECK && evaluate && step_pass == '1) begin
        have_pair_q <= '1;
        pair_wr_q   <= start_wr_q;
        pair_rd_q   <= start_rd_q;
      end

      // Coarse grid, write codes outer and read codes inner
      if (phase_q == SWEEP_COARSE && evaluate) begin
        have_pair_q <= have_pair_q | new_pair;
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          if (new_pair[group]) begin
            pair_wr_q[group] <= outer_q;
            pair_rd_q[group] <= inner_q;
          end
        end
        if (inner_last) begin
          inner_q <= low;
          outer_q <= outer_next[DELAY_CODE_BITS-1:0];
        end else begin
          inner_q <= inner_next[DELAY_CODE_BITS-1:0];
        end
      end

      // Write and read sweeps
      if ((write_pass || read_pass) && evaluate) begin
        seen_q  <= seen_d;
        first_q <= first_d;
        last_q  <= last_d;
        code_q  <= code_next[DELAY_CODE_BITS-1:0];
      end
      if (write_last_pass && evaluate && code_last) begin
        wr_ok_q <= have_pair_q & seen_d;
        centre_wr_q <= centre_d;
      end
      if (read_last_pass && evaluate && code_last) begin
        rd_ok_q <= wr_ok_q & seen_d;
        centre_rd_q <= centre_d;
      end

      // Each pass starts at LOW, and the DBI passes keep the first pass's
      // groups
      if (phase_next != phase_q) begin
        if (phase_next inside {SWEEP_WRITE, SWEEP_WRITE_DBI, SWEEP_READ, SWEEP_READ_DBI}) begin
          code_q <= low;
        end
        if (phase_next inside {SWEEP_WRITE, SWEEP_READ}) seen_q <= '0;
      end

      // End of the sweep
      if (report_now) begin
        report_second_q <= 1'b1;
        fail_status_q   <= disabled_q || abandoned_q || (rd_ok_q != '1);
      end
      // The interval compare is registered, so a periodic sweep starts in the
      // cycle after the count reaches DESKEW_INTERVAL
      periodic_due_q <= (phase_q == SWEEP_IDLE) && !start && (interval != '0) && runnable &&
          (interval_count_q >= interval);
      if (phase_q != SWEEP_IDLE || interval == '0 || !runnable) interval_count_q <= '0;
      else if (interval_count_q != '1) interval_count_q <= interval_count_q + 1'b1;
    end
  end

  // Window codes of the current step. Groups off the swept code stay at
  // their pair, or at the start codes without one.
  always_comb begin
    step_wr_code = start_wr_q;
    step_rd_code = start_rd_q;
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      unique case (phase_q)
        SWEEP_COARSE: begin
          step_wr_code[group] = outer_q;
          step_rd_code[group] = inner_q;
        end
        SWEEP_WRITE, SWEEP_WRITE_DBI: begin
          if (have_pair_q[group]) begin
            step_wr_code[group] = pair_wr_q[group];
            step_rd_code[group] = pair_rd_q[group];
          end
          if (swept[group]) step_wr_code[group] = code_q;
        end
        SWEEP_READ, SWEEP_READ_DBI: begin
          if (wr_ok_q[group]) step_wr_code[group] = centre_wr_q[group];
          if (have_pair_q[group]) step_rd_code[group] = pair_rd_q[group];
          if (swept[group]) step_rd_code[group] = code_q;
        end
        default: ;
      endcase
    end
  end

  assign step_req = phase_q inside {SWEEP_CHECK, SWEEP_COARSE, SWEEP_WRITE, SWEEP_WRITE_DBI,
      SWEEP_READ, SWEEP_READ_DBI};
  // Busy until the report has gone out, so the loaded codes are in place
  // when software sees the sweep end
  assign busy = (phase_q != SWEEP_IDLE) || result_q.load_wr || result_q.fail;
  assign fail_status = fail_status_q;
  assign result = result_q;

endmodule
