// Read side of the AXI port. Each AR beat is split and mapped into a register
// and takes a ROB row in AR order as it is inserted into the transaction queue
// from there. Lines from the read data path are registered on arrival. Whole bursts
// leave on R in the order their first beat lands, in order within an ID, and a
// line that R is waiting for bypasses the ROB RAM into the R skid buffer.
module chw_axi_rd
  import chw_pkg::*;
  import chw_axi_pkg::*;
#(
    parameter int QUEUE_DEPTH = 64,
    parameter int SID_BITS = 2,
    localparam int ROB_INDEX_BITS = $clog2(QUEUE_DEPTH)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  map_cfg_t                         cfg_map,
    input  logic                             recfg_axi_open,
    input  logic                             fill_done,
    input  logic                             fill_done_next,
    input  axi_ax_t                          s_axi_ar,
    input  logic                             s_axi_arvalid,
    output logic                             s_axi_arready,
    output axi_r_t                           s_axi_r,
    output logic                             s_axi_rvalid,
    input  logic                             s_axi_rready,
    output logic                             axi_txq_rd_valid,
    input  logic                             txq_axi_rd_ready,
    output dram_line_t                       axi_txq_rd_line,
    output qidx_t                            axi_txq_rd_rob_row,
    input  logic                             rdp_axi_rob_valid,
    // The small build leaves the upper row bit unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  qidx_t                            rdp_axi_rob_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [AXI_DATA_BITS-1:0] rdp_axi_rob_data,
    input  line_halves_t                     rdp_axi_rob_poison,
    output logic                             rd_excl_set_valid,
    output axi_id_t                          rd_excl_set_id,
    output logic         [AXI_ADDR_BITS-1:0] rd_excl_set_addr,
    output excl_size_t                       rd_excl_set_size_log2,
    output logic                             rd_decerr_burst,
    output logic                             rd_busy
);

  typedef logic [ROB_INDEX_BITS-1:0] rob_index_t;
  typedef logic [ROB_INDEX_BITS:0] rob_count_t;

  localparam int ROB_WIDTH = AXI_DATA_BITS + LINE_HALVES;

  // AR queue and split
  logic split_busy;
  logic beat_valid;
  // The checker compares the insert valid's flop with it
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_insert;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_insert_next;
  logic beat_ready;
  // The beat's line address was mapped in the split and is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  axi_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  line_halves_t beat_halves;
  dram_line_t beat_dram_line;
  logic beat_map_decerr;

  // Row allocation
  logic [QUEUE_DEPTH-1:0] busy_q;
  logic [QUEUE_DEPTH-1:0] done_q;
  logic [QUEUE_DEPTH-1:0] decerr_q;
  logic [QUEUE_DEPTH-1:0] head_q;
  logic [QUEUE_DEPTH-1:0] last_q;
  logic [QUEUE_DEPTH-1:0] excl_q;
  logic [QUEUE_DEPTH-1:0] next_valid_q;
  axi_id_t [QUEUE_DEPTH-1:0] id_q;
  rob_index_t [QUEUE_DEPTH-1:0] next_q;
  line_halves_t [QUEUE_DEPTH-1:0] halves_q;

  logic free_kept_valid;
  rob_index_t free_kept_row;
  logic free_taken_valid;
  rob_index_t free_taken_row;
  logic offer_hold;
  logic offer_valid_q;
  rob_index_t offer_row_q;
  rob_index_t insert_row_q;
  logic offer_valid_next;
  logic insert_open;
  logic insert_valid_q;
  logic row_avail;
  rob_index_t alloc_row;
  logic alloc;
  rob_index_t split_prev_q;
  logic link_valid;

  // Insert
  logic ins_fire;
  logic decerr_mark;
  logic decerr_head_q;
  rob_index_t decerr_row_q;

  // Read data path write, registered on arrival
  logic write_valid_q;
  rob_index_t write_row_q;
  logic [QUEUE_DEPTH-1:0] write_select_q;
  logic write_head;
  logic write_blocked;
  logic write_last;
  logic write_excl;
  logic write_next_valid;
  rob_index_t write_next;
  axi_id_t write_id;
  logic [AXI_DATA_BITS-1:0] write_data_q;
  line_halves_t write_poison_q;
  line_halves_t write_halves;
  logic write_beat_poison;

  // ID order
  logic [QUEUE_DEPTH-1:0] blocked;
  logic start_valid;
  rob_index_t start_row;
  logic chain_start_q;
  rob_index_t chain_start_row_q;
  logic unblock_valid;
  rob_index_t unblock_row;

  // Ready ring of burst heads
  rob_index_t [QUEUE_DEPTH-1:0] ring_q;
  rob_index_t ring_rd_q;
  rob_index_t ring_wr_q;
  rob_index_t ring_head_q;
  rob_index_t ring_rd_next;
  rob_index_t ring_head_next;
  rob_count_t ring_count_q;
  logic land_head;
  logic landed_q;
  rob_index_t landed_row_q;
  logic push_done;
  logic push_decerr;
  logic push_unblock;
  rob_index_t push_offset_decerr;
  rob_index_t push_offset_unblock;
  rob_count_t push_count;

  // R engine and output stages
  logic eng_active_q;
  logic eng_known_q;
  rob_index_t eng_row_q;
  rob_index_t eng_prev_q;
  logic r2_valid_q;
  axi_id_t r2_id_q;
  logic r2_last_q;
  logic r2_decerr_q;
  logic r2_excl_q;
  line_halves_t r2_halves_q;
  logic r_ready;
  logic burst_decerr_q;

  logic r2_move;
  logic r2_free;
  logic cand_active;
  logic cand_pop;
  logic rob_read;
  rob_index_t rob_read_row;
  logic pop;
  logic bypass_head;
  logic bypass_next;
  logic bypass;
  logic take;
  rob_index_t take_row;
  logic take_last;
  logic take_next_known;
  rob_index_t take_next_row;
  logic read_next_known;
  rob_index_t read_next_row;
  logic arrival_next_known;
  rob_index_t arrival_next_row;
  logic [ROB_WIDTH-1:0] rob_read_data;
  line_halves_t read_poison;
  logic read_beat_poison;
  logic r3_load;
  axi_r_t r3_next;
  logic beat_decerr;

  // AR queue of two bursts and the beat register. ARREADY comes from its own
  // flop, which is low in reset and in the first cycle after it, as the port's
  // ready enable is.
  chw_axi_rd_split #(
      .SID_BITS(SID_BITS)
  ) u_split (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_map         (cfg_map),
      .s_axi_ar        (s_axi_ar),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .beat_valid      (beat_valid),
      .beat_insert     (beat_insert),
      .beat_insert_next(beat_insert_next),
      .beat_ready      (beat_ready),
      .beat            (beat),
      .beat_halves     (beat_halves),
      .beat_dram_line  (beat_dram_line),
      .beat_decerr     (beat_map_decerr),
      .busy            (split_busy)
  );

  // Free row, lowest first, offered from a register. Both possible offers of
  // the next cycle are searched from flops: the lowest free row, and the
  // lowest besides the row offered now, which follows an allocation. The row
  // offered with a waiting insert is held, because a row freed meanwhile must
  // not change the offer. A row freed in this cycle is offered from the next.
  function automatic logic [ROB_INDEX_BITS:0] lowest_free(input logic [QUEUE_DEPTH-1:0] busy);
    logic found;
    rob_index_t row;
    found = 1'b0;
    row   = '0;
    for (int index = QUEUE_DEPTH - 1; index >= 0; index--) begin
      if (!busy[index]) begin
        found = 1'b1;
        row   = rob_index_t'(index);
      end
    end
    return {found, row};
  endfunction

  assign {free_kept_valid, free_kept_row} = lowest_free(busy_q);
  assign {free_taken_valid, free_taken_row} = lowest_free(
      busy_q | (QUEUE_DEPTH'(1) << offer_row_q)
  );

  assign row_avail = offer_valid_q;
  assign alloc_row = offer_row_q;
  assign offer_hold = axi_txq_rd_valid && !txq_axi_rd_ready;

  // Row 0 is free out of reset. The insert output has its own copy of the
  // offered row, to keep the row state's fan-out off the path to the queue.
  // The copy loads only valid offers, so that synthesis does not merge it
  // with the offer register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b1;
      offer_row_q   <= '0;
      insert_row_q  <= '0;
    end else begin
      if (alloc) begin
        offer_valid_q <= free_taken_valid;
        offer_row_q   <= free_taken_row;
        if (free_taken_valid) insert_row_q <= free_taken_row;
      end else if (!offer_hold) begin
        offer_valid_q <= free_kept_valid;
        offer_row_q   <= free_kept_row;
        if (free_kept_valid) insert_row_q <= free_kept_row;
      end
    end
  end

  // The insert valid is one flop, the next cycle's beat, row and fill state,
  // gated only by the open flag of reconfiguration
  assign offer_valid_next = alloc ? free_taken_valid : (offer_hold ? offer_valid_q : free_kept_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) insert_valid_q <= 1'b0;
    else insert_valid_q <= beat_insert_next && offer_valid_next && fill_done_next;
  end

  // Insert from the beat register, where DECERR lines complete without a
  // DRAM access
  assign insert_open = recfg_axi_open && fill_done;
  assign axi_txq_rd_valid = insert_valid_q && recfg_axi_open;
  assign axi_txq_rd_line = beat_dram_line;
  assign axi_txq_rd_rob_row = qidx_t'(insert_row_q);
  assign ins_fire = axi_txq_rd_valid && txq_axi_rd_ready;
  assign decerr_mark = beat_valid && beat_map_decerr;

  assign beat_ready = row_avail && (beat_map_decerr || (insert_open && txq_axi_rd_ready));
  assign alloc = beat_valid && beat_ready;
  assign link_valid = alloc && !beat.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) split_prev_q <= '0;
    else if (alloc) split_prev_q <= alloc_row;
  end

  assign rd_excl_set_valid = ins_fire && beat.first && beat.excl;
  assign rd_excl_set_id = beat.id;
  assign rd_excl_set_addr = beat.excl_addr;
  assign rd_excl_set_size_log2 = beat.excl_size_log2;

  // Lines from the read data path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_valid_q <= 1'b0;
    else write_valid_q <= rdp_axi_rob_valid;
  end

  always_ff @(posedge clk) begin
    if (rdp_axi_rob_valid) begin
      write_row_q <= rob_index_t'(rdp_axi_rob_row);
      write_select_q <= QUEUE_DEPTH'(1) << rob_index_t'(rdp_axi_rob_row);
      write_data_q <= rdp_axi_rob_data;
      write_poison_q <= rdp_axi_rob_poison;
    end
  end

  // Row state of the arriving line, read through the one-hot row select
  // registered on arrival, to keep a row decode off the bypass decision
  always_comb begin
    write_head = |(head_q & write_select_q);
    write_blocked = |(blocked & write_select_q);
    write_last = |(last_q & write_select_q);
    write_excl = |(excl_q & write_select_q);
    write_next_valid = |(next_valid_q & write_select_q);
    write_next = '0;
    write_id = '0;
    write_halves = '0;
    for (int row = 0; row < QUEUE_DEPTH; row++) begin
      if (write_select_q[row]) begin
        write_next |= next_q[row];
        write_id |= id_q[row];
        write_halves |= halves_q[row];
      end
    end
  end

  // Per-ID order of bursts
  chw_axi_id_chain #(
      .SLOTS(QUEUE_DEPTH)
  ) u_id_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc && beat.first),
      .alloc_slot   (alloc_row),
      .alloc_id     (beat.id),
      .start_valid  (chain_start_q),
      .start_slot   (chain_start_row_q),
      .blocked      (blocked),
      .unblock_valid(unblock_valid),
      .unblock_slot (unblock_row)
  );

  // ROB read, pop and bypass
  assign r2_move = r2_valid_q && r_ready;
  assign r2_free = !r2_valid_q || r2_move;
  assign cand_active = eng_active_q && eng_known_q && done_q[eng_row_q];
  assign cand_pop = !eng_active_q && (ring_count_q != '0);
  assign rob_read = r2_free && (cand_active || cand_pop);
  assign rob_read_row = eng_active_q ? eng_row_q : ring_head_q;
  assign pop = rob_read && !eng_active_q;

  // Bypass. The line the R engine waits for, or the head of a burst when the
  // engine and the ring are idle, goes from the arrival register into the R
  // skid buffer. A head bypasses only when no ring push is pending, so bursts
  // still leave in the order their first lines land.
  assign bypass_head = write_valid_q && write_head && !write_blocked
      && !eng_active_q && (ring_count_q == '0) && !landed_q && !decerr_head_q && !unblock_valid;
  assign bypass_next = write_valid_q && eng_active_q && eng_known_q && (eng_row_q == write_row_q);
  assign bypass = (bypass_head || bypass_next) && !r2_valid_q && r_ready;

  assign start_valid = pop || (bypass && bypass_head);
  assign start_row = bypass ? write_row_q : rob_read_row;

  // The successor of the row taken, looked up for the ROB read and for the
  // arrival side by side, so that the bypass decision only picks between them
  assign read_next_known = next_valid_q[rob_read_row]
      || (link_valid && (split_prev_q == rob_read_row));
  assign read_next_row = next_valid_q[rob_read_row] ? next_q[rob_read_row] : alloc_row;
  assign arrival_next_known = write_next_valid || (link_valid && (split_prev_q == write_row_q));
  assign arrival_next_row = write_next_valid ? write_next : alloc_row;

  assign take = rob_read || bypass;
  assign take_row = bypass ? write_row_q : rob_read_row;
  assign take_last = bypass ? write_last : last_q[rob_read_row];
  assign take_next_known = bypass ? arrival_next_known : read_next_known;
  assign take_next_row = bypass ? arrival_next_row : read_next_row;

  // The ring push of a landed head and the start of a burst in the ID chain
  // take effect one cycle late, which keeps the ring and chain updates short
  assign land_head = write_valid_q && write_head && !write_blocked && !(bypass && bypass_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= 1'b0;
      landed_row_q <= '0;
      chain_start_q <= 1'b0;
      chain_start_row_q <= '0;
    end else begin
      landed_q <= land_head;
      if (land_head) landed_row_q <= write_row_q;
      chain_start_q <= start_valid;
      if (start_valid) chain_start_row_q <= start_row;
    end
  end

  // Ready ring pushes. A DECERR head is pushed in the cycle after its
  // allocation, once the ID chain has said whether it is blocked. A head
  // unblocked in the cycle its data lands is pushed once, by the unblock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decerr_head_q <= 1'b0;
      decerr_row_q  <= '0;
    end else begin
      decerr_head_q <= decerr_mark && alloc && beat.first;
      if (decerr_mark && alloc) decerr_row_q <= alloc_row;
    end
  end

  assign push_done = landed_q;
  assign push_decerr = decerr_head_q && !blocked[decerr_row_q];
  assign push_unblock = unblock_valid && (done_q[unblock_row]
      || (write_valid_q && (write_row_q == unblock_row)));
  assign push_offset_decerr = rob_index_t'(push_done);
  assign push_offset_unblock = rob_index_t'(push_done) + rob_index_t'(push_decerr);
  assign push_count = rob_count_t'(push_done) + rob_count_t'(push_decerr)
      + rob_count_t'(push_unblock);

  // The ring head is kept in its own register, so that a pop does not put
  // the ring's read mux in front of the successor lookup. It is the entry at
  // the next read position after this cycle's pushes.
  assign ring_rd_next = ring_rd_q + rob_index_t'(pop);

  always_comb begin
    ring_head_next = ring_q[ring_rd_next];
    if (push_done && (ring_wr_q == ring_rd_next)) ring_head_next = landed_row_q;
    if (push_decerr && (ring_wr_q + push_offset_decerr == ring_rd_next)) begin
      ring_head_next = decerr_row_q;
    end
    if (push_unblock && (ring_wr_q + push_offset_unblock == ring_rd_next)) begin
      ring_head_next = unblock_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
      ring_rd_q <= '0;
      ring_wr_q <= '0;
      ring_head_q <= '0;
      ring_count_q <= '0;
    end else begin
      if (push_done) ring_q[ring_wr_q] <= landed_row_q;
      if (push_decerr) ring_q[ring_wr_q+push_offset_decerr] <= decerr_row_q;
      if (push_unblock) ring_q[ring_wr_q+push_offset_unblock] <= unblock_row;
      if (push_count != '0) ring_wr_q <= ring_wr_q + rob_index_t'(push_count);
      if (pop) ring_rd_q <= ring_rd_next;
      ring_head_q <= ring_head_next;
      if ((push_count != '0) || pop) ring_count_q <= ring_count_q + push_count - rob_count_t'(pop);
    end
  end

  // Row state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      done_q <= '0;
      decerr_q <= '0;
      head_q <= '0;
      last_q <= '0;
      excl_q <= '0;
      next_valid_q <= '0;
      id_q <= '0;
      next_q <= '0;
      halves_q <= '0;
    end else begin
      if (rob_read) busy_q[rob_read_row] <= 1'b0;
      if (bypass) busy_q[write_row_q] <= 1'b0;
      if (write_valid_q) done_q[write_row_q] <= 1'b1;
      if (link_valid) begin
        next_valid_q[split_prev_q] <= 1'b1;
        next_q[split_prev_q] <= alloc_row;
      end
      if (alloc) begin
        busy_q[alloc_row] <= 1'b1;
        done_q[alloc_row] <= beat_map_decerr;
        decerr_q[alloc_row] <= beat_map_decerr;
        head_q[alloc_row] <= beat.first;
        last_q[alloc_row] <= beat.last;
        excl_q[alloc_row] <= beat.excl;
        next_valid_q[alloc_row] <= 1'b0;
        id_q[alloc_row] <= beat.id;
        halves_q[alloc_row] <= beat_halves;
      end
    end
  end

  // R engine. It walks the rows of the burst on R, and when a row's successor
  // is not split yet it waits and takes the link as it is made.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_active_q <= 1'b0;
      eng_known_q <= 1'b0;
      eng_row_q <= '0;
      eng_prev_q <= '0;
    end else if (take) begin
      eng_active_q <= !take_last;
      eng_known_q <= take_next_known;
      eng_row_q <= take_next_row;
      eng_prev_q <= take_row;
    end else if (eng_active_q && !eng_known_q && link_valid && (split_prev_q == eng_prev_q)) begin
      eng_known_q <= 1'b1;
      eng_row_q   <= alloc_row;
    end
  end

  // ROB
  chw_ram_1r1w #(
      .WIDTH(ROB_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_rob (
      .clk    (clk),
      .wr_en  (write_valid_q),
      .wr_addr(write_row_q),
      .wr_data({write_poison_q, write_data_q}),
      .wr_mask('1),
      .rd_en  (rob_read),
      .rd_addr(rob_read_row),
      .rd_data(rob_read_data)
  );

  // R2, where the RAM output register holds the data while r2_valid_q is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
      r2_id_q <= '0;
      r2_last_q <= 1'b0;
      r2_decerr_q <= 1'b0;
      r2_excl_q <= 1'b0;
      r2_halves_q <= '0;
    end else if (rob_read) begin
      r2_valid_q <= 1'b1;
      r2_id_q <= id_q[rob_read_row];
      r2_last_q <= last_q[rob_read_row];
      r2_decerr_q <= decerr_q[rob_read_row];
      r2_excl_q <= excl_q[rob_read_row];
      r2_halves_q <= halves_q[rob_read_row];
    end else if (r2_move) begin
      r2_valid_q <= 1'b0;
    end
  end

  // A beat is poisoned by the halves its byte lanes come from, so a narrow
  // beat of a clean half reads OKAY beside an uncorrectable one
  assign read_poison = rob_read_data[AXI_DATA_BITS+:LINE_HALVES];
  assign write_beat_poison = |(write_poison_q & write_halves);
  assign read_beat_poison = |(read_poison & r2_halves_q);

  // R beat into the skid buffer. A bypass needs R2 empty and R2 moves only
  // when full, so R2's valid picks the source and the late bypass decision
  // stays off the data mux.
  always_comb begin
    if (!r2_valid_q) begin
      r3_next.id   = write_id;
      r3_next.data = write_data_q;
      r3_next.last = write_last;
      r3_next.user = write_beat_poison;
      beat_decerr  = 1'b0;
      if (write_beat_poison) r3_next.resp = AXI_RESP_SLVERR;
      else if (write_excl) r3_next.resp = AXI_RESP_EXOKAY;
      else r3_next.resp = AXI_RESP_OKAY;
    end else begin
      r3_next.id   = r2_id_q;
      r3_next.data = r2_decerr_q ? '0 : rob_read_data[AXI_DATA_BITS-1:0];
      r3_next.last = r2_last_q;
      r3_next.user = read_beat_poison && !r2_decerr_q;
      beat_decerr  = r2_decerr_q;
      if (r2_decerr_q) r3_next.resp = AXI_RESP_DECERR;
      else if (read_beat_poison) r3_next.resp = AXI_RESP_SLVERR;
      else if (r2_excl_q) r3_next.resp = AXI_RESP_EXOKAY;
      else r3_next.resp = AXI_RESP_OKAY;
    end
  end

  assign r3_load = r2_move || bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) burst_decerr_q <= 1'b0;
    else if (r3_load) burst_decerr_q <= !r3_next.last && (burst_decerr_q || beat_decerr);
  end

  // R leaves from registers, and s_axi_rready reaches only the skid buffer
  chw_skid_buffer #(
      .WIDTH($bits(axi_r_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r3_load),
      .in_ready (r_ready),
      .in_data  (r3_next),
      .out_valid(s_axi_rvalid),
      .out_ready(s_axi_rready),
      .out_data (s_axi_r)
  );

  assign rd_decerr_burst = r3_load && r3_next.last && (burst_decerr_q || beat_decerr);

  assign rd_busy = split_busy || (|busy_q) || r2_valid_q || s_axi_rvalid || chain_start_q
      || write_valid_q || decerr_head_q;

endmodule
