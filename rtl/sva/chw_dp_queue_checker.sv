// Bound checker for chw_dp_queue and chw_dp_shift_queue
module chw_dp_queue_checker #(
    parameter int DEPTH = 4,
    parameter bit FALL_THROUGH = 1'b0,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] push,
    input logic [           1:0] pop,
    input logic [COUNT_BITS-1:0] count
);

  int push_count;
  int pop_count;

  assign push_count = int'(push[0]) + int'(push[1]);
  assign pop_count  = int'(pop[0]) + int'(pop[1]);

  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) push[1] |-> push[0]);

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop[1] |-> pop[0]);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) + push_count - pop_count <= DEPTH)
  else
    $error(
        "chw_dp_queue overflow: count %0d, %0d pushed, %0d popped", count, push_count, pop_count
    );

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_count <= int'(count) + (FALL_THROUGH ? push_count : 0))
  else $error("chw_dp_queue underflow: count %0d, %0d popped", count, pop_count);

endmodule

bind chw_dp_queue chw_dp_queue_checker #(
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_chw_dp_queue_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);

bind chw_dp_shift_queue chw_dp_queue_checker #(
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_chw_dp_queue_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
