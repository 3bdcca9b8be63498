// Bound checker for chw_csr_errlog
module chw_csr_errlog_checker
  import chw_csr_pkg::*;
#(
    parameter int SOURCES = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    SOURCES-1:0] event_valid,
    input logic [    SOURCES-1:0] event_double,
    input logic [COUNT_BYTES-1:0] count_clear,
    input logic                   reduce_valid,
    input logic [ COUNT_BITS-1:0] log_count
);

  localparam int COUNT_MAX = 2 ** COUNT_BITS - 1;

  int presented;
  int presented_q;

  // Events presented in a cycle reach the counter two cycles later
  assign presented = $countones(event_valid) + $countones(event_double);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) presented_q <= 0;
    else presented_q <= presented;
  end

  a_double_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (event_double & ~event_valid) == '0)
  else $error("chw_csr_errlog: second event from a source with no first");

  a_count_adds_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_clear == '0) && (int'(log_count) + presented_q <= COUNT_MAX)
      |=> int'(log_count) == $past(
      int'(log_count) + presented_q
  ))
  else $error("chw_csr_errlog: counter did not add the events presented");

  a_count_saturates_on_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_clear == '0) && (int'(log_count) + presented_q > COUNT_MAX) |=> (log_count == '1))
  else $error("chw_csr_errlog: counter did not saturate");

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

bind chw_csr_errlog chw_csr_errlog_checker #(
    .SOURCES(SOURCES)
) u_chw_csr_errlog_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .event_valid (event_valid),
    .event_double(event_double),
    .count_clear (count_clear),
    .reduce_valid(reduce_valid_q),
    .log_count   (log_count)
);
