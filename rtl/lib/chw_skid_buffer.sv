// Output register with a skid entry for a valid/ready interface. The output
// and the upstream ready both come from flops, so the downstream ready only
// reaches the load enables and the refill mux, and a full-rate stream passes
// with no bubble and no added latency.
module chw_skid_buffer #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;

  logic in_fire;
  logic out_free;

  assign in_ready = !skid_valid_q;
  assign in_fire  = in_valid && !skid_valid_q;
  assign out_free = !out_valid_q || out_ready;

  // The output takes the skid entry first, then a new arrival. An arrival
  // that finds the output held waits in the skid entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_free) out_valid_q <= skid_valid_q || in_fire;
      skid_valid_q <= !out_free && (skid_valid_q || in_fire);
    end
  end

  // The data registers load whenever they may, valid or not, which keeps
  // in_valid off their enables
  always_ff @(posedge clk) begin
    if (out_free) out_data_q <= skid_valid_q ? skid_data_q : in_data;
  end

  always_ff @(posedge clk) begin
    if (!skid_valid_q) skid_data_q <= in_data;
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
