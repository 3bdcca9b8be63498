// Pin encoder and PHY command register of a channel
module chw_cmd_encode
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  pc_grants_t [1:0] pack_encode_grants,
    output phy_cmd_t         phy_cmd
);

  function automatic phy_cmd_t with_parity(phy_cmd_t frame);
    phy_cmd_t result;
    result = frame;
    for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
      result.apar[half] = ^{frame.row[half], frame.arfu[half], frame.col[half/2][half%2]};
    end
    return result;
  endfunction

  function automatic phy_cmd_t nop_frame();
    phy_cmd_t frame;
    frame = '0;
    for (int half = 0; half < HALVES_PER_CYCLE; half++) frame.row[half] = RNOP_PINS;
    for (int slot = 0; slot < CK_PER_CYCLE; slot++) frame.col[slot] = CNOP_PINS;
    return with_parity(frame);
  endfunction

  phy_cmd_t frame_d;
  phy_cmd_t frame_q;
  logic spill_d;
  logic spill_q;
  logic [ROW_PINS-1:0] spill_pins_d;
  logic [ROW_PINS-1:0] spill_pins_q;
  logic power_hold_d;
  logic power_hold_q;

  always_comb begin
    phy_cmd_t frame;
    frame = nop_frame();
    spill_d = 1'b0;
    spill_pins_d = RNOP_PINS;
    power_hold_d = power_hold_q;
    if (power_hold_q) begin
      for (int half = 0; half < HALVES_PER_CYCLE; half++) frame.row[half] = POWER_HOLD_PINS;
    end

    // Third edge of an ACT started late in the previous frame
    if (spill_q) frame.row[0] = spill_pins_q;

    // Row commands
    for (int pc = 1; pc >= 0; pc--) begin
      row_grant_t row;
      int half;
      row  = pack_encode_grants[pc].row;
      half = int'(row.half);
      if (row.valid) begin
        frame.row[half] = row_pins_first(row.req.cmd, 1'(pc), row.req.bank);
        if (row.req.cmd == ROW_ACT) begin
          if (half + 1 < HALVES_PER_CYCLE)
            frame.row[half+1] = act_pins_fall(row.req.row[ROW_BITS-1:8]);
          if (half + 2 < HALVES_PER_CYCLE) begin
            frame.row[half+2] = act_pins_rise(row.req.row[7:0]);
          end else begin
            spill_d = 1'b1;
            spill_pins_d = act_pins_rise(row.req.row[7:0]);
          end
        end
        if (row.req.cmd inside {ROW_PDE, ROW_SRE} && half + 1 < HALVES_PER_CYCLE) begin
          frame.row[half+1] = row_pins_first(row.req.cmd, 1'(pc), row.req.bank);
        end

        // Power state entry and exit
        if (row.req.cmd inside {ROW_PDE, ROW_SRE}) begin
          power_hold_d = 1'b1;
          for (int later = 0; later < HALVES_PER_CYCLE; later++) begin
            if (later >= half + 2) frame.row[later] = POWER_HOLD_PINS;
          end
        end
        if (row.req.cmd inside {ROW_PDX, ROW_SRX}) begin
          power_hold_d = 1'b0;
          for (int later = 0; later < HALVES_PER_CYCLE; later++) begin
            if (later > half) frame.row[later] = RNOP_PINS;
          end
        end
      end
    end

    // Column commands
    for (int pc = 1; pc >= 0; pc--) begin
      for (int j = 0; j < 2; j++) begin
        // The pins need the request and slot, not the tags
        /* verilator lint_off UNUSEDSIGNAL */
        col_grant_t col;
        /* verilator lint_on UNUSEDSIGNAL */
        col = pack_encode_grants[pc].col[j];
        if (col.valid) frame.col[col.slot] = col_pins(col.req, 1'(pc));
      end
    end

    frame_d = with_parity(frame);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= nop_frame();
      spill_q <= 1'b0;
      spill_pins_q <= RNOP_PINS;
      power_hold_q <= 1'b0;
    end else begin
      frame_q <= frame_d;
      power_hold_q <= power_hold_d;
      spill_q <= spill_d;
      if (spill_d) spill_pins_q <= spill_pins_d;
    end
  end

  assign phy_cmd = frame_q;

endmodule
