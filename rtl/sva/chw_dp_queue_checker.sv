// Bound checker for chw_dp_queue and chw_dp_shift_queue
module chw_dp_queue_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit FALL_THROUGH = 1'b0,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0]            push,
    input logic [           1:0][WIDTH-1:0] push_data,
    input logic [           1:0]            pop,
    input logic [           1:0]            head_valid,
    input logic [           1:0][WIDTH-1:0] head_data,
    input logic [COUNT_BITS-1:0]            count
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

  // Reference copy of the contents
  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  int model_head_q;
  int model_count_q;
  logic [1:0][WIDTH-1:0] expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= 0;
      model_count_q <= 0;
    end else begin
      if (push[0]) model_q[(model_head_q+model_count_q)%DEPTH] <= push_data[0];
      if (push[1]) model_q[(model_head_q+model_count_q+1)%DEPTH] <= push_data[1];
      model_head_q  <= (model_head_q + pop_count) % DEPTH;
      model_count_q <= model_count_q + push_count - pop_count;
    end
  end

  // Held entries first, then this cycle's pushes when they fall through
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      if (k < model_count_q) expected[k] = model_q[(model_head_q+k)%DEPTH];
      else expected[k] = push_data[k-model_count_q];
    end
  end

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model_count_q)
  else $error("chw_dp_queue count %0d, %0d entries pushed and not popped", count, model_count_q);

  // Each popped head is valid and is the next entry in push order
  for (genvar k = 0; k < 2; k++) begin : g_head
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) pop[k] |-> head_valid[k])
    else $error("chw_dp_queue pops head %0d while it is not valid", k);

    a_pop_data :
    assert property (@(posedge clk) disable iff (!rst_n) pop[k] |-> head_data[k] == expected[k])
    else $error("chw_dp_queue head %0d is not the next entry in push order", k);
  end

endmodule

bind chw_dp_queue chw_dp_queue_checker #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_chw_dp_queue_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .pop       (pop),
    .head_valid(head_valid),
    .head_data (head_data),
    .count     (count)
);

bind chw_dp_shift_queue chw_dp_queue_checker #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_chw_dp_queue_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .pop       (pop),
    .head_valid(head_valid),
    .head_data (head_data),
    .count     (count)
);
