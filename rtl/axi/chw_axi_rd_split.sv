// AR queue and split of the read side. The beat offered to the transaction
// queue sits in registers with its DRAM line already mapped, so the insert
// leaves the port from flops. An AR that finds the beat register free, or
// freeing, is split and mapped in the cycle it is accepted; one that finds it
// busy waits in the pending entry, and ARREADY is a copy of that entry's
// emptiness.
module chw_axi_rd_split
  import chw_pkg::*;
  import chw_axi_pkg::*;
#(
    parameter int SID_BITS = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    input  map_cfg_t     cfg_map,
    // AxCACHE, AxPROT and AxQOS are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_ax_t      s_axi_ar,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         s_axi_arvalid,
    output logic         s_axi_arready,
    output logic         beat_valid,
    output logic         beat_insert,
    output logic         beat_insert_next,
    input  logic         beat_ready,
    output axi_beat_t    beat,
    output line_halves_t beat_halves,
    output dram_line_t   beat_dram_line,
    output logic         beat_decerr,
    output logic         busy
);

  // Burst fields that the later beats of a burst need
  typedef struct packed {
    axi_id_t id;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic excl;
    logic [AXI_ADDR_BITS-1:0] excl_addr;
    excl_size_t excl_size_log2;
  } burst_ctx_t;

  logic arready_q;
  logic pending_valid_q;
  axi_ax_t pending_q;

  logic beat_valid_q;
  logic beat_insert_q;
  logic first_q;
  logic last_q;
  logic [AXI_ADDR_BITS-1:0] addr_q;
  logic [7:0] remaining_q;
  burst_ctx_t ctx_q;
  dram_line_t dram_line_q;
  logic decerr_q;

  logic ar_fire;
  logic more;
  logic load;
  // AxCACHE, AxPROT and AxQOS are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  axi_ax_t source;
  /* verilator lint_on UNUSEDSIGNAL */
  logic source_valid;
  burst_ctx_t source_ctx;
  logic next_valid;
  logic [AXI_ADDR_BITS-1:0] next_addr;
  logic [AXI_ADDR_BITS-1:0] step_addr;
  logic [7:0] next_remaining;
  logic next_last;
  axi_line_t held_line;
  dram_line_t ar_dram_line;
  logic ar_decerr;
  dram_line_t held_dram_line;
  logic held_decerr;
  dram_line_t next_dram_line;
  logic next_decerr;
  logic pending_take;
  logic pending_valid_next;

  excl_shape_t source_excl;

  // Burst source
  assign ar_fire = s_axi_arvalid && arready_q;
  assign more = beat_valid_q && !last_q;
  assign load = !beat_valid_q || beat_ready;
  assign source = pending_valid_q ? pending_q : s_axi_ar;
  assign source_valid = pending_valid_q || ar_fire;

  // Burst context, with its exclusive shape
  assign source_excl = axi_excl_shape(source.lock, source.addr[EXCL_MAX_LOG2-1:0], source.len,
                                       source.size);

  always_comb begin
    source_ctx.id = source.id;
    source_ctx.len = source.len;
    source_ctx.size = source.size;
    source_ctx.burst = source.burst;
    source_ctx.excl = source_excl.legal;
    source_ctx.excl_addr = source.addr;
    source_ctx.excl_size_log2 = source_excl.size_log2;
  end

  // Address of the beat after the registered one
  assign step_addr = axi_next_beat_addr(addr_q, ctx_q.size, ctx_q.len, ctx_q.burst);

  // Next beat, the rest of this burst first
  assign next_valid = more || source_valid;
  assign next_addr = more ? step_addr : source.addr;
  assign next_remaining = more ? remaining_q - 1'b1 : source.len;
  assign next_last = more ? (remaining_q == 8'd1) : (source.len == '0);

  // The AR port has a map of its own, so that its 800 ps input budget meets
  // the bit select directly and not behind the source and beat muxes. The
  // other map takes the next beat of the burst or the pending burst.
  assign held_line = more ? step_addr[AXI_ADDR_BITS-1:LINE_OFFSET_BITS] :
      pending_q.addr[AXI_ADDR_BITS-1:LINE_OFFSET_BITS];

  chw_addr_map #(
      .SID_BITS    (SID_BITS),
      .CTX_BITS    (1),
      .OUT_REGISTER(1'b0)
  ) u_map_ar (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_map   (cfg_map),
      .in_valid  (1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_line   (s_axi_ar.addr[AXI_ADDR_BITS-1:LINE_OFFSET_BITS]),
      .in_ctx    (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_valid (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready (1'b1),
      .out_line  (ar_dram_line),
      .out_decerr(ar_decerr),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_ctx   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  chw_addr_map #(
      .SID_BITS    (SID_BITS),
      .CTX_BITS    (1),
      .OUT_REGISTER(1'b0)
  ) u_map_held (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_map   (cfg_map),
      .in_valid  (1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_line   (held_line),
      .in_ctx    (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_valid (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready (1'b1),
      .out_line  (held_dram_line),
      .out_decerr(held_decerr),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_ctx   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign next_dram_line = (more || pending_valid_q) ? held_dram_line : ar_dram_line;
  assign next_decerr = (more || pending_valid_q) ? held_decerr : ar_decerr;

  // Beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_insert_q <= 1'b0;
      first_q <= 1'b0;
      last_q <= 1'b0;
      remaining_q <= '0;
    end else if (load) begin
      beat_valid_q <= next_valid;
      beat_insert_q <= next_valid && !next_decerr;
      first_q <= !more;
      last_q <= next_last;
      remaining_q <= next_remaining;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      addr_q <= next_addr;
      dram_line_q <= next_dram_line;
      decerr_q <= next_decerr;
    end
    if (load && !more) ctx_q <= source_ctx;
  end

  // Pending burst. It is taken when the burst in the beat register ends, and
  // it is filled only while empty, which ARREADY says one cycle ahead.
  assign pending_take = load && !more && pending_valid_q;
  assign pending_valid_next = pending_valid_q ? !pending_take : (ar_fire && !(load && !more));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      pending_valid_q <= pending_valid_next;
      arready_q <= !pending_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!pending_valid_q) pending_q <= s_axi_ar;
  end

  assign s_axi_arready = arready_q;

  // Beat outputs
  always_comb begin
    beat.line = addr_q[AXI_ADDR_BITS-1:LINE_OFFSET_BITS];
    beat.first = first_q;
    beat.last = last_q;
    beat.id = ctx_q.id;
    beat.excl = ctx_q.excl;
    beat.excl_addr = ctx_q.excl_addr;
    beat.excl_size_log2 = ctx_q.excl_size_log2;
  end

  // Halves of the line that the beat's byte lanes come from
  assign beat_halves = {
    addr_q[BURST_OFFSET_BITS] || (ctx_q.size >= 3'(LINE_OFFSET_BITS)), !addr_q[BURST_OFFSET_BITS]
  };

  assign beat_valid = beat_valid_q;
  assign beat_insert = beat_insert_q;
  assign beat_insert_next = load ? (next_valid && !next_decerr) : beat_insert_q;
  assign beat_dram_line = dram_line_q;
  assign beat_decerr = decerr_q;
  assign busy = beat_valid_q || pending_valid_q;

endmodule
