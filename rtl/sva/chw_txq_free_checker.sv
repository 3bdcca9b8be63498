// Bound checker for chw_txq_free
module chw_txq_free_checker #(
    parameter  int QUEUE_DEPTH = 64,
    localparam int INDEX_BITS  = $clog2(QUEUE_DEPTH)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [QUEUE_DEPTH-1:0] valid_q,
    input logic                   found_q,
    input logic [ INDEX_BITS-1:0] index_q,
    input logic [QUEUE_DEPTH-1:0] onehot_q
);

  // The offered entry is free, also right after the previous one was taken
  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) found_q |-> !valid_q[index_q])
  else $error("free entry %0d offered while in use", index_q);

  a_onehot_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      onehot_q == (QUEUE_DEPTH'(found_q) << index_q));

  // Two free entries leave one after an allocation, so the queue stays open
  a_found_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(~valid_q) >= 2 |=> found_q)
  else $error("queue reported full with free entries");

endmodule

bind chw_txq_free chw_txq_free_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chw_txq_free_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid_q (valid_q),
    .found_q (found_q),
    .index_q (index_q),
    .onehot_q(onehot_q)
);
