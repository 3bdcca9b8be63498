// Bound checker for chw_age_matrix
module chw_age_matrix_checker #(
    parameter int DEPTH = 64,
    parameter int PORTS = 1,
    parameter int RANK_BITS = 1,
    localparam int INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            insert_valid,
    input logic [INDEX_BITS-1:0]                           insert_index,
    input logic [     PORTS-1:0][DEPTH-1:0]                request,
    input logic [     PORTS-1:0][DEPTH-1:0][RANK_BITS-1:0] rank,
    input logic [     PORTS-1:0][DEPTH-1:0]                grant,
    input logic [     DEPTH-1:0][DEPTH-1:0]                older
);

  logic [INDEX_BITS-1:0] last_index_q;
  logic [DEPTH-1:0] inserted_row;
  logic [DEPTH-1:0] inserted_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_index_q <= '0;
    else last_index_q <= insert_index;
  end

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      inserted_row[j] = older[last_index_q][j];
      inserted_column[j] = (j != int'(last_index_q)) && !older[j][last_index_q];
    end
  end

  // An insert makes its entry the youngest
  a_insert_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_valid |=> inserted_row == '0 && inserted_column == '0)
  else $error("age matrix: entry %0d is not the youngest after its insert", last_index_q);

  // One grant per port, to a requester, whenever any entry requests
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [DEPTH-1:0] port_request;
    logic [DEPTH-1:0] port_grant;
    logic [RANK_BITS-1:0] top_rank;
    logic [DEPTH-1:0] granted_below_top;
    logic known;

    assign port_request = request[p];
    assign port_grant = grant[p];

    always_comb begin
      top_rank = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (request[p][i] && rank[p][i] > top_rank) top_rank = rank[p][i];
      end
      for (int i = 0; i < DEPTH; i++) granted_below_top[i] = grant[p][i] && rank[p][i] != top_rank;
    end

    // The window leaves the request of an empty slot's port unknown and
    // never uses its grant, so only known requests are checked
    assign known = !$isunknown(port_request);

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) known |-> $onehot0(port_grant))
    else $error("age matrix port %0d grants %0d entries", p, $countones(port_grant));

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) known |-> (port_grant & ~port_request) == '0)
    else $error("age matrix port %0d grants an entry that does not request", p);

    a_grant_found :
    assert property (@(posedge clk) disable iff (!rst_n) known && |port_request |-> |port_grant)
    else $error("age matrix port %0d grants nothing with requests pending", p);

    a_grant_top_rank :
    assert property (@(posedge clk) disable iff (!rst_n) known |-> granted_below_top == '0)
    else $error("age matrix port %0d grants below the highest requested rank", p);
  end

endmodule

bind chw_age_matrix chw_age_matrix_checker #(
    .DEPTH    (DEPTH),
    .PORTS    (PORTS),
    .RANK_BITS(RANK_BITS)
) u_chw_age_matrix_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .insert_valid(insert_valid),
    .insert_index(insert_index),
    .request     (request),
    .rank        (rank),
    .grant       (grant),
    .older       (older)
);
