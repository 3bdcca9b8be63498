// Top-level testbench: AXI and APB masters, one channel model per channel,
// the reference model, and the test named by +TEST
module tb_hbmc
  import chw_pkg::*;
  import tb_hbmc_pkg::*;
  import rs_check_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int SID_BITS = 2,
    parameter int QUEUE_DEPTH = 64
);

  localparam int NUM_PORTS = 2 * NUM_CHANNELS;
  localparam realtime CLOCK_PERIOD = 2.083ns;
  localparam longint WATCHDOG_CYCLES = 400_000;

  logic clk;
  logic rst_n;

  // DUT ports
  axi_ax_t s_axi_aw[NUM_PORTS];
  logic [NUM_PORTS-1:0] s_axi_awvalid;
  logic [NUM_PORTS-1:0] s_axi_awready;
  axi_w_t s_axi_w[NUM_PORTS];
  logic [NUM_PORTS-1:0] s_axi_wvalid;
  logic [NUM_PORTS-1:0] s_axi_wready;
  axi_b_t s_axi_b[NUM_PORTS];
  logic [NUM_PORTS-1:0] s_axi_bvalid;
  logic [NUM_PORTS-1:0] s_axi_bready;
  axi_ax_t s_axi_ar[NUM_PORTS];
  logic [NUM_PORTS-1:0] s_axi_arvalid;
  logic [NUM_PORTS-1:0] s_axi_arready;
  axi_r_t s_axi_r[NUM_PORTS];
  logic [NUM_PORTS-1:0] s_axi_rvalid;
  logic [NUM_PORTS-1:0] s_axi_rready;
  logic irq;
  phy_cmd_t phy_cmd[NUM_CHANNELS];
  phy_wr_t phy_wr[NUM_PORTS];
  logic [11:0] phy_rd_en[NUM_PORTS];
  phy_rd_t phy_rd[NUM_PORTS];
  logic [2:0] phy_aerr[NUM_CHANNELS];
  logic [2:0] phy_derr[NUM_PORTS];
  phy_delay_t phy_delay[NUM_PORTS];
  logic [NUM_CHANNELS-1:0] phy_reset_n;

  chw_axi_if axi_if[NUM_PORTS] (.clk(clk));
  chw_apb_if apb_if (.clk(clk));

  // Testbench state
  virtual chw_axi_if axi_vif[NUM_PORTS];
  hbmc_ref_model model;
  axi_master masters[NUM_PORTS];
  apb_master apb;
  cmd_decoder decoders[NUM_CHANNELS];
  channel_proxy channels[NUM_CHANNELS];
  timing_t channel_timing[NUM_CHANNELS];
  longint cycle;
  longint watchdog_limit;
  longint read_ui_count[NUM_PORTS];
  bit environment_ready;
  int tb_errors;
  string test_name;

  // Clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // AXI ports to the masters' interfaces
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    assign s_axi_aw[p] = axi_if[p].aw;
    assign s_axi_awvalid[p] = axi_if[p].awvalid;
    assign axi_if[p].awready = s_axi_awready[p];
    assign s_axi_w[p] = axi_if[p].w;
    assign s_axi_wvalid[p] = axi_if[p].wvalid;
    assign axi_if[p].wready = s_axi_wready[p];
    assign axi_if[p].b = s_axi_b[p];
    assign axi_if[p].bvalid = s_axi_bvalid[p];
    assign s_axi_bready[p] = axi_if[p].bready;
    assign s_axi_ar[p] = axi_if[p].ar;
    assign s_axi_arvalid[p] = axi_if[p].arvalid;
    assign axi_if[p].arready = s_axi_arready[p];
    assign axi_if[p].r = s_axi_r[p];
    assign axi_if[p].rvalid = s_axi_rvalid[p];
    assign s_axi_rready[p] = axi_if[p].rready;

    initial axi_vif[p] = axi_if[p];
  end

  // Controller
  chw_hbmc #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SID_BITS(SID_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_aw(s_axi_aw),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_w(s_axi_w),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_b(s_axi_b),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_ar(s_axi_ar),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_r(s_axi_r),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .paddr(apb_if.paddr),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .prdata(apb_if.prdata),
      .pready(apb_if.pready),
      .pslverr(apb_if.pslverr),
      .irq(irq),
      .phy_cmd(phy_cmd),
      .phy_wr(phy_wr),
      .phy_rd_en(phy_rd_en),
      .phy_rd(phy_rd),
      .phy_aerr(phy_aerr),
      .phy_derr(phy_derr),
      .phy_delay(phy_delay),
      .phy_reset_n(phy_reset_n)
  );

  // Host ECC as each channel takes it, for the channel models' check of the
  // ECC pins. The first CTRL write that sets INIT_REQ gives every channel its
  // ECC_EN, and each UPDATE request gives ECC_EN as it stands to the channels
  // it starts. A request refused for its latency shadows gives nothing. The
  // MR1 and MR2 shadows are followed for that check alone.
  bit ctrl_ecc_en;
  bit init_requested;
  logic [7:0] wl_shadow[NUM_CHANNELS];
  logic [7:0] rl_shadow[NUM_CHANNELS];
  wire apb_done = apb_if.psel && apb_if.penable && apb_if.pready && !apb_if.pslverr;

  function automatic bit latency_legal(int channel);
    return wl_shadow[channel][4:0] >= 4 && rl_shadow[channel] >= 4 && rl_shadow[channel] <= 63;
  endfunction

  function automatic bit latency_legal_all();
    foreach (wl_shadow[c]) if (!latency_legal(c)) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_ecc_en <= 1'b1;
      init_requested <= 1'b0;
      foreach (wl_shadow[c]) begin
        wl_shadow[c] <= 8'd8;
        rl_shadow[c] <= 8'd16;
      end
    end else if (apb_done && apb_if.pwrite && apb_if.pstrb[0]) begin
      if (apb_if.paddr == APB_ADDR_BITS'(REG_CTRL)) begin
        ctrl_ecc_en <= apb_if.pwdata[4];
        if (apb_if.pwdata[0] && latency_legal_all()) init_requested <= 1'b1;
      end
      foreach (wl_shadow[c]) begin
        if (apb_if.paddr == APB_ADDR_BITS'(reg_mr(c, 1))) wl_shadow[c] <= apb_if.pwdata[7:0];
        if (apb_if.paddr == APB_ADDR_BITS'(reg_mr(c, 2))) rl_shadow[c] <= apb_if.pwdata[7:0];
      end
    end
  end

  // Channel models
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_channel
    phy_wr_t channel_wr[2];
    logic [11:0] channel_rd_en[2];
    phy_rd_t channel_rd[2];
    logic [2:0] channel_derr[2];
    phy_delay_t channel_delay[2];

    for (genvar pc = 0; pc < 2; pc++) begin : gen_pc
      assign channel_wr[pc] = phy_wr[2*c+pc];
      assign channel_rd_en[pc] = phy_rd_en[2*c+pc];
      assign phy_rd[2*c+pc] = channel_rd[pc];
      assign phy_derr[2*c+pc] = channel_derr[pc];
      assign channel_delay[pc] = phy_delay[2*c+pc];
    end

    hbm3_channel_model #(
        .SID_BITS(SID_BITS),
        .CHANNEL(c),
        .REFI_FROM_ENABLE(1'b1)
    ) u_model (
        .clk(clk),
        .phy_cmd(phy_cmd[c]),
        .phy_wr(channel_wr),
        .phy_rd_en(channel_rd_en),
        .phy_rd(channel_rd),
        .phy_aerr(phy_aerr[c]),
        .phy_derr(channel_derr),
        .phy_delay(channel_delay),
        .phy_reset_n(phy_reset_n[c])
    );

    tb_channel_proxy #(.CHANNEL(c)) u_proxy ();

    // The commit of an update is seen only as UPDATE_BUSY low in a STATUS
    // read. A read before the busy bit was first seen high could come ahead
    // of it, so the mode is handed over at a low read after a high one.
    bit ecc_update_open;
    bit ecc_busy_seen;
    initial u_model.set_host_ecc(hbm3_model_pkg::HOST_ECC_ON);
    always @(posedge clk) begin
      if (!rst_n) begin
        ecc_update_open <= 1'b0;
        ecc_busy_seen <= 1'b0;
        u_model.set_host_ecc(hbm3_model_pkg::HOST_ECC_ON);
      end else if (apb_done && apb_if.pwrite && apb_if.pstrb[0]) begin
        if (apb_if.paddr == APB_ADDR_BITS'(REG_CTRL) && apb_if.pwdata[0] && !init_requested &&
            latency_legal_all()) begin
          ecc_update_open <= 1'b0;
          u_model.set_host_ecc(apb_if.pwdata[4] ? hbm3_model_pkg::HOST_ECC_ON :
                                                  hbm3_model_pkg::HOST_ECC_OFF);
        end
        if (apb_if.paddr == APB_ADDR_BITS'(REG_UPDATE) && apb_if.pwdata[c] &&
            latency_legal(c)) begin
          ecc_update_open <= 1'b1;
          ecc_busy_seen <= 1'b0;
          u_model.request_host_ecc(ctrl_ecc_en ? hbm3_model_pkg::HOST_ECC_ON :
                                                 hbm3_model_pkg::HOST_ECC_OFF);
        end
      end else if (apb_done && !apb_if.pwrite && apb_if.paddr == APB_ADDR_BITS'(REG_STATUS)) begin
        if (apb_if.prdata[STATUS_UPDATE_BUSY_SHIFT+c]) begin
          ecc_busy_seen <= 1'b1;
        end else if (ecc_update_open && ecc_busy_seen) begin
          ecc_update_open <= 1'b0;
          u_model.commit_host_ecc();
        end
      end
    end

    initial channels[c] = u_proxy.make();
  end

  // The interface counts refresh obligations from the enable after
  // initialization, which the pins do not show. The channel models start
  // their tREFI count at the first STATUS read after a reset that shows
  // INIT_DONE, so where refresh was enabled earlier they count late and never
  // early.
  bit refi_count_armed;
  always @(posedge clk) begin
    if (!rst_n) begin
      refi_count_armed <= 1'b1;
    end else if (refi_count_armed && apb_done && !apb_if.pwrite &&
                 apb_if.paddr == APB_ADDR_BITS'(REG_STATUS) &&
                 (apb_if.prdata & STATUS_INIT_DONE) != 0) begin
      refi_count_armed <= 1'b0;
      foreach (channels[c]) channels[c].start_refresh_count();
    end
  end

  // Masters, decoders and counters step on every rising edge. +CMD_TRACE
  // prints every decoded command.
  bit cmd_trace;
  bit reset_clocked;
  initial cmd_trace = $test$plusargs("CMD_TRACE");

  // The decoders start once the controller has had a rising edge in reset.
  // In a simulator that starts registers at zero, such as Verilator, the
  // reset synchronizer's output starts low and never falls, so the controller
  // takes its reset only at the first rising edge and drives an all-zero frame
  // until then, which decodes as six REFpb and three MRS.
  always @(posedge clk) begin
    if (environment_ready) begin
      foreach (masters[p]) masters[p].step(!rst_n, cycle);
      if (reset_clocked) foreach (decoders[c]) decoders[c].decode(phy_cmd[c], cycle);
      if (cmd_trace) foreach (decoders[c]) decoders[c].print_new(c);
      foreach (read_ui_count[p]) read_ui_count[p] += $countones(phy_rd[p].valid);
    end
    if (!rst_n) reset_clocked <= 1'b1;
    cycle <= cycle + 1;
  end

  // A write to REFRESH that leaves REFpb mode while a round is partly done
  bit refresh_per_bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      refresh_per_bank <= 1'b0;
    end else if (apb_if.psel && apb_if.penable && apb_if.pready && apb_if.pwrite &&
                 !apb_if.pslverr && apb_if.paddr == APB_ADDR_BITS'(REG_REFRESH) &&
                 apb_if.pstrb[0]) begin
      if (refresh_per_bank && !apb_if.pwdata[0])
        foreach (channels[c])
        for (int pc = 0; pc < 2; pc++)
        if (channels[c].refresh_round_open(pc)) tb_cover_pkg::hit("refresh_switch_in_round");
      refresh_per_bank <= apb_if.pwdata[0];
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      print_summary();
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
    end
  end

  `include "tests/common.svh"
  `include "tests/test_basic.svh"
  `include "tests/test_ordering.svh"
  `include "tests/test_ecc.svh"
  `include "tests/test_ecc_update.svh"
  `include "tests/test_exclusive.svh"
  `include "tests/test_datapath.svh"
  `include "tests/test_reset.svh"
  `include "tests/test_apb.svh"
  `include "tests/test_timing.svh"
  `include "tests/test_performance.svh"
  `include "tests/test_refresh.svh"
  `include "tests/test_sched.svh"
  `include "tests/test_power.svh"
  `include "tests/test_train.svh"
  `include "tests/test_grant.svh"
  `include "tests/test_refi.svh"
  `include "tests/test_reset_edges.svh"
  `include "tests/test_points.svh"
  `include "tests/test_review.svh"
  `include "tests/test_pickq.svh"
  `include "tests/test_relief.svh"
  `include "tests/test_relief_batch.svh"
  `include "tests/test_wake_stream.svh"
  `include "tests/test_recfg_dp.svh"
  `include "tests/test_collide.svh"
  `include "tests/test_map.svh"
  `include "tests/test_error_log.svh"
  `include "tests/test_bank_group.svh"
  `include "tests/test_batch.svh"
  `include "tests/test_long_burst.svh"
  `include "tests/test_review2.svh"
  `include "tests/test_latency_rule.svh"
  `include "tests/test_review3.svh"
  `include "tests/test_event_counts.svh"
  `include "tests/test_burst_poison.svh"
  `include "tests/test_refi_least.svh"
  `include "tests/test_refpb_least.svh"
  `include "tests/test_checker_cases.svh"
  `include "tests/test_line_order.svh"
  `include "tests/test_aged_pick.svh"
  `include "tests/test_probe.svh"
  `include "tests/test_beside_stream.svh"
  `include "tests/test_deskew_bank0.svh"
  `include "tests/test_sched_live.svh"

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    watchdog_limit = WATCHDOG_CYCLES;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    build_environment();
    run_named_test(test_name);
    finish_test();
  end

endmodule
