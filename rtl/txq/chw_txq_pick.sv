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
    input  logic                         write_aged,
    output logic                         write_mode_q,
    output logic                         write_mode_next,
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
  logic write_wins_tie_q;
  logic [QIDX_BITS:0] write_level;

  assign enable = window_ready && !quiesce;

  // Higher class wins, and a tie goes to the queue that the tie flag names
  always_comb begin
    if (read_valid && write_valid) begin
      if (read_class != write_class) prefer_write = (write_class > read_class);
      else prefer_write = write_wins_tie_q;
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
  // low one. An aged read also ends a batch below the high watermark.
  always_comb begin
    if (!write_mode_q) begin
      write_mode_next = (wr_high_wm <= write_level && write_count != '0) ||
          (read_count == '0 && write_count != '0);
    end else begin
      write_mode_next = !((write_level <= wr_low_wm && read_count != '0) ||
                          (read_aged && write_level < wr_high_wm) || write_count == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_mode_q <= 1'b0;
    else write_mode_q <= write_mode_next;
  end

  // Tie flag. Once a queue has taken an aged pick, the next tie goes to the
  // other queue, so an aged read and an aged write alternate and neither can
  // hold the other off while the batch lasts. While neither queue holds an
  // aged request, ties follow the batch. The flag is a register because the
  // class compare already sits on the path into the window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_wins_tie_q <= 1'b0;
    else if (read_take && read_class.aged) write_wins_tie_q <= 1'b1;
    else if (write_take && write_class.aged) write_wins_tie_q <= 1'b0;
    else if (!read_aged && !write_aged) write_wins_tie_q <= write_mode_next;
  end

endmodule
