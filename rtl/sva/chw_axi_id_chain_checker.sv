// Bound checker for chw_axi_id_chain
module chw_axi_id_chain_checker
  import chw_pkg::*;
  import chw_axi_pkg::*;
#(
    parameter int SLOTS = 64,
    localparam int SLOT_BITS = $clog2(SLOTS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    alloc_valid,
    input logic    [SLOT_BITS-1:0] alloc_slot,
    input logic                    start_valid,
    input logic    [SLOT_BITS-1:0] start_slot,
    input logic                    unblock_valid,
    input logic    [SLOT_BITS-1:0] unblock_slot,
    input logic    [    SLOTS-1:0] pending_q,
    input logic    [    SLOTS-1:0] blocked_q,
    input logic    [    SLOTS-1:0] tail_match,
    input axi_id_t [    SLOTS-1:0] id_q
);

  // Allocation and start
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !pending_q[alloc_slot] || (start_valid && start_slot == alloc_slot))
  else $error("ID chain: slot %0d allocated while pending", alloc_slot);

  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> pending_q[start_slot])
  else $error("ID chain: slot %0d started twice or never allocated", start_slot);

  // Per-ID order: nothing starts behind an unstarted slot of its ID
  a_start_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !blocked_q[start_slot])
  else $error("ID chain: slot %0d started ahead of an older slot of its ID", start_slot);

  a_blocked_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (blocked_q & ~pending_q) == '0);

  // One chain per ID, so at most one tail matches
  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> $onehot0(tail_match))
  else $error("ID chain: two tails of one ID");

  // A start releases its own successor
  a_unblock_successor :
  assert property (@(posedge clk) disable iff (!rst_n)
      unblock_valid |-> pending_q[unblock_slot] && blocked_q[unblock_slot] &&
      id_q[unblock_slot] == id_q[start_slot])
  else $error("ID chain: slot %0d unblocked by another ID", unblock_slot);

endmodule

bind chw_axi_id_chain chw_axi_id_chain_checker #(
    .SLOTS(SLOTS)
) u_chw_axi_id_chain_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_slot   (alloc_slot),
    .start_valid  (start_valid),
    .start_slot   (start_slot),
    .unblock_valid(unblock_valid),
    .unblock_slot (unblock_slot),
    .pending_q    (pending_q),
    .blocked_q    (blocked_q),
    .tail_match   (tail_match),
    .id_q         (id_q)
);
