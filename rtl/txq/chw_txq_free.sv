// Free entry of a queue, chosen one cycle ahead
//
// The free entry takes every inserted line, so its select fans out to every
// entry's insert path. We search the registered valid bits a cycle ahead for
// the lowest and the highest free entry, and the allocation of this cycle only
// selects between them, which keeps the search out of the insert paths. An
// entry freed in this cycle is found in the next one.
module chw_txq_free
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    localparam int INDEX_BITS  = $clog2(QUEUE_DEPTH)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [QUEUE_DEPTH-1:0] valid_q,
    input  logic                   allocate,
    output logic                   found_q,
    output logic [ INDEX_BITS-1:0] index_q,
    output logic [QUEUE_DEPTH-1:0] onehot_q
);

  logic lowest_found;
  logic [INDEX_BITS-1:0] lowest_index;
  logic [INDEX_BITS-1:0] highest_index;
  logic found_next;
  logic [INDEX_BITS-1:0] index_next;
  logic [QUEUE_DEPTH-1:0] onehot_next;

  // Lowest and highest clear bit, both from the same registered state
  always_comb begin
    logic [MAX_QUEUE_DEPTH-1:0] padded;
    logic [MAX_QUEUE_DEPTH-1:0] reversed;
    logic [QIDX_BITS:0] lowest;
    logic [QIDX_BITS-1:0] highest;
    padded = '1;
    padded[QUEUE_DEPTH-1:0] = valid_q;
    for (int i = 0; i < MAX_QUEUE_DEPTH; i++) reversed[i] = padded[MAX_QUEUE_DEPTH-1-i];
    lowest = first_clear(padded);
    // Any clear bit is also found from the top, so only the index is kept
    highest = QIDX_BITS'(first_clear(reversed));
    lowest_found = lowest[QIDX_BITS];
    lowest_index = lowest[INDEX_BITS-1:0];
    highest_index = INDEX_BITS'(MAX_QUEUE_DEPTH - 1 - int'(highest));
  end

  // The entry allocated now is the registered one, which is still clear in
  // valid_q, so it can be the lowest
  always_comb begin
    if (allocate && found_q && lowest_index == index_q) begin
      found_next = lowest_found && highest_index != lowest_index;
      index_next = highest_index;
    end else begin
      found_next = lowest_found;
      index_next = lowest_index;
    end
    onehot_next = '0;
    onehot_next[index_next] = found_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q  <= 1'b1;
      index_q  <= '0;
      onehot_q <= QUEUE_DEPTH'(1);
    end else begin
      found_q  <= found_next;
      index_q  <= index_next;
      onehot_q <= onehot_next;
    end
  end

endmodule
