// Simulation body of the ASAP7 register-file macros (fakeregfile_*) for runs
// with the macros in place of the behavioural RAM. Enables and mask bits are
// active high, the read data holds while ren_in is low, and a read and a write
// of one row on the same edge return the old data.
module fakeregfile_model #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    localparam int ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [ADDR_BITS-1:0] raddr_in,
    output logic [    WIDTH-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [ADDR_BITS-1:0] waddr_in,
    input  logic [    WIDTH-1:0] wdata_in,
    input  logic [    WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory_q[raddr_in];
  end

endmodule
