// Bound checker for chw_axi_wbuf: write-port queue
module chw_axi_wbuf_checker #(
    parameter int DEPTH = 4,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [COUNT_BITS-1:0] queue_count_q,
    input logic [COUNT_BITS-1:0] push_count,
    input logic                  queue_empty,
    input logic                  ram_write,
    input logic                  write_valid,
    input logic                  fill_write
);

  // The queue never overflows: every arrival either reaches the RAM or a slot
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(queue_count_q) + 32'(push_count) - 32'(!queue_empty)) <= DEPTH);

  // The port writes whenever anything is waiting or arriving
  a_port_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!queue_empty || write_valid || fill_write) |-> ram_write);

  // One arrival goes to the RAM when the queue is empty
  a_direct_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_empty |-> (32'(push_count) == 32'(write_valid) + 32'(fill_write) - 32'(ram_write)));

endmodule

bind chw_axi_wbuf chw_axi_wbuf_checker #(
    .DEPTH(chw_axi_pkg::WBUF_QUEUE_DEPTH)
) u_chw_axi_wbuf_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .queue_count_q(queue_count_q),
    .push_count   (push_count),
    .queue_empty  (queue_empty),
    .ram_write    (ram_write),
    .write_valid  (write_valid),
    .fill_write   (fill_write)
);
