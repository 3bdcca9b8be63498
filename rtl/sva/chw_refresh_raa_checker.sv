// Bound checker for chw_refresh_raa
module chw_refresh_raa_checker
  import chw_pkg::*;
  import chw_refresh_pkg::*;
#(
    parameter  int SID_BITS  = 2,
    localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            count_enable,
    input logic                            rfm_recognized,
    input raa_thresholds_t                 thresholds,
    input refresh_grant_t                  row_grant,
    input logic                            raa_clear,
    input raa_t            [NUM_BANKS-1:0] raa_q,
    input logic            [NUM_BANKS-1:0] above_imt_q,
    input logic            [NUM_BANKS-1:0] at_mmt_q,
    input logic                            raa_zero
);

  raa_t imt_q;
  raa_t mmt_q;
  raa_t [NUM_BANKS-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imt_q <= '0;
      mmt_q <= '0;
    end else begin
      imt_q <= thresholds.imt;
      mmt_q <= thresholds.mmt;
    end
  end

  // Each counter's next value from its present one: ACT adds one, REF
  // subtracts RAA_CNT_DEC and a recognized RFM subtracts RAAIMT, both with a
  // floor of zero. The step is checked rather than a count of our own, so
  // that a testbench may load the counters by backdoor. Only the named bank
  // steps unless the command is an all-bank one, so the others are copied
  // as a whole vector.
  function automatic raa_t stepped(input raa_t count, input int delta);
    int value;
    value = int'(count) + delta;
    if (value < 0) value = 0;
    if (value > int'({RAA_BITS{1'b1}})) value = int'({RAA_BITS{1'b1}});
    return raa_t'(value);
  endfunction

  logic bank_named;

  assign bank_named = int'(row_grant.bank) < NUM_BANKS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else if (!count_enable || raa_clear) begin
      expected_q <= '0;
    end else begin
      expected_q <= raa_q;
      if (row_grant.valid) begin
        case (row_grant.cmd)
          ROW_ACT: begin
            if (bank_named) expected_q[row_grant.bank] <= stepped(raa_q[row_grant.bank], 1);
          end
          ROW_REFPB: begin
            if (bank_named) begin
              expected_q[row_grant.bank] <=
                  stepped(raa_q[row_grant.bank], -int'(thresholds.dec));
            end
          end
          ROW_REFAB: begin
            for (int bank = 0; bank < NUM_BANKS; bank++) begin
              expected_q[bank] <= stepped(raa_q[bank], -int'(thresholds.dec));
            end
          end
          ROW_RFMPB: begin
            if (rfm_recognized && bank_named) begin
              expected_q[row_grant.bank] <=
                  stepped(raa_q[row_grant.bank], -int'(thresholds.imt));
            end
          end
          ROW_RFMAB: begin
            if (rfm_recognized) begin
              for (int bank = 0; bank < NUM_BANKS; bank++) begin
                expected_q[bank] <= stepped(raa_q[bank], -int'(thresholds.imt));
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Flags from the counters and the thresholds of the cycle before
  logic [NUM_BANKS-1:0] above_imt_expected;
  logic [NUM_BANKS-1:0] at_mmt_expected;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      above_imt_expected[bank] = raa_q[bank] != '0 && raa_q[bank] >= imt_q;
      at_mmt_expected[bank] = raa_q[bank] != '0 && raa_q[bank] >= mmt_q;
    end
  end

  // One property checks every bank, and its report names each bank that
  // failed in the sampled values. The loop index and the copies are static
  // because an action block cannot declare them.
  int report_bank;
  raa_t [NUM_BANKS-1:0] report_raa;
  raa_t [NUM_BANKS-1:0] report_expected;

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) raa_q == expected_q)
  else begin
    report_raa = $sampled(raa_q);
    report_expected = $sampled(expected_q);
    for (report_bank = 0; report_bank < NUM_BANKS; report_bank++) begin
      if (report_raa[report_bank] !== report_expected[report_bank]) begin
        $error("RAA of bank %0d is %0d, expected %0d", report_bank, raa_q[report_bank],
               expected_q[report_bank]);
      end
    end
  end

  a_above_imt :
  assert property (@(posedge clk) disable iff (!rst_n) above_imt_q == above_imt_expected);

  a_at_mmt :
  assert property (@(posedge clk) disable iff (!rst_n) at_mmt_q == at_mmt_expected);

  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n) raa_zero == (raa_q == '0));

endmodule

bind chw_refresh_raa chw_refresh_raa_checker #(
    .SID_BITS(SID_BITS)
) u_chw_refresh_raa_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .count_enable  (count_enable),
    .rfm_recognized(rfm_recognized),
    .thresholds    (thresholds),
    .row_grant     (row_grant),
    .raa_clear     (raa_clear),
    .raa_q         (raa_q),
    .above_imt_q   (above_imt_q),
    .at_mmt_q      (at_mmt_q),
    .raa_zero      (raa_zero)
);
