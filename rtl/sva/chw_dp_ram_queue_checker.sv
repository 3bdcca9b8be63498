// Bound checker for chw_dp_ram_queue
module chw_dp_ram_queue_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64,
    localparam int PTR_BITS = $clog2(DEPTH),
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [1:0]               push,
    input logic [1:0][WIDTH-1:0]    push_data,
    input logic                     read,
    input logic                     out_valid,
    input logic [WIDTH-1:0]         out_data,
    input logic [COUNT_BITS-1:0]    count,
    input logic [PTR_BITS-1:0]      read_ptr,
    input logic [1:0]               bank_write,
    input logic [1:0][PTR_BITS-2:0] bank_write_addr
);

  int push_count;

  assign push_count = int'(push[0]) + int'(push[1]);

  // A second push alone would write the entry after the free one
  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) push[1] |-> push[0]);

  // The output is never held, so only pushes can fill the queue
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) + push_count - int'(read) <= DEPTH)
  else $error("chw_dp_ram_queue overflow: count %0d, %0d pushed", count, push_count);

  // A RAM read of the row written in the same cycle returns the old data
  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && bank_write[read_ptr[0]] |->
      bank_write_addr[read_ptr[0]] != read_ptr[PTR_BITS-1:1])
  else $error("chw_dp_ram_queue reads the row it writes");

  // Reference copy of the contents
  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  int model_head_q;
  int model_count_q;
  logic [WIDTH-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= 0;
      model_count_q <= 0;
    end else begin
      if (push[0]) model_q[(model_head_q+model_count_q)%DEPTH] <= push_data[0];
      if (push[1]) model_q[(model_head_q+model_count_q+1)%DEPTH] <= push_data[1];
      if (read) begin
        expected_q   <= model_q[model_head_q];
        model_head_q <= (model_head_q + 1) % DEPTH;
      end
      model_count_q <= model_count_q + push_count - int'(read);
    end
  end

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model_count_q)
  else $error("chw_dp_ram_queue count %0d, %0d entries pushed and not read", count, model_count_q);

  // The oldest entry is read whenever there is one and leaves a cycle later
  a_read_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) read == (model_count_q != 0));

  a_out_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_valid == $past(read));

  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == expected_q)
  else $error("chw_dp_ram_queue output is not the next entry in push order");

endmodule

bind chw_dp_ram_queue chw_dp_ram_queue_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chw_dp_ram_queue_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .push           (push),
    .push_data      (push_data),
    .read           (read),
    .out_valid      (out_valid),
    .out_data       (out_data),
    .count          (count_q),
    .read_ptr       (read_ptr_q),
    .bank_write     (bank_write),
    .bank_write_addr(bank_write_addr)
);
