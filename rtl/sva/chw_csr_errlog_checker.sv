// Bound checker for chw_csr_errlog
module chw_csr_errlog_checker
  import chw_csr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [COUNT_BYTES-1:0] count_clear,
    input logic                   reduce_valid,
    input logic [ COUNT_BITS-1:0] log_count
);

  a_count_never_drops :
  assert property (@(posedge clk) disable iff (!rst_n) (count_clear == '0) |=> log_count >= $past(
      log_count
  ))
  else $error("chw_csr_errlog: counter dropped without a clear");

  a_count_moves_on_event :
  assert property (@(posedge clk) disable iff (!rst_n) (count_clear == '0) && !reduce_valid |=> $stable(
      log_count
  ))
  else $error("chw_csr_errlog: counter moved without an event");

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) (count_clear == '0) && (log_count == '1) |=>
      (log_count == '1))
  else $error("chw_csr_errlog: counter left saturation");

  // Carries can only raise the top byte, so it drops only when its own strobe clears it
  a_top_byte_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !count_clear[COUNT_BYTES-1] |=>
      log_count[COUNT_BITS-1-:8] >= $past(
      log_count[COUNT_BITS-1-:8]
  ))
  else $error("chw_csr_errlog: counter byte cleared without its strobe");

endmodule

bind chw_csr_errlog chw_csr_errlog_checker u_chw_csr_errlog_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .count_clear (count_clear),
    .reduce_valid(reduce_valid_q),
    .log_count   (log_count)
);
