// Bound checker for chw_addr_map
module chw_addr_map_checker
  import chw_pkg::*;
#(
    parameter int CTX_BITS = 1,
    parameter bit OUT_REGISTER = 1'b1
) (
    // A wire stage leaves every port unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                clk,
    input logic                rst_n,
    input logic                in_valid,
    input logic                in_ready,
    input logic                out_valid,
    input logic                out_ready,
    input dram_line_t          out_line,
    input logic                out_decerr,
    input logic [CTX_BITS-1:0] out_ctx
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A wire stage passes its caller's handshake and is checked there
  if (OUT_REGISTER) begin : g_register
    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && !out_ready |=> out_valid && $stable({out_line, out_decerr, out_ctx}))
    else $error("address map: output changed while held");

    a_in_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_ready == (!out_valid || out_ready));

    a_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid && in_ready |=> out_valid);
  end

endmodule

bind chw_addr_map chw_addr_map_checker #(
    .CTX_BITS    (CTX_BITS),
    .OUT_REGISTER(OUT_REGISTER)
) u_chw_addr_map_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_line  (out_line),
    .out_decerr(out_decerr),
    .out_ctx   (out_ctx)
);
