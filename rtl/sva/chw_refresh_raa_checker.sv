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
  // that a testbench may load the counters by backdoor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic selected;
        int value;
        selected = row_grant.valid && row_grant.bank == bank_t'(bank);
        value = int'(raa_q[bank]);
        if (selected && row_grant.cmd == ROW_ACT) begin
          value = value + 1;
        end else if (row_grant.valid && row_grant.cmd == ROW_REFAB ||
                     selected && row_grant.cmd == ROW_REFPB) begin
          value = value - int'(thresholds.dec);
        end else if (rfm_recognized && (row_grant.valid && row_grant.cmd == ROW_RFMAB ||
                                        selected && row_grant.cmd == ROW_RFMPB)) begin
          value = value - int'(thresholds.imt);
        end
        if (value < 0) value = 0;
        if (value > int'({RAA_BITS{1'b1}})) value = int'({RAA_BITS{1'b1}});
        expected_q[bank] <= (!count_enable || raa_clear) ? '0 : raa_t'(value);
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) raa_q[bank] == expected_q[bank])
    else $error("RAA of bank %0d is %0d, expected %0d", bank, raa_q[bank], expected_q[bank]);

    // The flags follow the counter and the thresholds of the cycle before
    a_above_imt :
    assert property (@(posedge clk) disable iff (!rst_n)
        above_imt_q[bank] == (raa_q[bank] != '0 && raa_q[bank] >= imt_q));

    a_at_mmt :
    assert property (@(posedge clk) disable iff (!rst_n)
        at_mmt_q[bank] == (raa_q[bank] != '0 && raa_q[bank] >= mmt_q));
  end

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
