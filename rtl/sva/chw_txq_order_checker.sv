// Bound checker of the order of the requests of one line in chw_txq
module chw_txq_order_checker
  import chw_pkg::*;
  import chw_txq_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 64,
    localparam int INDEX_BITS  = $clog2(QUEUE_DEPTH)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [QUEUE_DEPTH-1:0] read_alloc,
    input dram_line_t                   read_insert_line,
    input logic                         read_insert_wait,
    // Only the index bits of this depth name an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input qidx_t                        read_insert_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [QUEUE_DEPTH-1:0] read_wait_valid,
    input qidx_t      [QUEUE_DEPTH-1:0] read_wait_index,
    input logic       [QUEUE_DEPTH-1:0] read_taken,
    input logic       [QUEUE_DEPTH-1:0] write_valid,
    input dram_line_t [QUEUE_DEPTH-1:0] write_line,
    input logic       [QUEUE_DEPTH-1:0] write_alloc,
    input dram_line_t                   write_insert_line,
    input logic                         write_insert_wait,
    // Only the index bits of this depth name an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input qidx_t                        write_insert_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [QUEUE_DEPTH-1:0] write_wait_valid,
    input qidx_t      [QUEUE_DEPTH-1:0] write_wait_index,
    input logic       [QUEUE_DEPTH-1:0] write_taken,
    // reads of a line among themselves, and writes after reads
    input logic       [QUEUE_DEPTH-1:0] read_valid,
    input dram_line_t [QUEUE_DEPTH-1:0] read_line,
    input logic       [QUEUE_DEPTH-1:0] read_prior_valid,
    input logic       [QUEUE_DEPTH-1:0][INDEX_BITS-1:0] read_prior_index,
    input logic       [QUEUE_DEPTH-1:0] write_prior_valid,
    // Only the index bits of this depth name an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input qidx_t      [QUEUE_DEPTH-1:0] write_prior_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         bypass_take,
    input dram_line_t                   bypass_line,
    // column issue window
    input logic                         pick_fire,
    input win_t                         free_slot,
    input logic       [WINDOW_DEPTH-1:0] slot_valid,
    input win_req_t   [WINDOW_DEPTH-1:0] slot_req,
    input col_cand_t  [  CAND_PORTS-1:0] cand,
    input logic       [  CAND_PORTS-1:0] cand_grant
);

  logic [INDEX_BITS-1:0] read_target;
  logic [INDEX_BITS-1:0] write_target;
  logic [QUEUE_DEPTH-1:0] read_dangling;
  logic [QUEUE_DEPTH-1:0] write_dangling;

  assign read_target  = read_insert_index[INDEX_BITS-1:0];
  assign write_target = write_insert_index[INDEX_BITS-1:0];

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      read_dangling[i]  = read_wait_valid[i] && !write_valid[read_wait_index[i][INDEX_BITS-1:0]];
      write_dangling[i] = write_wait_valid[i] && !write_valid[write_wait_index[i][INDEX_BITS-1:0]];
    end
  end

  // A wait set at insert names a queued write of the same line
  a_read_wait_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      |read_alloc && read_insert_wait |->
      write_valid[read_target] && write_line[read_target] == read_insert_line)
  else $error("read waits for write entry %0d of another line", read_target);

  a_write_wait_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      |write_alloc && write_insert_wait |->
      write_valid[write_target] && write_line[write_target] == write_insert_line)
  else $error("write waits for write entry %0d of another line", write_target);

  // A wait lasts until its write retires, and no longer
  a_wait_on_queued_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_dangling == '0 && write_dangling == '0)
  else $error("a wait names a write entry that has left the queue");

  // Nothing is picked while it waits
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (read_taken & read_wait_valid) == '0)
  else $error("read picked ahead of the write it waits for");

  a_write_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (write_taken & write_wait_valid) == '0)
  else $error("write picked ahead of the older write of its line");

  // Insert cycle of every queued entry and pick order of every window slot,
  // kept here so that the order is checked without the queue's own bits
  localparam int STAMP_BITS = 32;
  logic [STAMP_BITS-1:0] now_q;
  logic [STAMP_BITS-1:0] read_stamp_q[QUEUE_DEPTH];
  logic [STAMP_BITS-1:0] write_stamp_q[QUEUE_DEPTH];
  logic [STAMP_BITS-1:0] slot_stamp_q[WINDOW_DEPTH];
  logic [CAND_PORTS-1:0] read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      read_open_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      for (int k = 0; k < CAND_PORTS; k++) begin
        if (cand[k].valid && cand_grant[k] && cand[k].req.cmd == COL_RD) begin
          read_open_q[k] <= !cand[k].last;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (read_alloc[i]) read_stamp_q[i] <= now_q;
      if (write_alloc[i]) write_stamp_q[i] <= now_q;
    end
    if (pick_fire) slot_stamp_q[free_slot] <= now_q;
  end

  function automatic logic older_read_queued(input dram_line_t line, input int self,
                                             input logic [STAMP_BITS-1:0] stamp);
    logic found;
    found = 1'b0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (j != self && read_valid[j] && read_line[j] == line && read_stamp_q[j] < stamp) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic [QUEUE_DEPTH-1:0] read_before_read;
  logic [QUEUE_DEPTH-1:0] write_before_read;
  logic bypass_before_read;
  logic [CAND_PORTS-1:0] cand_before_slot;
  logic [CAND_PORTS-1:0] write_splits_read;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      read_before_read[i] = read_taken[i] && older_read_queued(read_line[i], i, read_stamp_q[i]);
      write_before_read[i] = write_taken[i] &&
          older_read_queued(write_line[i], QUEUE_DEPTH, write_stamp_q[i]);
    end
    bypass_before_read = bypass_take && older_read_queued(bypass_line, QUEUE_DEPTH, now_q);
    for (int k = 0; k < CAND_PORTS; k++) begin
      cand_before_slot[k] = 1'b0;
      for (int t = 0; t < WINDOW_DEPTH; t++) begin
        if (cand[k].valid && slot_valid[t] && win_t'(t) != cand[k].win_slot &&
            slot_req[t].line == slot_req[cand[k].win_slot].line &&
            slot_stamp_q[t] < slot_stamp_q[cand[k].win_slot]) begin
          cand_before_slot[k] = 1'b1;
        end
      end
      write_splits_read[k] = cand[k].valid && cand_grant[k] && cand[k].req.cmd == COL_WR &&
          read_open_q[1-k] && slot_req[cand[1-k].win_slot].line == slot_req[cand[k].win_slot].line;
    end
  end

  // Reads of a line are picked in insert order, and a write after every
  // older read of its line
  a_read_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_before_read == '0)
  else $error("read picked ahead of an older read of its line");

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_before_read == '0)
  else $error("write picked ahead of an older read of its line");

  a_bypass_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !bypass_before_read)
  else $error("read bypassed past a queued read of its line");

  // The window offers a request only once no older slot holds its line, and
  // no write of a line goes between the two bursts of a read of it
  a_window_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) cand_before_slot == '0)
  else $error("window offers a request ahead of an older one of its line");

  a_read_not_split :
  assert property (@(posedge clk) disable iff (!rst_n) write_splits_read == '0)
  else $error("write granted between the bursts of a read of its line");

  // The queue's own order bits name a queued read of the same line. Every
  // entry is checked by one property, which names each entry that fails.
  logic [QUEUE_DEPTH-1:0] read_prior_lost;
  logic [QUEUE_DEPTH-1:0] write_prior_lost;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      read_prior_lost[i] = read_valid[i] && read_prior_valid[i] &&
          !(read_valid[read_prior_index[i]] && read_line[read_prior_index[i]] == read_line[i]);
      write_prior_lost[i] = write_valid[i] && write_prior_valid[i] &&
          !(read_valid[write_prior_index[i][INDEX_BITS-1:0]] &&
            read_line[write_prior_index[i][INDEX_BITS-1:0]] == write_line[i]);
    end
  end

  // The loop index and the copy of the reports are static because an action
  // block cannot declare them
  int report_entry;
  logic [QUEUE_DEPTH-1:0] report_lost;

  a_read_prior_queued :
  assert property (@(posedge clk) disable iff (!rst_n) read_prior_lost == '0)
  else begin
    report_lost = $sampled(read_prior_lost);
    for (report_entry = 0; report_entry < QUEUE_DEPTH; report_entry++) begin
      if (report_lost[report_entry] !== 1'b0) begin
        $error("read entry %0d orders after a lost read", report_entry);
      end
    end
  end

  a_write_prior_queued :
  assert property (@(posedge clk) disable iff (!rst_n) write_prior_lost == '0)
  else begin
    report_lost = $sampled(write_prior_lost);
    for (report_entry = 0; report_entry < QUEUE_DEPTH; report_entry++) begin
      if (report_lost[report_entry] !== 1'b0) begin
        $error("write entry %0d orders after a lost read", report_entry);
      end
    end
  end

endmodule

bind chw_txq chw_txq_order_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chw_txq_order_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .read_alloc        (u_rdq.alloc),
    .read_insert_line  (u_rdq.insert_line),
    .read_insert_wait  (u_rdq.insert_wait_valid),
    .read_insert_index (u_rdq.insert_wait_index),
    .read_wait_valid   (u_rdq.wait_valid_q),
    .read_wait_index   (u_rdq.wait_index_q),
    .read_taken        (u_rdq.taken),
    .write_valid       (u_wrq.valid_q),
    .write_line        (u_wrq.line_q),
    .write_alloc       (u_wrq.alloc),
    .write_insert_line (u_wrq.insert_line),
    .write_insert_wait (u_wrq.insert_wait_valid),
    .write_insert_index(u_wrq.match_index),
    .write_wait_valid  (u_wrq.wait_valid_q),
    .write_wait_index  (u_wrq.wait_index_q),
    .write_taken       (u_wrq.taken),
    .read_valid        (u_rdq.valid_q),
    .read_line         (u_rdq.line_q),
    .read_prior_valid  (u_rdq.prior_valid_q),
    .read_prior_index  (u_rdq.prior_index_q),
    .write_prior_valid (u_wrq.prior_read_valid_q),
    .write_prior_index (u_wrq.prior_read_index_q),
    .bypass_take       (bypass_take),
    .bypass_line       (axi_txq_rd_line),
    .pick_fire         (u_window.pick_fire),
    .free_slot         (u_window.free_slot),
    .slot_valid        (u_window.slot_valid_q),
    .slot_req          (u_window.slot_req_q),
    .cand              (col_cand_q),
    .cand_grant        (pack_txq_col_grant)
);
