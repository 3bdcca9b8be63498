// Bound checker for chw_csr
module chw_csr_checker
  import chw_pkg::*;
  import chw_csr_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    localparam int NUM_PORTS = 2 * NUM_CHANNELS
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic          [APB_ADDR_BITS-1:0] paddr,
    input logic          [APB_DATA_BITS-1:0] pwdata,
    input logic          [              3:0] pstrb,
    input logic          [APB_DATA_BITS-1:0] prdata,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              write_global,
    input logic          [ NUM_CHANNELS-1:0] write_mr,
    input logic          [    NUM_PORTS-1:0] write_port,
    input logic          [    WORD_BITS-1:0] write_index,
    input logic          [              3:0] write_strobe,
    input logic                              irq,
    input logic          [EVENT_CLASSES-1:0] irq_status,
    input logic          [EVENT_CLASSES-1:0] irq_enable,
    input logic          [EVENT_CLASSES-1:0] irq_status_clear_bits,
    input logic                              init_req,
    input logic          [ NUM_CHANNELS-1:0] update_req,
    input logic          [ NUM_CHANNELS-1:0] latency_legal,
    input logic                              arfm_req,
    input logic          [              1:0] arfm_level,
    input logic                              dev_arfm,
    input logic          [ NUM_CHANNELS-1:0] wdqs_req,
    input logic          [    NUM_PORTS-1:0] deskew_req,
    input logic          [ NUM_CHANNELS-1:0] sr_enter,
    input logic          [ NUM_CHANNELS-1:0] sr_exit,
    input train_result_t                     train_result         [NUM_PORTS],
    input phy_delay_t                        port_delay           [NUM_PORTS]
);

  logic [APB_ADDR_BITS+APB_DATA_BITS+4:0] transfer;
  logic [APB_ADDR_BITS+APB_DATA_BITS+4:0] transfer_q;
  logic transfer_stable;
  logic response_known;
  logic write_access;

  assign transfer = {paddr, pwrite, pwdata, pstrb};
  assign response_known = !$isunknown({prdata, pslverr});
  assign write_access = psel && penable && pready &&
      (write_global || (write_mr != '0) || (write_port != '0));

  always_ff @(posedge clk) transfer_q <= transfer;

  assign transfer_stable = (transfer == transfer_q);

  // APB master sequence
  a_apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("chw_csr: PENABLE without PSEL");

  a_apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel && !penable))
  else $error("chw_csr: access phase without a setup phase");

  // The transfer holds from its setup phase to the end of its access phase
  property p_transfer_held(start);
    @(posedge clk) disable iff (!rst_n) start |=> psel && penable && transfer_stable;
  endproperty

  a_apb_stable_while_waiting :
  assert property (p_transfer_held(psel && penable && !pready))
  else $error("chw_csr: transfer changed during a wait state");

  a_apb_setup_then_access :
  assert property (p_transfer_held(psel && !penable))
  else $error("chw_csr: setup phase not followed by its access phase");

  a_apb_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("chw_csr: PENABLE held after a completed transfer");

  // APB slave responses
  a_apb_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> response_known)
  else $error("chw_csr: unknown response");

  // The flops see the reset for one more edge than this checker does, so the
  // count starts in the cycle after the release edge. A transfer held across
  // the release takes its address again and waits one cycle more.
  a_apb_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable && $past(rst_n) |=> !pready ##1 pready)
  else $error("chw_csr: a transfer without exactly one wait state");

  a_apb_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready && $past(rst_n && psel && penable && !pready) |=> pready)
  else $error("chw_csr: more than two wait states");

  // The access phase acts on what its own setup phase decoded
  a_decode_from_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |->
      (write_index == paddr[9:2]) && (write_strobe == pstrb))
  else $error("chw_csr: access phase with the decode of another transfer");

  a_no_write_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) write_access |-> pwrite && !pslverr)
  else $error("chw_csr: write taken on a read or a PSLVERR transfer");

  // Interrupt and sticky status
  a_irq_equals_status_and_enable :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("chw_csr: irq differs from status and enable");

  for (genvar event_class = 0; event_class < EVENT_CLASSES; event_class++) begin : g_sticky
    a_status_clears_only_on_write :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        irq_status[event_class]
    ) |-> $past(
        irq_status_clear_bits[event_class]
    ))
    else $error("chw_csr: status bit %0d cleared without a write", event_class);
  end

  // Requests
  a_init_req_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) init_req |=> init_req)
  else $error("chw_csr: initialization request dropped");

  a_update_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (update_req != '0) |=> (update_req == '0))
  else $error("chw_csr: update request longer than one cycle");

  a_arfm_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) arfm_req |=> !arfm_req)
  else $error("chw_csr: ARFM request longer than one cycle");

  // Training and power requests
  property p_pulse(logic [NUM_PORTS-1:0] request);
    @(posedge clk) disable iff (!rst_n) (request != '0) |=> (request == '0);
  endproperty

  property p_from_write(logic [NUM_PORTS-1:0] request);
    @(posedge clk) disable iff (!rst_n) (request != '0) |-> $past(write_access);
  endproperty

  a_wdqs_req_pulse :
  assert property (p_pulse(NUM_PORTS'(wdqs_req)))
  else $error("chw_csr: WDQS training request longer than one cycle");

  a_deskew_req_pulse :
  assert property (p_pulse(deskew_req))
  else $error("chw_csr: deskew request longer than one cycle");

  a_sr_enter_pulse :
  assert property (p_pulse(NUM_PORTS'(sr_enter)))
  else $error("chw_csr: self-refresh entry request longer than one cycle");

  a_sr_exit_pulse :
  assert property (p_pulse(NUM_PORTS'(sr_exit)))
  else $error("chw_csr: self-refresh exit request longer than one cycle");

  a_requests_from_write :
  assert property (p_from_write(
      NUM_PORTS'(wdqs_req) | deskew_req | NUM_PORTS'(sr_enter) | NUM_PORTS'(sr_exit)
  ))
  else $error("chw_csr: training or power request without a register write");

  a_sr_enter_exit_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (sr_enter & sr_exit) == '0)
  else $error("chw_csr: self-refresh entry and exit requested together");

  // A training load wins over a register write in the same cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_load
    // Keep a registered copy of the code. Under Verilator, $past of a field of
    // an unpacked-array element stops the build, and $past of a copy failed
    // on every port but port 0.
    phy_delay_t load_code_q;
    always_ff @(posedge clk) load_code_q <= train_result[port].code;

    a_load_wdqs :
    assert property (@(posedge clk) disable iff (!rst_n) train_result[port].load_wdqs |=>
        port_delay[port].wdqs_code == load_code_q.wdqs_code)
    else $error("chw_csr: WDQS code of port %0d not loaded", port);

    a_load_rd :
    assert property (@(posedge clk) disable iff (!rst_n) train_result[port].load_rd |=>
        port_delay[port].rd_code == load_code_q.rd_code)
    else $error("chw_csr: read codes of port %0d not loaded", port);

    a_load_wr :
    assert property (@(posedge clk) disable iff (!rst_n) train_result[port].load_wr |=>
        port_delay[port].wr_code == load_code_q.wr_code)
    else $error("chw_csr: write codes of port %0d not loaded", port);
  end

  // Requests with RL or WL outside the data paths' range are refused
  a_init_req_latency :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(init_req) |-> $past(latency_legal == '1))
  else $error("chw_csr: INIT_REQ taken with an MR1 or MR2 shadow out of range");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_latency
    a_update_req_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_req[channel] |-> $past(latency_legal[channel]))
    else $error("chw_csr: update of channel %0d taken with MR1 or MR2 out of range", channel);
  end

  a_arfm_req_legal :
  assert property (@(posedge clk) disable iff (!rst_n) arfm_req |-> dev_arfm || (arfm_level == 2'b00))
  else $error("chw_csr: ARFM request for a level the device does not have");

endmodule

bind chw_csr chw_csr_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chw_csr_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .write_global         (write_global_q),
    .write_mr             (write_mr_q),
    .write_port           (write_port_q),
    .write_index          (write_index_q),
    .write_strobe         (write_strobe_q),
    .irq                  (irq),
    .irq_status           (irq_status_q),
    .irq_enable           (irq_enable_q),
    .irq_status_clear_bits(irq_status_clear ? write_ones : '0),
    .init_req             (csr_init_req),
    .update_req           (csr_update_req),
    .latency_legal        (latency_legal),
    .arfm_req             (csr_arfm_req),
    .arfm_level           (csr_arfm_level),
    .dev_arfm             (refresh_q.dev_arfm),
    .wdqs_req             (csr_train_wdqs_req),
    .deskew_req           (csr_train_deskew_req),
    .sr_enter             (csr_pwr_sr_enter),
    .sr_exit              (csr_pwr_sr_exit),
    .train_result         (train_csr_result),
    .port_delay           (port_delay)
);
