// Gate-level stand-in for chw_hbmc: the RTL's ports around the synthesized
// netlist, whose top is renamed chw_hbmc_netlist.
//
// Synthesis flattens every unpacked array port into one vector with element
// 0 in the top bits, so each element is sliced from the top here.
module chw_hbmc
  import chw_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int SID_BITS = 2,
    parameter int QUEUE_DEPTH = 64,
    localparam int NUM_PORTS = 2 * NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    input  axi_ax_t                 s_axi_aw     [NUM_PORTS],
    input  logic    [NUM_PORTS-1:0] s_axi_awvalid,
    output logic    [NUM_PORTS-1:0] s_axi_awready,
    input  axi_w_t                  s_axi_w      [NUM_PORTS],
    input  logic    [NUM_PORTS-1:0] s_axi_wvalid,
    output logic    [NUM_PORTS-1:0] s_axi_wready,
    output axi_b_t                  s_axi_b      [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] s_axi_bvalid,
    input  logic    [NUM_PORTS-1:0] s_axi_bready,
    input  axi_ax_t                 s_axi_ar     [NUM_PORTS],
    input  logic    [NUM_PORTS-1:0] s_axi_arvalid,
    output logic    [NUM_PORTS-1:0] s_axi_arready,
    output axi_r_t                  s_axi_r      [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] s_axi_rvalid,
    input  logic    [NUM_PORTS-1:0] s_axi_rready,

    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [APB_ADDR_BITS-1:0] paddr,
    input  logic [APB_DATA_BITS-1:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [APB_DATA_BITS-1:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq,

    output phy_cmd_t                      phy_cmd    [NUM_CHANNELS],
    output phy_wr_t                       phy_wr     [   NUM_PORTS],
    output logic       [UI_PER_CYCLE-1:0] phy_rd_en  [   NUM_PORTS],
    input  phy_rd_t                       phy_rd     [   NUM_PORTS],
    input  logic       [CK_PER_CYCLE-1:0] phy_aerr   [NUM_CHANNELS],
    input  logic       [CK_PER_CYCLE-1:0] phy_derr   [   NUM_PORTS],
    output phy_delay_t                    phy_delay  [   NUM_PORTS],
    output logic       [NUM_CHANNELS-1:0] phy_reset_n
);

  localparam int AX_BITS = $bits(axi_ax_t);
  localparam int W_BITS = $bits(axi_w_t);
  localparam int B_BITS = $bits(axi_b_t);
  localparam int R_BITS = $bits(axi_r_t);
  localparam int CMD_BITS = $bits(phy_cmd_t);
  localparam int WR_BITS = $bits(phy_wr_t);
  localparam int RD_BITS = $bits(phy_rd_t);
  localparam int DELAY_BITS = $bits(phy_delay_t);

  // Flat port vectors
  logic [NUM_PORTS*AX_BITS-1:0] flat_aw;
  logic [NUM_PORTS*W_BITS-1:0] flat_w;
  logic [NUM_PORTS*B_BITS-1:0] flat_b;
  logic [NUM_PORTS*AX_BITS-1:0] flat_ar;
  logic [NUM_PORTS*R_BITS-1:0] flat_r;
  logic [NUM_CHANNELS*CMD_BITS-1:0] flat_cmd;
  logic [NUM_PORTS*WR_BITS-1:0] flat_wr;
  logic [NUM_PORTS*UI_PER_CYCLE-1:0] flat_rd_en;
  logic [NUM_PORTS*RD_BITS-1:0] flat_rd;
  logic [NUM_CHANNELS*CK_PER_CYCLE-1:0] flat_aerr;
  logic [NUM_PORTS*CK_PER_CYCLE-1:0] flat_derr;
  logic [NUM_PORTS*DELAY_BITS-1:0] flat_delay;

  // Per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int SLOT = NUM_PORTS - 1 - p;

    assign flat_aw[SLOT*AX_BITS+:AX_BITS] = s_axi_aw[p];
    assign flat_w[SLOT*W_BITS+:W_BITS] = s_axi_w[p];
    assign s_axi_b[p] = flat_b[SLOT*B_BITS+:B_BITS];
    assign flat_ar[SLOT*AX_BITS+:AX_BITS] = s_axi_ar[p];
    assign s_axi_r[p] = flat_r[SLOT*R_BITS+:R_BITS];
    assign phy_wr[p] = flat_wr[SLOT*WR_BITS+:WR_BITS];
    assign phy_rd_en[p] = flat_rd_en[SLOT*UI_PER_CYCLE+:UI_PER_CYCLE];
    assign flat_rd[SLOT*RD_BITS+:RD_BITS] = phy_rd[p];
    assign flat_derr[SLOT*CK_PER_CYCLE+:CK_PER_CYCLE] = phy_derr[p];
    assign phy_delay[p] = flat_delay[SLOT*DELAY_BITS+:DELAY_BITS];
  end

  // Per channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    localparam int SLOT = NUM_CHANNELS - 1 - c;

    assign phy_cmd[c] = flat_cmd[SLOT*CMD_BITS+:CMD_BITS];
    assign flat_aerr[SLOT*CK_PER_CYCLE+:CK_PER_CYCLE] = phy_aerr[c];
  end

  chw_hbmc_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_aw     (flat_aw),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_w      (flat_w),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_b      (flat_b),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_ar     (flat_ar),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_r      (flat_r),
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
      .phy_cmd      (flat_cmd),
      .phy_wr       (flat_wr),
      .phy_rd_en    (flat_rd_en),
      .phy_rd       (flat_rd),
      .phy_aerr     (flat_aerr),
      .phy_derr     (flat_derr),
      .phy_delay    (flat_delay),
      .phy_reset_n  (phy_reset_n)
  );

endmodule
