// AXI4 slave of one pseudo channel. It holds the read and write sides, the
// write buffer and the exclusive monitor, opens the ports one cycle after
// reset and keeps inserts into the transaction queue closed until the channel
// is open and the initialization fill is done.
module chw_axi_port
  import chw_pkg::*;
  import chw_axi_pkg::*;
#(
    parameter int QUEUE_DEPTH = 64,
    parameter int SID_BITS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  axi_ax_t                        s_axi_aw,
    input  logic                           s_axi_awvalid,
    output logic                           s_axi_awready,
    input  axi_w_t                         s_axi_w,
    input  logic                           s_axi_wvalid,
    output logic                           s_axi_wready,
    output axi_b_t                         s_axi_b,
    output logic                           s_axi_bvalid,
    input  logic                           s_axi_bready,
    input  axi_ax_t                        s_axi_ar,
    input  logic                           s_axi_arvalid,
    output logic                           s_axi_arready,
    output axi_r_t                         s_axi_r,
    output logic                           s_axi_rvalid,
    input  logic                           s_axi_rready,
    input  map_cfg_t                       cfg_map,
    output logic                           axi_txq_rd_valid,
    input  logic                           txq_axi_rd_ready,
    output dram_line_t                     axi_txq_rd_line,
    output qidx_t                          axi_txq_rd_rob_row,
    output logic                           axi_txq_wr_valid,
    input  logic                           txq_axi_wr_ready,
    output dram_line_t                     axi_txq_wr_line,
    output logic       [   LINE_BYTES-1:0] axi_txq_wr_strb,
    input  logic                           txq_axi_wr_resp_valid,
    input  qidx_t                          txq_axi_wr_resp_row,
    input  logic                           txq_axi_wr_resp_merged,
    input  logic                           txq_axi_wr_resp_settled,
    input  logic                           txq_axi_settle_valid,
    input  qidx_t                          txq_axi_settle_row,
    input  logic                           txq_axi_settle_error,
    input  logic                           wdp_axi_wbuf_rd_en,
    input  qidx_t                          wdp_axi_wbuf_rd_row,
    output logic       [AXI_DATA_BITS-1:0] axi_wdp_wbuf_rd_data,
    input  logic                           rdp_fill_valid,
    input  qidx_t                          rdp_fill_row,
    input  logic                           rdp_fill_half,
    input  logic       [            255:0] rdp_fill_data,
    input  logic                           rdp_fill_uncorrectable,
    input  logic                           rdp_axi_rob_valid,
    input  qidx_t                          rdp_axi_rob_row,
    input  logic       [AXI_DATA_BITS-1:0] rdp_axi_rob_data,
    input  line_halves_t                   rdp_axi_rob_poison,
    input  logic                           recfg_axi_fill_req,
    output logic                           axi_recfg_fill_done,
    input  logic                           recfg_axi_open,
    output logic                           axi_csr_decerr,
    output logic                           axi_busy
);

  localparam int ROW_INDEX_BITS = $clog2(QUEUE_DEPTH);
  localparam int DECERR_COUNT_BITS = 6;

  map_cfg_t cfg_map_q;
  logic fill_done;
  logic fill_done_next;

  logic rd_excl_set_valid;
  axi_id_t rd_excl_set_id;
  logic [AXI_ADDR_BITS-1:0] rd_excl_set_addr;
  excl_size_t rd_excl_set_size_log2;
  axi_id_t wr_excl_check_id;
  logic [AXI_ADDR_BITS-1:0] wr_excl_check_addr;
  excl_size_t wr_excl_check_size_log2;
  logic wr_excl_check_pass_next;
  logic wr_excl_clear_valid;
  axi_line_t wr_excl_clear_line;
  logic [LINE_BYTES-1:0] wr_excl_clear_strb;

  logic wbuf_write_valid;
  logic [ROW_INDEX_BITS-1:0] wbuf_write_row;
  logic [AXI_DATA_BITS-1:0] wbuf_write_data;
  logic [LINE_BYTES-1:0] wbuf_write_strb;
  logic wbuf_write_fresh;
  logic wbuf_stall;
  logic wbuf_stall_next;
  logic wbuf_busy;

  logic rd_decerr_burst;
  logic wr_decerr_burst;
  logic rd_busy;
  logic wr_busy;
  logic [DECERR_COUNT_BITS-1:0] decerr_pending_q;
  logic [DECERR_COUNT_BITS:0] decerr_sum;
  logic [DECERR_COUNT_BITS-1:0] decerr_next;
  logic axi_busy_q;

  // The map comes from the register block across the die, so it is
  // registered here and the split, map and insert path starts from flops. A
  // map write takes effect one cycle later, and the ports are closed in the
  // first cycle after reset, when the reset value is still in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_map_q <= '0;
    else cfg_map_q <= cfg_map;
  end

  assign axi_recfg_fill_done = fill_done;

  chw_axi_rd #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SID_BITS   (SID_BITS)
  ) u_rd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_map              (cfg_map_q),
      .recfg_axi_open       (recfg_axi_open),
      .fill_done            (fill_done),
      .fill_done_next       (fill_done_next),
      .s_axi_ar             (s_axi_ar),
      .s_axi_arvalid        (s_axi_arvalid),
      .s_axi_arready        (s_axi_arready),
      .s_axi_r              (s_axi_r),
      .s_axi_rvalid         (s_axi_rvalid),
      .s_axi_rready         (s_axi_rready),
      .axi_txq_rd_valid     (axi_txq_rd_valid),
      .txq_axi_rd_ready     (txq_axi_rd_ready),
      .axi_txq_rd_line      (axi_txq_rd_line),
      .axi_txq_rd_rob_row   (axi_txq_rd_rob_row),
      .rdp_axi_rob_valid    (rdp_axi_rob_valid),
      .rdp_axi_rob_row      (rdp_axi_rob_row),
      .rdp_axi_rob_data     (rdp_axi_rob_data),
      .rdp_axi_rob_poison   (rdp_axi_rob_poison),
      .rd_excl_set_valid    (rd_excl_set_valid),
      .rd_excl_set_id       (rd_excl_set_id),
      .rd_excl_set_addr     (rd_excl_set_addr),
      .rd_excl_set_size_log2(rd_excl_set_size_log2),
      .rd_decerr_burst      (rd_decerr_burst),
      .rd_busy              (rd_busy)
  );

  chw_axi_wr #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SID_BITS   (SID_BITS)
  ) u_wr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_map                (cfg_map_q),
      .recfg_axi_open         (recfg_axi_open),
      .recfg_axi_fill_req     (recfg_axi_fill_req),
      .fill_done              (fill_done),
      .fill_done_next         (fill_done_next),
      .s_axi_aw               (s_axi_aw),
      .s_axi_awvalid          (s_axi_awvalid),
      .s_axi_awready          (s_axi_awready),
      .s_axi_w                (s_axi_w),
      .s_axi_wvalid           (s_axi_wvalid),
      .s_axi_wready           (s_axi_wready),
      .s_axi_b                (s_axi_b),
      .s_axi_bvalid           (s_axi_bvalid),
      .s_axi_bready           (s_axi_bready),
      .axi_txq_wr_valid       (axi_txq_wr_valid),
      .txq_axi_wr_ready       (txq_axi_wr_ready),
      .axi_txq_wr_line        (axi_txq_wr_line),
      .axi_txq_wr_strb        (axi_txq_wr_strb),
      .txq_axi_wr_resp_valid  (txq_axi_wr_resp_valid),
      .txq_axi_wr_resp_row    (txq_axi_wr_resp_row),
      .txq_axi_wr_resp_merged (txq_axi_wr_resp_merged),
      .txq_axi_wr_resp_settled(txq_axi_wr_resp_settled),
      .txq_axi_settle_valid   (txq_axi_settle_valid),
      .txq_axi_settle_row     (txq_axi_settle_row),
      .txq_axi_settle_error   (txq_axi_settle_error),
      .wbuf_write_valid       (wbuf_write_valid),
      .wbuf_write_row         (wbuf_write_row),
      .wbuf_write_data        (wbuf_write_data),
      .wbuf_write_strb        (wbuf_write_strb),
      .wbuf_write_fresh       (wbuf_write_fresh),
      .wbuf_stall             (wbuf_stall),
      .wbuf_stall_next        (wbuf_stall_next),
      .wr_excl_check_id       (wr_excl_check_id),
      .wr_excl_check_addr     (wr_excl_check_addr),
      .wr_excl_check_size_log2(wr_excl_check_size_log2),
      .wr_excl_check_pass_next(wr_excl_check_pass_next),
      .wr_excl_clear_valid    (wr_excl_clear_valid),
      .wr_excl_clear_line     (wr_excl_clear_line),
      .wr_excl_clear_strb     (wr_excl_clear_strb),
      .wr_decerr_burst        (wr_decerr_burst),
      .wr_busy                (wr_busy)
  );

  chw_axi_wbuf #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_wbuf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .write_valid           (wbuf_write_valid),
      .write_row             (wbuf_write_row),
      .write_data            (wbuf_write_data),
      .write_strb            (wbuf_write_strb),
      .write_fresh           (wbuf_write_fresh),
      .rdp_fill_valid        (rdp_fill_valid),
      .rdp_fill_row          (rdp_fill_row),
      .rdp_fill_half         (rdp_fill_half),
      .rdp_fill_data         (rdp_fill_data),
      .rdp_fill_uncorrectable(rdp_fill_uncorrectable),
      .wdp_axi_wbuf_rd_en    (wdp_axi_wbuf_rd_en),
      .wdp_axi_wbuf_rd_row   (wdp_axi_wbuf_rd_row),
      .axi_wdp_wbuf_rd_data  (axi_wdp_wbuf_rd_data),
      .wbuf_stall            (wbuf_stall),
      .wbuf_stall_next       (wbuf_stall_next),
      .wbuf_busy             (wbuf_busy)
  );

  chw_excl_monitor u_excl_monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .set_valid      (rd_excl_set_valid),
      .set_id         (rd_excl_set_id),
      .set_addr       (rd_excl_set_addr),
      .set_size_log2  (rd_excl_set_size_log2),
      .check_id       (wr_excl_check_id),
      .check_addr     (wr_excl_check_addr),
      .check_size_log2(wr_excl_check_size_log2),
      .check_pass_next(wr_excl_check_pass_next),
      .clear_valid    (wr_excl_clear_valid),
      .clear_line     (wr_excl_clear_line),
      .clear_strb     (wr_excl_clear_strb)
  );

  // DECERR pulses. A read and a write burst ending together give two pulses,
  // so a backlog is counted. It saturates only under a long run of DECERR
  // bursts on both channels at once.
  assign decerr_sum = {1'b0, decerr_pending_q} + (DECERR_COUNT_BITS + 1)'(rd_decerr_burst)
      + (DECERR_COUNT_BITS + 1)'(wr_decerr_burst)
      - (DECERR_COUNT_BITS + 1)'(decerr_pending_q != '0);
  assign decerr_next = decerr_sum[DECERR_COUNT_BITS] ? '1 : decerr_sum[DECERR_COUNT_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decerr_pending_q <= '0;
    end else if (rd_decerr_burst || wr_decerr_burst || (decerr_pending_q != '0)) begin
      decerr_pending_q <= decerr_next;
    end
  end

  assign axi_csr_decerr = (decerr_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) axi_busy_q <= 1'b0;
    else axi_busy_q <= rd_busy || wr_busy || wbuf_busy;
  end

  assign axi_busy = axi_busy_q;

endmodule
