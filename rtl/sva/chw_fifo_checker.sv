// Bound checker for chw_fifo
module chw_fifo_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic [     WIDTH-1:0] push_data,
    input logic                  full,
    input logic                  pop,
    input logic [     WIDTH-1:0] pop_data,
    input logic                  empty,
    input logic [COUNT_BITS-1:0] count
);

  // A push while full is dropped even beside a pop, because the FIFO takes
  // a push only when it has room at the start of the cycle
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("chw_fifo overflow: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("chw_fifo underflow: pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_BITS'(DEPTH));

  // Reference copy of the contents
  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  int model_head_q;
  int model_count_q;
  logic taken;
  logic given;

  assign taken = push && !full;
  assign given = pop && !empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= 0;
      model_count_q <= 0;
    end else begin
      if (taken) model_q[(model_head_q+model_count_q)%DEPTH] <= push_data;
      if (given) model_head_q <= (model_head_q + 1) % DEPTH;
      model_count_q <= model_count_q + int'(taken) - int'(given);
    end
  end

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model_count_q)
  else $error("chw_fifo count %0d, %0d entries pushed and not popped", count, model_count_q);

  // Entries leave in push order with their data
  a_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      given |-> pop_data == model_q[model_head_q])
  else $error("chw_fifo pops other data than the oldest push");

endmodule

bind chw_fifo chw_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chw_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .count    (count)
);
