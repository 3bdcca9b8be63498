// Read data path of one pseudo channel. Every RD grant pushes its tag, with
// the line address and a flag for a DBIac state reset in front of it, and
// marks its start CK in a delay line that raises the read enables in frame
// time at RL. Returned bursts are captured and checked, RS-decoded in two
// lanes and routed by tag to the ROB, the RMW fill port or training.
module chw_rdp
  import chw_pkg::*;
  import chw_dp_pkg::*;
#(
    parameter int SID_BITS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Only RL concerns the read path
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t                        cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dp_cfg_t                        cfg_dp,
    input  pc_grants_t                     pack_pc_grants,
    output logic       [ UI_PER_CYCLE-1:0] phy_rd_en,
    input  phy_rd_t                        phy_rd,
    output logic                           rdp_axi_rob_valid,
    output qidx_t                          rdp_axi_rob_row,
    output logic       [AXI_DATA_BITS-1:0] rdp_axi_rob_data,
    output line_halves_t                   rdp_axi_rob_poison,
    output logic                           rdp_fill_valid,
    output qidx_t                          rdp_fill_row,
    output logic                           rdp_fill_half,
    output logic       [BURST_BYTES*8-1:0] rdp_fill_data,
    output logic                           rdp_fill_uncorrectable,
    output logic                           rdp_train_valid,
    output qidx_t                          rdp_train_index,
    output logic       [BURST_BYTES*8-1:0] rdp_train_data,
    output burst_ecc_t                     rdp_train_ecc,
    output logic                           rdp_train_error,
    input  logic                           dbi_state_reset,
    output rd_events_t                     rdp_csr_events,
    output logic                           rdp_busy
);

  localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS;
  localparam int BANK_INDEX_BITS = BA_BITS + SID_BITS;

  // Start CK positions around the frame being enabled, see the delay line
  localparam int LINE_POSITIONS = MAX_RL + 1;
  localparam int LINE_BASE_OFFSET = 2;

  // Grants
  col_grant_t [1:0] ordered_grant;
  row_t open_row_q[NUM_BANKS];
  logic [1:0] is_read;
  logic [1:0] tag_push;
  rd_tag_entry_t [1:0] tag_push_data;
  logic srx_grant;
  logic reset_pending_q;
  logic reset_pending_d;

  // Read enables
  logic [LINE_POSITIONS-1:0] rl_base;
  logic [LINE_POSITIONS-1:0] start_line_q;
  logic [LINE_POSITIONS-1:0] start_line_d;
  logic [UI_PER_CYCLE-1:0] rd_en_d;

  // Tag queue
  logic [1:0] tag_pop;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] tag_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  rd_tag_entry_t [1:0] tag_head;
  logic [$clog2(TAG_QUEUE_DEPTH+1)-1:0] tag_count;

  // Capture and decode. The ECC pins ride beside the burst info for training.
  typedef struct packed {
    burst_ecc_t ecc;
    rd_burst_info_t info;
  } decode_side_t;

  logic capture_busy;
  logic [1:0] captured_valid;
  burst_t [1:0] captured_data;
  rd_burst_info_t [1:0] captured_info;
  logic [1:0] decoded_valid;
  burst_dq_t [1:0] decoded_data;
  logic [1:0] decoded_error;
  logic [1:0] decoded_corrected;
  logic [1:0] decoded_uncorrectable;
  rd_burst_info_t [1:0] decoded_info;
  decode_side_t [1:0] decode_side_in;
  decode_side_t [1:0] decode_side_out;
  burst_ecc_t [1:0] decoded_ecc;
  logic [1:0] check_dbi_error;
  logic [1:0] check_dpar_error;
  logic [1:0] check_sev_valid;
  logic [1:0][SEV_BITS-1:0] check_sev_code;
  rd_burst_info_t [1:0] route_info;
  logic [1:0] decode_busy_q;

  // RMW fills from the route, and their output register
  logic route_fill_valid;
  qidx_t route_fill_row;
  logic route_fill_half;
  logic [BURST_BYTES*8-1:0] route_fill_data;
  logic route_fill_uncorrectable;
  logic route_busy;

  // Open rows, for the line address of error events
  always_ff @(posedge clk) begin
    if (pack_pc_grants.row.valid && (pack_pc_grants.row.req.cmd == ROW_ACT)) begin
      open_row_q[pack_pc_grants.row.req.bank[BANK_INDEX_BITS-1:0]] <= pack_pc_grants.row.req.row;
    end
  end

  // Read grants in column-slot order. A write on the PC, or a reset event,
  // makes the next read start from a cleared DBIac state. The reset events
  // are an MRS (dbi_state_reset) and the SRX grant, which the slot packer
  // gives to both PCs.
  assign srx_grant = pack_pc_grants.row.valid && (pack_pc_grants.row.req.cmd == ROW_SRX);

  always_comb begin
    logic swap;
    logic pending;
    logic push_index;
    swap = pack_pc_grants.col[0].valid && pack_pc_grants.col[1].valid
        && (pack_pc_grants.col[1].slot < pack_pc_grants.col[0].slot);
    ordered_grant[0] = swap ? pack_pc_grants.col[1] : pack_pc_grants.col[0];
    ordered_grant[1] = swap ? pack_pc_grants.col[0] : pack_pc_grants.col[1];

    pending = reset_pending_q || dbi_state_reset || srx_grant;
    tag_push = '0;
    tag_push_data = '0;
    for (int i = 0; i < 2; i++) begin
      is_read[i] = ordered_grant[i].valid && (ordered_grant[i].req.cmd == COL_RD);
      if (ordered_grant[i].valid && (ordered_grant[i].req.cmd == COL_WR)) pending = 1'b1;

      // Reads take the queue inputs in order, from input 0
      push_index = (i == 1) && is_read[0];
      if (is_read[i]) begin
        tag_push[push_index] = 1'b1;
        tag_push_data[push_index] = '{
            tag: ordered_grant[i].tag,
            line: '{
                row: open_row_q[ordered_grant[i].req.bank[BANK_INDEX_BITS-1:0]],
                bank: ordered_grant[i].req.bank,
                col_pair: ordered_grant[i].req.col[COL_BITS-1:1]
            },
            dbi_reset: pending
        };
        pending = 1'b0;
      end
    end
    reset_pending_d = pending;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_pending_q <= 1'b1;
    else reset_pending_q <= reset_pending_d;
  end

  chw_dp_queue #(
      .WIDTH       ($bits(rd_tag_entry_t)),
      .DEPTH       (TAG_QUEUE_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_tag_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (tag_push),
      .push_data (tag_push_data),
      .pop       (tag_pop),
      .head_valid(tag_head_valid),
      .head_data (tag_head),
      .count     (tag_count)
  );

  // Delay line. Bit k of start_line_q marks a burst starting at CK k - 1 of
  // the frame whose enables are registered in this cycle, so a lane is
  // enabled by a start at its own CK or the one before. A grant broadcast in
  // cycle b is on the frame in b + 1 and its burst lands at bit
  // slot + RL - 2 of the next line.
  always_comb begin
    for (int k = 0; k < LINE_POSITIONS; k++) begin
      rl_base[k] = (cfg_timing.rl == CK_TIMER_BITS'(k + LINE_BASE_OFFSET));
    end
  end

  always_comb begin
    start_line_d = start_line_q >> CK_PER_CYCLE;
    for (int i = 0; i < 2; i++) begin
      if (is_read[i]) start_line_d |= rl_base << ordered_grant[i].slot;
    end
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      rd_en_d[ui] = start_line_q[ui/UI_PER_CK] || start_line_q[ui/UI_PER_CK+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_line_q <= '0;
      phy_rd_en <= '0;
    end else begin
      start_line_q <= start_line_d;
      phy_rd_en <= rd_en_d;
    end
  end

  // Capture
  chw_rd_capture u_capture (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_dp          (cfg_dp),
      .phy_rd          (phy_rd),
      .tag_head        (tag_head),
      .tag_pop         (tag_pop),
      .burst_valid     (captured_valid),
      .burst_data      (captured_data),
      .burst_info      (captured_info),
      .check_dbi_error (check_dbi_error),
      .check_dpar_error(check_dpar_error),
      .check_sev_valid (check_sev_valid),
      .check_sev_code  (check_sev_code),
      .capture_busy    (capture_busy)
  );

  // Decode lanes. Training reads pass uncorrected so that the training
  // engine sees each deskew group's own errors.
  for (genvar lane = 0; lane < 2; lane++) begin : g_decode
    assign decode_side_in[lane] = '{ecc: captured_data[lane].ecc, info: captured_info[lane]};
    assign decoded_info[lane] = decode_side_out[lane].info;
    assign decoded_ecc[lane] = decode_side_out[lane].ecc;

    chw_rs_decode #(
        .SIDE_BITS($bits(decode_side_t))
    ) u_rs_decode (
        .clk              (clk),
        .rst_n            (rst_n),
        .in_valid         (captured_valid[lane]),
        .in_check         (cfg_dp.ecc && (captured_info[lane].tag.dest != TAG_TRAIN)),
        .in_data          (captured_data[lane].dq),
        .in_ecc           (captured_data[lane].ecc),
        .in_side          (decode_side_in[lane]),
        .out_valid        (decoded_valid[lane]),
        .out_data         (decoded_data[lane]),
        .out_error        (decoded_error[lane]),
        .out_corrected    (decoded_corrected[lane]),
        .out_uncorrectable(decoded_uncorrectable[lane]),
        .out_side         (decode_side_out[lane])
    );
  end

  // The decoder's first stage holds a burst for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) decode_busy_q <= '0;
    else decode_busy_q <= captured_valid;
  end

  // The capture's check results join their bursts at the decoder output
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      route_info[lane] = decoded_info[lane];
      route_info[lane].dbi_error = check_dbi_error[lane];
      route_info[lane].dpar_error = check_dpar_error[lane];
      route_info[lane].sev_valid = check_sev_valid[lane];
      route_info[lane].sev_code = check_sev_code[lane];
    end
  end

  // Routing
  chw_rd_route u_route (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .burst_valid           (decoded_valid),
      .burst_data            (decoded_data),
      .burst_error           ({decoded_error[1] && cfg_dp.ecc, decoded_error[0] && cfg_dp.ecc}),
      .burst_corrected       (decoded_corrected),
      .burst_uncorrectable   (decoded_uncorrectable),
      .burst_info            (route_info),
      .burst_ecc             (decoded_ecc),
      .rdp_axi_rob_valid     (rdp_axi_rob_valid),
      .rdp_axi_rob_row       (rdp_axi_rob_row),
      .rdp_axi_rob_data      (rdp_axi_rob_data),
      .rdp_axi_rob_poison    (rdp_axi_rob_poison),
      .rdp_fill_valid        (route_fill_valid),
      .rdp_fill_row          (route_fill_row),
      .rdp_fill_half         (route_fill_half),
      .rdp_fill_data         (route_fill_data),
      .rdp_fill_uncorrectable(route_fill_uncorrectable),
      .rdp_train_valid       (rdp_train_valid),
      .rdp_train_index       (rdp_train_index),
      .rdp_train_data        (rdp_train_data),
      .rdp_train_ecc         (rdp_train_ecc),
      .rdp_train_error       (rdp_train_error),
      .rdp_csr_events        (rdp_csr_events),
      .route_busy            (route_busy)
  );

  // Fills leave from registers. They come off the route's RAM queue late in
  // the cycle and feed both the queue's settle logic and the write buffer's
  // byte merge, which must see each fill in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rdp_fill_valid <= 1'b0;
    else rdp_fill_valid <= route_fill_valid;
  end

  always_ff @(posedge clk) begin
    if (route_fill_valid) begin
      rdp_fill_row <= route_fill_row;
      rdp_fill_half <= route_fill_half;
      rdp_fill_data <= route_fill_data;
      rdp_fill_uncorrectable <= route_fill_uncorrectable;
    end
  end

  assign rdp_busy = (tag_count != '0) || (|start_line_q) || (|phy_rd_en) || capture_busy
      || (|decode_busy_q) || (|decoded_valid) || route_busy || rdp_fill_valid;

endmodule
