// Bound checker for chw_skid_buffer
module chw_skid_buffer_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid_q,
    input logic [WIDTH-1:0] skid_data_q
);

  // Ready toward the source is a flop, so it never depends on out_ready
  a_in_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == !skid_valid_q);

  // The skid entry is used only behind a held output
  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid);
  a_skid_fills_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && out_valid && !out_ready |=> skid_valid_q && out_valid);

  // A held output keeps its data
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Order: the skid entry leaves before any later arrival
  a_skid_drains_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid_q && out_ready |=> out_valid && (out_data == $past(
      skid_data_q
  )));

  // An arrival at a free output is on it in the next cycle
  a_straight_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && (!out_valid || out_ready) |=> out_valid && (out_data == $past(
      in_data
  )));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, skid_valid_q}));

endmodule

bind chw_skid_buffer chw_skid_buffer_checker #(
    .WIDTH(WIDTH)
) u_chw_skid_buffer_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .skid_valid_q(skid_valid_q),
    .skid_data_q (skid_data_q)
);
