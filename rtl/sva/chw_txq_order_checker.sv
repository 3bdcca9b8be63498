// Bound checker of the read-after-write and write-after-write waits of chw_txq
module chw_txq_order_checker
  import chw_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    localparam int INDEX_BITS  = $clog2(QUEUE_DEPTH)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [QUEUE_DEPTH-1:0] read_alloc,
    input dram_line_t                   read_insert_line,
    input logic                         read_insert_wait,
    // Only the index bits of this depth name an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input qidx_t                        read_insert_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [QUEUE_DEPTH-1:0] read_wait_valid,
    input qidx_t      [QUEUE_DEPTH-1:0] read_wait_index,
    input logic       [QUEUE_DEPTH-1:0] read_taken,
    input logic       [QUEUE_DEPTH-1:0] write_valid,
    input dram_line_t [QUEUE_DEPTH-1:0] write_line,
    input logic       [QUEUE_DEPTH-1:0] write_alloc,
    input dram_line_t                   write_insert_line,
    input logic                         write_insert_wait,
    // Only the index bits of this depth name an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input qidx_t                        write_insert_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [QUEUE_DEPTH-1:0] write_wait_valid,
    input qidx_t      [QUEUE_DEPTH-1:0] write_wait_index,
    input logic       [QUEUE_DEPTH-1:0] write_taken
);

  logic [INDEX_BITS-1:0] read_target;
  logic [INDEX_BITS-1:0] write_target;
  logic [QUEUE_DEPTH-1:0] read_dangling;
  logic [QUEUE_DEPTH-1:0] write_dangling;

  assign read_target  = read_insert_index[INDEX_BITS-1:0];
  assign write_target = write_insert_index[INDEX_BITS-1:0];

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      read_dangling[i]  = read_wait_valid[i] && !write_valid[read_wait_index[i][INDEX_BITS-1:0]];
      write_dangling[i] = write_wait_valid[i] && !write_valid[write_wait_index[i][INDEX_BITS-1:0]];
    end
  end

  // A wait set at insert names a queued write of the same line
  a_read_wait_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      |read_alloc && read_insert_wait |->
      write_valid[read_target] && write_line[read_target] == read_insert_line)
  else $error("read waits for write entry %0d of another line", read_target);

  a_write_wait_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      |write_alloc && write_insert_wait |->
      write_valid[write_target] && write_line[write_target] == write_insert_line)
  else $error("write waits for write entry %0d of another line", write_target);

  // A wait lasts until its write retires, and no longer
  a_wait_on_queued_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_dangling == '0 && write_dangling == '0)
  else $error("a wait names a write entry that has left the queue");

  // Nothing is picked while it waits
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (read_taken & read_wait_valid) == '0)
  else $error("read picked ahead of the write it waits for");

  a_write_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (write_taken & write_wait_valid) == '0)
  else $error("write picked ahead of the older write of its line");

endmodule

bind chw_txq chw_txq_order_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chw_txq_order_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .read_alloc        (u_rdq.alloc),
    .read_insert_line  (u_rdq.insert_line),
    .read_insert_wait  (u_rdq.insert_wait_valid),
    .read_insert_index (u_rdq.insert_wait_index),
    .read_wait_valid   (u_rdq.wait_valid_q),
    .read_wait_index   (u_rdq.wait_index_q),
    .read_taken        (u_rdq.taken),
    .write_valid       (u_wrq.valid_q),
    .write_line        (u_wrq.line_q),
    .write_alloc       (u_wrq.alloc),
    .write_insert_line (u_wrq.insert_line),
    .write_insert_wait (u_wrq.insert_wait_valid),
    .write_insert_index(u_wrq.match_index),
    .write_wait_valid  (u_wrq.wait_valid_q),
    .write_wait_index  (u_wrq.wait_index_q),
    .write_taken       (u_wrq.taken)
);
