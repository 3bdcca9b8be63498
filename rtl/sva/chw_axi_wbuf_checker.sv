// Bound checker for chw_axi_wbuf: write-port queue and read bypass
module chw_axi_wbuf_checker
  import chw_pkg::*;
  import chw_axi_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int QUEUE_DEPTH = 64,
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int ROW_INDEX_BITS = $clog2(QUEUE_DEPTH)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [    COUNT_BITS-1:0] queue_count_q,
    input logic [    COUNT_BITS-1:0] push_count,
    input logic                      queue_empty,
    input logic                      ram_write,
    input logic                      write_valid,
    input logic [ROW_INDEX_BITS-1:0] write_row,
    input logic [ AXI_DATA_BITS-1:0] write_data,
    input logic [    LINE_BYTES-1:0] write_strb,
    input logic                      fill_write,
    input logic [ROW_INDEX_BITS-1:0] fill_row,
    input logic [ AXI_DATA_BITS-1:0] fill_data,
    input logic [    LINE_BYTES-1:0] fill_mask,
    input logic                      read,
    input logic [ROW_INDEX_BITS-1:0] read_row,
    input logic [ AXI_DATA_BITS-1:0] read_data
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

  // Reference rows with every arrival applied at once, a fill before the W
  // beat of the same cycle
  logic [QUEUE_DEPTH-1:0][AXI_DATA_BITS-1:0] model_data_q;
  logic [QUEUE_DEPTH-1:0][LINE_BYTES-1:0] model_known_q;
  logic [QUEUE_DEPTH-1:0][AXI_DATA_BITS-1:0] model_data_next;
  logic [QUEUE_DEPTH-1:0][LINE_BYTES-1:0] model_known_next;
  logic [AXI_DATA_BITS-1:0] expected_q;
  logic [LINE_BYTES-1:0] expected_known_q;
  logic read_q;
  logic [AXI_DATA_BITS-1:0] compare_mask;

  always_comb begin
    model_data_next  = model_data_q;
    model_known_next = model_known_q;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (fill_write && fill_mask[byte_index]) begin
        model_data_next[fill_row][8*byte_index+:8] = fill_data[8*byte_index+:8];
        model_known_next[fill_row][byte_index] = 1'b1;
      end
      if (write_valid && write_strb[byte_index]) begin
        model_data_next[write_row][8*byte_index+:8] = write_data[8*byte_index+:8];
        model_known_next[write_row][byte_index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_known_q <= '0;
      read_q <= 1'b0;
      expected_known_q <= '0;
    end else begin
      model_known_q <= model_known_next;
      read_q <= read;
      if (read) expected_known_q <= model_known_next[read_row];
    end
  end

  always_ff @(posedge clk) begin
    model_data_q <= model_data_next;
    if (read) expected_q <= model_data_next[read_row];
  end

  always_comb begin
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      compare_mask[8*byte_index+:8] = {8{expected_known_q[byte_index]}};
    end
  end

  // A read sees every byte written before it and in its own cycle, also
  // those still queued for the RAM
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q |-> ((read_data ^ expected_q) & compare_mask) == '0)
  else $error("write buffer row read misses a written byte");

endmodule

bind chw_axi_wbuf chw_axi_wbuf_checker #(
    .DEPTH      (chw_axi_pkg::WBUF_QUEUE_DEPTH),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chw_axi_wbuf_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .queue_count_q(queue_count_q),
    .push_count   (push_count),
    .queue_empty  (queue_empty),
    .ram_write    (ram_write),
    .write_valid  (write_valid),
    .write_row    (write_row),
    .write_data   (write_data),
    .write_strb   (write_strb),
    .fill_write   (fill_write),
    .fill_row     (fill_entry.row),
    .fill_data    (fill_entry.data),
    .fill_mask    (fill_mask),
    .read         (wdp_axi_wbuf_rd_en),
    .read_row     (read_row),
    .read_data    (axi_wdp_wbuf_rd_data)
);
