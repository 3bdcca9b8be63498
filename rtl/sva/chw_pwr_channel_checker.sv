// Bound checker of the commands around the power states of one channel, taken
// from the grant broadcast
module chw_pwr_channel_checker
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input timing_t    recfg_timing,
    input pc_grants_t pack_pc_grants[2]
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int TIME_BITS = 40;

  typedef logic [TIME_BITS-1:0] half_time_t;

  // Time in halves of half-slot 0 of the broadcast cycle
  half_time_t base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) base_q <= '0;
    else base_q <= base_q + half_time_t'(HALVES_PER_CYCLE);
  end

  // Broadcast of this cycle
  row_grant_t row[2];
  half_time_t row_time[2];
  logic [1:0] col_valid;
  logic entry;
  logic exit;

  for (genvar pc = 0; pc < 2; pc++) begin : g_decode
    assign row[pc] = pack_pc_grants[pc].row;
    assign row_time[pc] = base_q + half_time_t'(row[pc].half);
    assign col_valid[pc] = pack_pc_grants[pc].col[0].valid || pack_pc_grants[pc].col[1].valid;
  end

  assign entry = row[0].valid && (row[0].req.cmd inside {ROW_PDE, ROW_SRE});
  assign exit  = row[0].valid && (row[0].req.cmd inside {ROW_PDX, ROW_SRX});

  // Device state, the end of tXP or tXS, and the earliest entry per PC after
  // tRP and tRFC. Auto-precharge is left to the channel model.
  logic in_power_q;
  half_time_t exit_end_q;
  half_time_t entry_ready_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_power_q <= 1'b0;
      exit_end_q <= '0;
      entry_ready_q <= '{default: '0};
    end else begin
      if (entry) in_power_q <= 1'b1;
      if (exit) begin
        in_power_q <= 1'b0;
        exit_end_q <= row_time[0] + ((row[0].req.cmd == ROW_PDX) ?
            half_time_t'(2 * recfg_timing.xp) : half_time_t'(2 * recfg_timing.xs));
      end
      for (int pc = 0; pc < 2; pc++) begin
        half_time_t ready;
        ready = entry_ready_q[pc];
        if (row[pc].valid) begin
          unique case (row[pc].req.cmd)
            ROW_PREPB, ROW_PREAB: ready = row_time[pc] + half_time_t'(recfg_timing.rp_h);
            ROW_REFAB, ROW_RFMAB: ready = row_time[pc] + half_time_t'(2 * recfg_timing.rfcab);
            ROW_REFPB, ROW_RFMPB: ready = row_time[pc] + half_time_t'(2 * recfg_timing.rfcpb);
            default: ;
          endcase
        end
        if (ready > entry_ready_q[pc]) entry_ready_q[pc] <= ready;
      end
    end
  end

  // Power commands go to both PCs alone in their cycle
  a_power_both :
  assert property (@(posedge clk) disable iff (!rst_n) row[0].valid && is_power(
      row[0].req.cmd
  ) |-> row[1] == row[0])
  else $error("power command %s not on both PCs", row[0].req.cmd.name());

  a_power_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (entry || exit) |-> col_valid == '0)
  else $error("column command beside %s", row[0].req.cmd.name());

  // Entry and exit order
  a_entry_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) entry |-> !in_power_q)
  else $error("%s in a power state", row[0].req.cmd.name());

  a_exit_when_in_power :
  assert property (@(posedge clk) disable iff (!rst_n) exit |-> in_power_q)
  else $error("%s outside a power state", row[0].req.cmd.name());

  // Nothing but the exit in power-down and self-refresh
  for (genvar pc = 0; pc < 2; pc++) begin : g_pc
    a_quiet_in_power :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_power_q |-> !col_valid[pc] && (!row[pc].valid || row[pc].req.cmd inside {ROW_PDX, ROW_SRX}))
    else $error("%s on PC%0d in a power state", row[pc].req.cmd.name(), pc);

    // tXP and tXS: only NOPs until the exit time has passed
    a_exit_time_row :
    assert property (@(posedge clk) disable iff (!rst_n) row[pc].valid && !is_power(
        row[pc].req.cmd
    ) |-> row_time[pc] >= exit_end_q)
    else $error("%s on PC%0d inside tXP or tXS", row[pc].req.cmd.name(), pc);

    for (genvar j = 0; j < 2; j++) begin : g_col
      a_exit_time_col :
      assert property (@(posedge clk) disable iff (!rst_n)
          pack_pc_grants[pc].col[j].valid |->
          base_q + half_time_t'(2 * pack_pc_grants[pc].col[j].slot) >= exit_end_q)
      else $error("column command on PC%0d inside tXP or tXS", pc);
    end

    // PDE and SRE after tRP and tRFC
    a_entry_after_close :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry |-> row_time[pc] >= entry_ready_q[pc])
    else $error("%s on PC%0d inside tRP or tRFC", row[0].req.cmd.name(), pc);
  end

endmodule

bind chw_channel chw_pwr_channel_checker u_chw_pwr_channel_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .recfg_timing  (recfg_timing),
    .pack_pc_grants(pack_pc_grants)
);
