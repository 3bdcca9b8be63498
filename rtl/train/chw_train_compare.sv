// Compares a training read burst with its pattern in three registered
// stages: capture, a mismatch flag per pin over the eight UI, and the OR of
// each deskew group's pins. The ECC pins count only with host ECC on.
module chw_train_compare
  import chw_pkg::*;
  import chw_dp_pkg::*;
  import chw_train_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ecc_check,
    input  logic        in_valid,
    input  logic        in_pattern_b,
    input  burst_dq_t   in_data,
    input  burst_ecc_t  in_ecc,
    output logic        out_valid,
    output logic        out_pattern_b,
    output group_mask_t out_fail
);

  localparam burst_t PATTERN_A = train_pattern(1'b0);

  // Capture
  logic   capture_valid_q;
  logic   capture_pattern_b_q;
  burst_t capture_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) capture_valid_q <= 1'b0;
    else capture_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      capture_pattern_b_q <= in_pattern_b;
      capture_q.dq <= in_data;
      capture_q.ecc <= in_ecc;
    end
  end

  // Pin mismatches
  logic pin_valid_q;
  logic pin_pattern_b_q;
  logic [DQ_BITS-1:0] dq_error_d;
  logic [ECC_BITS-1:0] ecc_error_d;
  logic [DQ_BITS-1:0] dq_error_q;
  logic [ECC_BITS-1:0] ecc_error_q;

  always_comb begin
    dq_error_d  = '0;
    ecc_error_d = '0;
    for (int ui = 0; ui < BURST_UI; ui++) begin
      dq_error_d |= capture_q.dq[ui] ^ PATTERN_A.dq[ui] ^ {DQ_BITS{capture_pattern_b_q}};
      ecc_error_d |= capture_q.ecc[ui] ^ PATTERN_A.ecc[ui] ^ {ECC_BITS{capture_pattern_b_q}};
    end
    // The ECC pins carry the pattern only with host ECC on
    if (!ecc_check) ecc_error_d = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pin_valid_q <= 1'b0;
    else pin_valid_q <= capture_valid_q;
  end

  always_ff @(posedge clk) begin
    if (capture_valid_q) begin
      pin_pattern_b_q <= capture_pattern_b_q;
      dq_error_q <= dq_error_d;
      ecc_error_q <= ecc_error_d;
    end
  end

  // Groups
  group_mask_t group_fail_d;
  group_mask_t group_fail_q;
  logic group_valid_q;
  logic group_pattern_b_q;

  always_comb begin
    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      group_fail_d[group] = |(dq_error_q & GROUP_DQ[group]) || |(ecc_error_q & GROUP_ECC[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_valid_q <= 1'b0;
    else group_valid_q <= pin_valid_q;
  end

  always_ff @(posedge clk) begin
    if (pin_valid_q) begin
      group_pattern_b_q <= pin_pattern_b_q;
      group_fail_q <= group_fail_d;
    end
  end

  assign out_valid = group_valid_q;
  assign out_pattern_b = group_pattern_b_q;
  assign out_fail = group_fail_q;

endmodule
