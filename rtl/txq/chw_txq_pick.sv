// Column pick of the transaction queue: batching mode and the choice between
// the read queue, the write queue and a read inserted in this cycle
module chw_txq_pick
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    localparam int COUNT_BITS  = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [   QIDX_BITS:0] wr_high_wm,
    input  logic        [   QIDX_BITS:0] wr_low_wm,
    input  logic                         quiesce,
    input  logic        [COUNT_BITS-1:0] read_count,
    input  logic        [COUNT_BITS-1:0] write_count,
    input  logic                         read_aged,
    output logic                         write_mode_q,
    // offers
    input  logic                         read_valid,
    input  win_req_t                     read_req,
    input  pick_class_t                  read_class,
    input  logic                         write_valid,
    input  win_req_t                     write_req,
    input  pick_class_t                  write_class,
    input  logic                         bypass_valid,
    input  win_req_t                     bypass_req,
    // result
    input  logic                         window_ready,
    output logic                         pick_valid,
    output win_req_t                     pick_req,
    output logic                         read_take,
    output logic                         write_take,
    output logic                         bypass_take
);

  logic enable;
  logic prefer_write;
  logic [QIDX_BITS:0] write_level;

  assign enable = window_ready && !quiesce;

  // Higher class wins; a tie goes to the queue of the current batch
  always_comb begin
    if (read_valid && write_valid) begin
      if (read_class != write_class) prefer_write = (write_class > read_class);
      else prefer_write = write_mode_q;
    end else begin
      prefer_write = write_valid;
    end
    read_take   = enable && read_valid && !prefer_write;
    write_take  = enable && write_valid && prefer_write;
    bypass_take = enable && bypass_valid && !read_valid && !write_valid;
    pick_valid  = read_take || write_take || bypass_take;
    // The request is selected without the enable, which comes late
    if (write_valid && prefer_write) pick_req = write_req;
    else if (read_valid) pick_req = read_req;
    else pick_req = bypass_req;
  end

  assign write_level = (QIDX_BITS + 1)'(write_count);

  // Writes start at the high watermark or when no read waits, and stop at the
  // low one. An aged read also ends a batch below the high watermark, so a
  // steady write stream cannot hold reads off for more than the age cap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mode_q <= 1'b0;
    end else if (!write_mode_q) begin
      write_mode_q <= (wr_high_wm <= write_level && write_count != '0) ||
          (read_count == '0 && write_count != '0);
    end else begin
      write_mode_q <= !((write_level <= wr_low_wm && read_count != '0) ||
                        (read_aged && write_level < wr_high_wm) || write_count == '0);
    end
  end

endmodule
