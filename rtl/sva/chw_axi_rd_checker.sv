// Bound checker for chw_axi_rd: ROB rows, ready ring and R engine
module chw_axi_rd_checker
  import chw_pkg::*;
#(
    parameter int QUEUE_DEPTH = 64,
    localparam int ROB_INDEX_BITS = $clog2(QUEUE_DEPTH)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      alloc,
    input logic [ROB_INDEX_BITS-1:0] alloc_row,
    input logic [   QUEUE_DEPTH-1:0] busy_q,
    input logic [   QUEUE_DEPTH-1:0] done_q,
    input logic [   QUEUE_DEPTH-1:0] decerr_q,
    input logic [   QUEUE_DEPTH-1:0] blocked,
    input logic                      rdp_axi_rob_valid,
    input logic [               5:0] rdp_axi_rob_row,
    input logic                      write_valid_q,
    input logic [ROB_INDEX_BITS-1:0] write_row_q,
    input logic                      offer_valid_q,
    input logic                      offer_hold,
    input logic [ROB_INDEX_BITS-1:0] offer_row_q,
    input logic [ROB_INDEX_BITS-1:0] insert_row_q,
    input logic                      insert_valid_q,
    input logic                      beat_insert,
    input logic                      fill_done,
    input logic                      alloc_decerr,
    input logic                      r3_load,
    input logic                      bypass,
    input logic [ROB_INDEX_BITS-1:0] ring_head_q,
    input logic [ROB_INDEX_BITS-1:0] ring_head_entry,
    input logic                      r_ready,
    input logic                      take,
    input logic [ROB_INDEX_BITS-1:0] take_row,
    input logic                      start_valid,
    input logic [ROB_INDEX_BITS-1:0] start_row,
    input logic [  ROB_INDEX_BITS:0] ring_count_q,
    input logic                      rob_read,
    input logic                      eng_active_q,
    input line_halves_t              alloc_halves,
    input line_halves_t              rdp_axi_rob_poison,
    input logic                      r2_valid_q,
    input logic                      r2_decerr_q,
    input logic [               1:0] r3_resp,
    input logic                      r3_user
);

  // A row is allocated only when free
  a_rob_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !busy_q[alloc_row]);

  // The offered row is free, and a row offered with a waiting insert stays
  // offered
  a_offer_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid_q |-> !busy_q[offer_row_q]);
  a_insert_row_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid_q |-> insert_row_q == offer_row_q);
  a_insert_valid_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_valid_q == (beat_insert && offer_valid_q && fill_done));
  a_offer_row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_hold |=> offer_valid_q && (offer_row_q == $past(
      offer_row_q
  )));

  // The read data path writes only reserved rows that wait for data, one
  // cycle after the line arrives
  a_rob_arrival_registered :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q == $past(rdp_axi_rob_valid));
  a_rob_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q |-> busy_q[write_row_q] && !done_q[write_row_q] && !decerr_q[write_row_q]);
  a_rob_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdp_axi_rob_valid |-> (32'(rdp_axi_rob_row) < QUEUE_DEPTH));
  a_decerr_completes :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && alloc_decerr |=> done_q[$past(
      alloc_row
  )] && decerr_q[$past(
      alloc_row
  )]);

  // A ROB read and a bypass never take a row in the same cycle
  a_take_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(rob_read && bypass));

  // R beats enter the skid buffer only while it has room
  a_r_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n) r3_load |-> r_ready);

  // A row leaves once, after its data
  a_rob_take_busy :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> busy_q[take_row]);
  a_rob_read_done :
  assert property (@(posedge clk) disable iff (!rst_n) rob_read |-> done_q[take_row]);

  // Bursts start only when no older burst of their ID waits
  a_start_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !blocked[start_row]);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !eng_active_q);

  // The head register mirrors the ring entry at the read position
  a_ring_head_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_count_q != '0 |-> ring_head_q == ring_head_entry);

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ring_count_q) <= QUEUE_DEPTH);

  // Poison. The checker keeps each row's halves from its allocation and the
  // poison of each half from the read data path, and a beat must answer
  // SLVERR with RUSER exactly when a half under its lanes is poisoned. A row
  // read into R2 can be allocated again while its beat waits there, so the
  // expected answer is taken at the read.
  line_halves_t row_halves[QUEUE_DEPTH];
  line_halves_t row_poison[QUEUE_DEPTH];
  logic [ROB_INDEX_BITS-1:0] r2_row;
  logic r2_poisoned;
  logic [ROB_INDEX_BITS-1:0] beat_row;
  logic beat_poisoned;

  function automatic logic row_poisoned(input logic [ROB_INDEX_BITS-1:0] row);
    return |(row_poison[row] & row_halves[row]);
  endfunction

  always_ff @(posedge clk) begin
    if (alloc) row_halves[alloc_row] <= alloc_halves;
    if (rdp_axi_rob_valid) row_poison[ROB_INDEX_BITS'(rdp_axi_rob_row)] <= rdp_axi_rob_poison;
    if (rob_read) begin
      r2_row <= take_row;
      r2_poisoned <= row_poisoned(take_row);
    end
  end

  assign beat_row = r2_valid_q ? r2_row : write_row_q;
  assign beat_poisoned = r2_valid_q ? r2_poisoned : row_poisoned(write_row_q);

  a_beat_poison_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_load && !(r2_valid_q && r2_decerr_q) |-> r3_user == beat_poisoned)
  else
    $error(
        "R beat of row %0d: RUSER %0b, its halves' poison %0b",
        $sampled(beat_row),
        $sampled(r3_user),
        $sampled(beat_poisoned)
    );
  a_beat_poison_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_load && !(r2_valid_q && r2_decerr_q) |-> (r3_resp == AXI_RESP_SLVERR) == beat_poisoned)
  else
    $error(
        "R beat of row %0d: RRESP %0d, its halves' poison %0b",
        $sampled(beat_row),
        $sampled(r3_resp),
        $sampled(beat_poisoned)
    );
  a_decerr_beat_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_load && r2_valid_q && r2_decerr_q |-> !r3_user && r3_resp == AXI_RESP_DECERR);

endmodule

bind chw_axi_rd chw_axi_rd_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chw_axi_rd_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc            (alloc),
    .alloc_row        (alloc_row),
    .busy_q           (busy_q),
    .done_q           (done_q),
    .decerr_q         (decerr_q),
    .blocked          (blocked),
    .rdp_axi_rob_valid(rdp_axi_rob_valid),
    .rdp_axi_rob_row  (rdp_axi_rob_row),
    .write_valid_q    (write_valid_q),
    .write_row_q      (write_row_q),
    .offer_valid_q    (offer_valid_q),
    .offer_hold       (offer_hold),
    .offer_row_q      (offer_row_q),
    .insert_row_q     (insert_row_q),
    .insert_valid_q   (insert_valid_q),
    .beat_insert      (beat_insert),
    .fill_done        (fill_done),
    .alloc_decerr     (decerr_mark),
    .r3_load          (r3_load),
    .bypass           (bypass),
    .ring_head_q      (ring_head_q),
    .ring_head_entry  (ring_q[ring_rd_q]),
    .r_ready          (r_ready),
    .take             (take),
    .take_row         (take_row),
    .start_valid      (start_valid),
    .start_row        (start_row),
    .ring_count_q     (ring_count_q),
    .rob_read         (rob_read),
    .eng_active_q     (eng_active_q),
    .alloc_halves     (beat_halves),
    .rdp_axi_rob_poison(rdp_axi_rob_poison),
    .r2_valid_q       (r2_valid_q),
    .r2_decerr_q      (r2_decerr_q),
    .r3_resp          (r3_next.resp),
    .r3_user          (r3_next.user)
);
