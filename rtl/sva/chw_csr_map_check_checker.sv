// Bound checker for chw_csr_map_check
module chw_csr_map_check_checker #(
    parameter  int NUM_PORTS  = 8,
    parameter  int WAIT_BITS  = 3,
    localparam int PORT_BITS  = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int WAIT_LIMIT = 2 ** WAIT_BITS - 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                check_arm,
    input logic [NUM_PORTS-1:0]                map_invalid,
    input logic                                illegal_valid,
    input logic [PORT_BITS-1:0]                illegal_port,
    input logic [NUM_PORTS-1:0][WAIT_BITS-1:0] waiting,
    input logic                                stage_taken,
    input logic [PORT_BITS-1:0]                stage_port
);

  // Reference count of waiting requests
  // Our own visit order starts at port 0 after reset and takes one waiting
  // request of the visited port, but never the request of the same cycle.
  logic [PORT_BITS-1:0] visit_q;
  logic [NUM_PORTS-1:0][WAIT_BITS:0] expected_q;
  logic taken;
  logic taken_q;
  logic taken_q2;
  logic [PORT_BITS-1:0] visit_q1;
  logic [PORT_BITS-1:0] visit_q2;

  logic [NUM_PORTS-1:0] visited;

  assign taken = expected_q[visit_q] != '0;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_visit
    assign visited[port] = taken && (visit_q == PORT_BITS'(port));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q <= '0;
      expected_q <= '0;
      taken_q <= 1'b0;
      taken_q2 <= 1'b0;
      visit_q1 <= '0;
      visit_q2 <= '0;
    end else begin
      visit_q <= (visit_q == PORT_BITS'(NUM_PORTS - 1)) ? '0 : visit_q + 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (check_arm && !visited[port]) begin
          if (expected_q[port] < (WAIT_BITS + 1)'(WAIT_LIMIT)) begin
            expected_q[port] <= expected_q[port] + 1'b1;
          end
        end else if (!check_arm && visited[port]) begin
          expected_q[port] <= expected_q[port] - 1'b1;
        end
      end
      taken_q  <= taken;
      taken_q2 <= taken_q;
      visit_q1 <= visit_q;
      visit_q2 <= visit_q1;
    end
  end

  // Each request waits on every port, up to the stated limit
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_waiting_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        (WAIT_BITS + 1)'(waiting[port]) == expected_q[port])
    else
      $error(
          "map check: port %0d holds %0d waiting requests, expected %0d",
          port,
          waiting[port],
          expected_q[port]
      );

    // A waiting request is taken within one round of the ports, so the n-th
    // request waiting on a port is taken within n rounds
    a_waiting_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (waiting[port] != '0) |-> ##[1:NUM_PORTS] (stage_taken && (stage_port == PORT_BITS'(port))))
    else $error("map check: waiting request of port %0d not taken in a round", port);

    c_waiting_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        check_arm && (expected_q[port] == (WAIT_BITS + 1)'(WAIT_LIMIT)));
  end

  // Every taken request gives exactly one report if the map is illegal, and
  // nothing else reports. The flag of the port is written by the same check.
  a_report_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      illegal_valid == (taken_q2 && map_invalid[visit_q2]))
  else
    $error(
        "map check: report %0b, expected %0b for port %0d",
        illegal_valid,
        taken_q2 && map_invalid[visit_q2],
        visit_q2
    );

  a_report_port :
  assert property (@(posedge clk) disable iff (!rst_n) illegal_valid |-> (illegal_port == visit_q2))
  else $error("map check: report names port %0d, expected %0d", illegal_port, visit_q2);

  a_report_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) illegal_valid |-> taken_q2)
  else $error("map check: report without a waiting request");

endmodule

bind chw_csr_map_check chw_csr_map_check_checker #(
    .NUM_PORTS(NUM_PORTS),
    .WAIT_BITS(WAIT_BITS)
) u_chw_csr_map_check_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .check_arm    (check_arm),
    .map_invalid  (map_invalid),
    .illegal_valid(illegal_valid),
    .illegal_port (illegal_port),
    .waiting      (waiting_q),
    .stage_taken  (stage_armed_q),
    .stage_port   (stage_port_q)
);
