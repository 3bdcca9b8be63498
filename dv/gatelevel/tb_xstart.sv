// Reset from an unknown state: the netlist starts with every register at x,
// reset is asserted from time zero, and every control output must be known
// from the last reset cycle on.
module tb_xstart
  import chw_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int SID_BITS = 0,
    parameter int QUEUE_DEPTH = 32
);

  localparam int NUM_PORTS = 2 * NUM_CHANNELS;
  localparam realtime CLOCK_PERIOD = 2.083ns;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  logic clk;
  logic rst_n;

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
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_BITS-1:0] paddr;
  logic [APB_DATA_BITS-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_BITS-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  phy_cmd_t phy_cmd[NUM_CHANNELS];
  phy_wr_t phy_wr[NUM_PORTS];
  logic [UI_PER_CYCLE-1:0] phy_rd_en[NUM_PORTS];
  phy_rd_t phy_rd[NUM_PORTS];
  logic [CK_PER_CYCLE-1:0] phy_aerr[NUM_CHANNELS];
  logic [CK_PER_CYCLE-1:0] phy_derr[NUM_PORTS];
  phy_delay_t phy_delay[NUM_PORTS];
  logic [NUM_CHANNELS-1:0] phy_reset_n;

  int errors;
  int cycle;

  chw_hbmc #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SID_BITS    (SID_BITS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_aw     (s_axi_aw),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_w      (s_axi_w),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_b      (s_axi_b),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_ar     (s_axi_ar),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_r      (s_axi_r),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .phy_cmd      (phy_cmd),
      .phy_wr       (phy_wr),
      .phy_rd_en    (phy_rd_en),
      .phy_rd       (phy_rd),
      .phy_aerr     (phy_aerr),
      .phy_derr     (phy_derr),
      .phy_delay    (phy_delay),
      .phy_reset_n  (phy_reset_n)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Idle inputs, known from time zero
  initial begin
    rst_n = 1'b0;
    s_axi_awvalid = '0;
    s_axi_wvalid = '0;
    s_axi_bready = '1;
    s_axi_arvalid = '0;
    s_axi_rready = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      s_axi_aw[p] = '0;
      s_axi_w[p]  = '0;
      s_axi_ar[p] = '0;
      phy_rd[p]   = '0;
      phy_derr[p] = '0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) phy_aerr[c] = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Control outputs that hold x
  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(s_axi_awready)) names = {names, " s_axi_awready"};
    if ($isunknown(s_axi_wready)) names = {names, " s_axi_wready"};
    if ($isunknown(s_axi_bvalid)) names = {names, " s_axi_bvalid"};
    if ($isunknown(s_axi_arready)) names = {names, " s_axi_arready"};
    if ($isunknown(s_axi_rvalid)) names = {names, " s_axi_rvalid"};
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(irq)) names = {names, " irq"};
    if ($isunknown(phy_reset_n)) names = {names, " phy_reset_n"};
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ($isunknown(phy_cmd[c])) names = {names, $sformatf(" phy_cmd[%0d]", c)};
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ($isunknown(phy_wr[p].valid)) names = {names, $sformatf(" phy_wr[%0d].valid", p)};
      if ($isunknown(phy_rd_en[p])) names = {names, $sformatf(" phy_rd_en[%0d]", p)};
      if ($isunknown(phy_delay[p].wdqs_run))
        names = {names, $sformatf(" phy_delay[%0d].wdqs_run", p)};
    end
    return names;
  endfunction

  // Check from the last reset cycle on, just before each rising edge
  initial begin
    string names;
    errors = 0;
    for (cycle = 0; cycle < RESET_CYCLES + CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      if (cycle >= RESET_CYCLES - 1) begin
        names = unknown_controls();
        if (names != "") begin
          errors++;
          if (errors <= 10) $error("cycle %0d: unknown control outputs:%s", cycle, names);
        end
      end
    end
    if (errors == 0) begin
      $display(
          "tb_xstart: every control output known from the last reset cycle through %0d cycles after it",
          CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
