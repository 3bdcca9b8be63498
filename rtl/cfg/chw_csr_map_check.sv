// Address map permutation check, one port per cycle
//
// We visit the ports in turn and check in two stages that the selects of the
// DRAM line-address bits that exist in this build are in range and cover
// every line-address bit, which for equal counts means no two are equal. Every
// request adds one to a count of waiting requests on each port, and each visit
// to a port with a waiting request takes one of them and reports the port if
// its map is illegal. Requests that come back to back thus get a report each.
module chw_csr_map_check
  import chw_pkg::*;
#(
    parameter  int NUM_PORTS = 8,
    parameter  int SID_BITS  = 2,
    localparam int PORT_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int WAIT_BITS = 3
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  map_cfg_t                 map_cfg      [NUM_PORTS],
    input  logic                     check_arm,
    output logic     [NUM_PORTS-1:0] map_invalid,
    output logic                     illegal_valid,
    output logic     [PORT_BITS-1:0] illegal_port
);

  localparam int LINE_BITS = COL_PAIR_BITS + BA_BITS + SID_BITS + ROW_BITS;
  localparam int SID_FIRST = COL_PAIR_BITS + BA_BITS;

  typedef logic [LINE_ADDR_BITS-1:0][LINE_ADDR_SEL_BITS-1:0] sel_t;

  // Fields of SID bits the build does not have take no part in the check
  function automatic logic field_present(input int field);
    return (field < SID_FIRST) || (field >= SID_FIRST + MAX_SID_BITS) ||
        (field < SID_FIRST + SID_BITS);
  endfunction

  logic [PORT_BITS-1:0] visit_port_q;
  logic [NUM_PORTS-1:0][WAIT_BITS-1:0] waiting_q;
  logic [NUM_PORTS-1:0][WAIT_BITS-1:0] waiting_next;
  logic [NUM_PORTS-1:0] waiting_taken;
  sel_t stage_sel_q;
  logic [PORT_BITS-1:0] stage_port_q;
  logic stage_armed_q;
  logic stage_valid_q;
  logic [LINE_BITS-1:0] covered;
  logic out_of_range;
  logic stage_bad;
  logic [NUM_PORTS-1:0] invalid_q;
  logic illegal_valid_q;
  logic [PORT_BITS-1:0] illegal_port_q;

  // Visit order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_port_q <= '0;
    end else begin
      visit_port_q <= (visit_port_q == PORT_BITS'(NUM_PORTS - 1)) ? '0 : visit_port_q + 1'b1;
    end
  end

  // Waiting requests per port
  // A request that finds the count full shares the report of the last one
  // waiting. The check in the request's own cycle takes only an older request,
  // so a port sampled in that cycle is checked again on its next visit.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      waiting_taken[port] = (visit_port_q == PORT_BITS'(port)) && (waiting_q[port] != '0);
      waiting_next[port]  = waiting_q[port];
      if (check_arm && !waiting_taken[port]) begin
        if (waiting_q[port] != '1) waiting_next[port] = waiting_q[port] + 1'b1;
      end else if (!check_arm && waiting_taken[port]) begin
        waiting_next[port] = waiting_q[port] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (check_arm || (waiting_taken != '0)) begin
      waiting_q <= waiting_next;
    end
  end

  // Sample stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_sel_q   <= '0;
      stage_port_q  <= '0;
      stage_armed_q <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      stage_sel_q   <= map_cfg[visit_port_q].sel;
      stage_port_q  <= visit_port_q;
      stage_armed_q <= waiting_taken[visit_port_q];
      stage_valid_q <= 1'b1;
    end
  end

  // Check stage
  always_comb begin
    covered = '0;
    out_of_range = 1'b0;
    for (int field = 0; field < LINE_ADDR_BITS; field++) begin
      if (field_present(field)) begin
        for (int target = 0; target < LINE_BITS; target++) begin
          if (int'(stage_sel_q[field]) == target) covered[target] = 1'b1;
        end
        if (int'(stage_sel_q[field]) >= LINE_BITS) out_of_range = 1'b1;
      end
    end
  end

  assign stage_bad = out_of_range || (covered != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_q <= '0;
      illegal_valid_q <= 1'b0;
      illegal_port_q <= '0;
    end else begin
      if (stage_valid_q) invalid_q[stage_port_q] <= stage_bad;
      illegal_valid_q <= stage_valid_q && stage_armed_q && stage_bad;
      illegal_port_q  <= stage_port_q;
    end
  end

  assign map_invalid   = invalid_q;
  assign illegal_valid = illegal_valid_q;
  assign illegal_port  = illegal_port_q;

endmodule
