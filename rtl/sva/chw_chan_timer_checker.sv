// Bound checker for chw_chan_timer
module chw_chan_timer_checker
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input half_count_t rrefd_q,
    input half_count_t mrd_q,
    input half_count_t mod_q,
    input half_count_t rdmrs_q,
    input half_count_t exit_q,
    input ready_mask_t rrefd_ready_q,
    input ready_mask_t mrd_ready_q,
    input ready_mask_t mod_ready_q,
    input ready_mask_t rdmrs_ready_q,
    input ready_mask_t exit_ready_q
);

  // Registered masks equal a direct compare of the timers they stand for
  a_rrefd_mask :
  assert property (@(posedge clk) disable iff (!rst_n) rrefd_ready_q == ready_by(rrefd_q))
  else $error("tRREFD mask differs from its timer");

  a_mrd_mask :
  assert property (@(posedge clk) disable iff (!rst_n) mrd_ready_q == ready_by(mrd_q))
  else $error("tMRD mask differs from its timer");

  a_mod_mask :
  assert property (@(posedge clk) disable iff (!rst_n) mod_ready_q == ready_by(mod_q))
  else $error("tMOD mask differs from its timer");

  a_rdmrs_mask :
  assert property (@(posedge clk) disable iff (!rst_n) rdmrs_ready_q == ready_by(rdmrs_q))
  else $error("tRDMRS mask differs from its timer");

  a_exit_mask :
  assert property (@(posedge clk) disable iff (!rst_n) exit_ready_q == ready_by(exit_q))
  else $error("tXP or tXS mask differs from its timer");

endmodule

bind chw_chan_timer chw_chan_timer_checker u_chw_chan_timer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rrefd_q      (rrefd_q),
    .mrd_q        (mrd_q),
    .mod_q        (mod_q),
    .rdmrs_q      (rdmrs_q),
    .exit_q       (exit_q),
    .rrefd_ready_q(rrefd_ready_q),
    .mrd_ready_q  (mrd_ready_q),
    .mod_ready_q  (mod_ready_q),
    .rdmrs_ready_q(rdmrs_ready_q),
    .exit_ready_q (exit_ready_q)
);
