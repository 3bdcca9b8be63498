// Synchronous flop FIFO
module chw_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    localparam int PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     WIDTH-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     WIDTH-1:0] pop_data,
    output logic                  empty,
    output logic [COUNT_BITS-1:0] count
);

  logic [DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [PTR_BITS-1:0] write_ptr_q;
  logic [PTR_BITS-1:0] read_ptr_q;
  logic [COUNT_BITS-1:0] count_q;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Storage has no reset; entries are only read after a push wrote them
  always_ff @(posedge clk) begin
    if (push && !full) storage_q[write_ptr_q] <= push_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push && !full) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop && !empty) read_ptr_q <= next_ptr(read_ptr_q);
      if ((push && !full) != (pop && !empty)) begin
        count_q <= (push && !full) ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // An AND-OR read over the entries, because a depth that is not a power of
  // two leaves pointer codes beyond the storage
  always_comb begin
    pop_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      pop_data |= storage_q[entry] & {WIDTH{read_ptr_q == PTR_BITS'(entry)}};
    end
  end
  assign empty = (count_q == '0);
  assign full  = (count_q == COUNT_BITS'(DEPTH));
  assign count = count_q;

endmodule
