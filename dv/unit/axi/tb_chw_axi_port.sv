// Unit testbench of chw_axi_port with stand-ins for the queue and data paths
module tb_chw_axi_port
  import chw_pkg::*;
#(
    parameter int QUEUE_DEPTH = 64,
    parameter int SID_BITS = 2
);

  localparam int ROWS = QUEUE_DEPTH;
  localparam int LINE_BITS = AXI_ADDR_BITS - LINE_OFFSET_BITS;
  localparam int WATCHDOG_CYCLES = 50000;

  // ---------------------------------------------------------------------------
  // Bursts as the master sees them

  class Burst;
    int serial;
    bit is_write;
    axi_ax_t ax;
    int beats;
    longint unsigned beat_addr[];
    logic [63:0] beat_lanes[];
    logic [511:0] wdata[];
    logic [63:0] wstrb[];
    bit beat_decerr[];
    bit beat_dropped[];
    bit no_insert;  // a failing exclusive write: no line reaches the queue
    bit w_first;
    int gap;
    bit aw_done;
    bit w_started;
    bit done;
    bit slverr;
    logic [1:0] excl_resp;
    logic [511:0] exp_data[];
    bit exp_poison[];
    int ar_cycle;
  endclass

  typedef struct {
    Burst burst;
    int   beat;
    bit   fill;
    int   fill_line;
  } wr_insert_t;

  typedef struct {
    Burst burst;
    int   beat;
  } rd_insert_t;

  typedef struct {
    int row;
    int line;
    int axi_line;
    int due;
    int hazard_rows[$];
    int hazard_gens[$];
  } rd_request_t;

  typedef struct {
    int row;
    bit error;
  } settle_t;

  // ---------------------------------------------------------------------------
  // DUT

  logic clk;
  logic rst_n;
  axi_ax_t s_axi_aw;
  logic s_axi_awvalid;
  logic s_axi_awready;
  axi_w_t s_axi_w;
  logic s_axi_wvalid;
  logic s_axi_wready;
  axi_b_t s_axi_b;
  logic s_axi_bvalid;
  logic s_axi_bready;
  axi_ax_t s_axi_ar;
  logic s_axi_arvalid;
  logic s_axi_arready;
  axi_r_t s_axi_r;
  logic s_axi_rvalid;
  logic s_axi_rready;
  map_cfg_t cfg_map;
  logic axi_txq_rd_valid;
  logic txq_axi_rd_ready;
  dram_line_t axi_txq_rd_line;
  qidx_t axi_txq_rd_rob_row;
  logic axi_txq_wr_valid;
  logic txq_axi_wr_ready;
  dram_line_t axi_txq_wr_line;
  logic [63:0] axi_txq_wr_strb;
  logic txq_axi_wr_resp_valid;
  qidx_t txq_axi_wr_resp_row;
  logic txq_axi_wr_resp_merged;
  logic txq_axi_wr_resp_settled;
  logic txq_axi_settle_valid;
  qidx_t txq_axi_settle_row;
  logic txq_axi_settle_error;
  logic wdp_axi_wbuf_rd_en;
  qidx_t wdp_axi_wbuf_rd_row;
  logic [511:0] axi_wdp_wbuf_rd_data;
  logic rdp_fill_valid;
  qidx_t rdp_fill_row;
  logic rdp_fill_half;
  logic [255:0] rdp_fill_data;
  logic rdp_fill_uncorrectable;
  logic rdp_axi_rob_valid;
  qidx_t rdp_axi_rob_row;
  logic [511:0] rdp_axi_rob_data;
  line_halves_t rdp_axi_rob_poison;
  logic recfg_axi_fill_req;
  logic axi_recfg_fill_done;
  logic recfg_axi_open;
  logic axi_csr_decerr;
  logic axi_busy;

  chw_axi_port #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SID_BITS   (SID_BITS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axi_aw               (s_axi_aw),
      .s_axi_awvalid          (s_axi_awvalid),
      .s_axi_awready          (s_axi_awready),
      .s_axi_w                (s_axi_w),
      .s_axi_wvalid           (s_axi_wvalid),
      .s_axi_wready           (s_axi_wready),
      .s_axi_b                (s_axi_b),
      .s_axi_bvalid           (s_axi_bvalid),
      .s_axi_bready           (s_axi_bready),
      .s_axi_ar               (s_axi_ar),
      .s_axi_arvalid          (s_axi_arvalid),
      .s_axi_arready          (s_axi_arready),
      .s_axi_r                (s_axi_r),
      .s_axi_rvalid           (s_axi_rvalid),
      .s_axi_rready           (s_axi_rready),
      .cfg_map                (cfg_map),
      .axi_txq_rd_valid       (axi_txq_rd_valid),
      .txq_axi_rd_ready       (txq_axi_rd_ready),
      .axi_txq_rd_line        (axi_txq_rd_line),
      .axi_txq_rd_rob_row     (axi_txq_rd_rob_row),
      .axi_txq_wr_valid       (axi_txq_wr_valid),
      .txq_axi_wr_ready       (txq_axi_wr_ready),
      .axi_txq_wr_line        (axi_txq_wr_line),
      .axi_txq_wr_strb        (axi_txq_wr_strb),
      .txq_axi_wr_resp_valid  (txq_axi_wr_resp_valid),
      .txq_axi_wr_resp_row    (txq_axi_wr_resp_row),
      .txq_axi_wr_resp_merged (txq_axi_wr_resp_merged),
      .txq_axi_wr_resp_settled(txq_axi_wr_resp_settled),
      .txq_axi_settle_valid   (txq_axi_settle_valid),
      .txq_axi_settle_row     (txq_axi_settle_row),
      .txq_axi_settle_error   (txq_axi_settle_error),
      .wdp_axi_wbuf_rd_en     (wdp_axi_wbuf_rd_en),
      .wdp_axi_wbuf_rd_row    (wdp_axi_wbuf_rd_row),
      .axi_wdp_wbuf_rd_data   (axi_wdp_wbuf_rd_data),
      .rdp_fill_valid         (rdp_fill_valid),
      .rdp_fill_row           (rdp_fill_row),
      .rdp_fill_half          (rdp_fill_half),
      .rdp_fill_data          (rdp_fill_data),
      .rdp_fill_uncorrectable (rdp_fill_uncorrectable),
      .rdp_axi_rob_valid      (rdp_axi_rob_valid),
      .rdp_axi_rob_row        (rdp_axi_rob_row),
      .rdp_axi_rob_data       (rdp_axi_rob_data),
      .rdp_axi_rob_poison     (rdp_axi_rob_poison),
      .recfg_axi_fill_req     (recfg_axi_fill_req),
      .axi_recfg_fill_done    (axi_recfg_fill_done),
      .recfg_axi_open         (recfg_axi_open),
      .axi_csr_decerr         (axi_csr_decerr),
      .axi_busy               (axi_busy)
  );

  // ---------------------------------------------------------------------------
  // Test state

  int cycle;
  int errors;
  int serial_next;
  string test_name;

  // Random knobs, percent
  int ar_rate = 60;
  int aw_rate = 60;
  int w_rate = 70;
  int r_ready_rate = 70;
  int b_ready_rate = 70;
  int rd_ready_rate = 70;
  int wr_ready_rate = 70;
  int uncorrectable_rate = 0;
  int poison_rate = 0;
  int read_delay_min = 1;
  int read_delay_max = 30;
  bit fixed_read_delay;
  int fill_delay_max = 12;
  bit slow_page_valid;
  longint unsigned slow_page;
  int pick_delay_max = 12;
  // Settle as chw_txq does: an untouched half needs no fill, and a merge that
  // settles the entry is told only by its insert answer
  bit answer_settles;

  // Memories: the stand-in DRAM by DRAM line, the reference by AXI line.
  // Poison is kept per 32 B half, the reference's by 2 x line + half.
  logic [511:0] dram_data[int];
  line_halves_t dram_poison[int];
  logic [511:0] ref_data[int];
  bit ref_poison[int];
  int ref_poison_gen[int];

  // Outstanding lines and bytes of the master
  int out_read_lines[int];
  int out_write_lines[int];
  logic [63:0] out_write_bytes[int];

  // Expectations
  Burst ar_queue[$];
  Burst aw_queue[$];
  Burst w_queue[$];
  Burst rd_pending[int][$];
  Burst wr_pending[int][$];
  wr_insert_t exp_wr_inserts[$];
  rd_insert_t exp_rd_inserts[$];
  Burst ar_current;
  Burst aw_current;
  Burst w_current;
  int w_beat;
  int w_wait;
  Burst r_current;
  int r_beat;
  int decerr_bursts_expected;
  int decerr_pulses;
  int fill_lines_expected;

  // Stand-in queue entries, by write-buffer row
  bit e_busy[ROWS];
  int e_gen[ROWS];
  int e_line[ROWS];
  int e_axi_line[ROWS];
  bit e_open[ROWS];
  bit e_settled[ROWS];
  bit e_dropped[ROWS];
  bit e_picked[ROWS];
  logic [63:0] e_strb[ROWS];
  logic [511:0] e_exp[ROWS];
  logic [63:0] e_exp_mask[ROWS];
  bit e_fill_done[ROWS][2];
  bit e_fill_bad[ROWS][2];
  int e_fill_due[ROWS];
  int e_pick_due[ROWS];
  Burst e_members[ROWS][$];
  int e_member_beats[ROWS][$];
  int gen_next;
  settle_t settle_queue[$];
  rd_request_t rd_requests[$];
  int rd_insert_cycles[$];
  int wr_insert_cycles[$];
  int r_beat_cycles[$];
  int count_merges;
  int count_fills;
  int count_bad_fills;
  int count_settle_errors;
  int count_bypass;
  int count_wbuf_queued;
  int count_long_reads;
  int count_w_first;
  int count_overlay;
  int count_link_wait;
  int count_id_blocked;
  int wdp_check_row;
  bit wdp_check_valid;
  int wdp_check_wait;
  int latency_last;

  // ---------------------------------------------------------------------------
  // Reference address map, written from the map rules

  function automatic longint unsigned map_bits(longint unsigned axi_line);
    longint unsigned bits = 0;
    for (int i = 0; i < LINE_ADDR_BITS; i++) begin
      int source = cfg_map.sel[i];
      if (source < LINE_BITS && ((axi_line >> source) & 1)) bits |= (64'd1 << i);
    end
    return bits;
  endfunction

  function automatic int ref_map(longint unsigned axi_line);
    longint unsigned bits = map_bits(axi_line);
    int row = int'((bits >> (COL_PAIR_BITS + BANK_BITS)) & ((1 << ROW_BITS) - 1));
    for (int b = 0; b < BANK_BITS; b++) begin
      int position = COL_PAIR_BITS + b;
      bit value = (bits >> position) & 1;
      if (b >= BA_BITS + SID_BITS) begin
        value = 0;
      end else begin
        for (int r = 0; r < ROW_BITS; r++) begin
          if (cfg_map.xor_mask[b][r] && ((row >> r) & 1)) value ^= 1;
        end
      end
      if (value) bits |= (64'd1 << position);
      else bits &= ~(64'd1 << position);
    end
    return int'(bits);
  endfunction

  function automatic bit ref_decerr(longint unsigned axi_line);
    longint unsigned bits = map_bits(axi_line);
    int row = int'((bits >> (COL_PAIR_BITS + BANK_BITS)) & ((1 << ROW_BITS) - 1));
    if (axi_line >= longint'(cfg_map.capacity_lines)) return 1;
    if (cfg_map.train_row_en && row == int'(cfg_map.train_row)) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Memories

  function automatic logic [511:0] initial_line(int line);
    logic [511:0] value;
    for (int w = 0; w < 16; w++) value[32*w+:32] = 32'(line * 32'h9E3779B1 + w * 32'h85EBCA77 + 7);
    return value;
  endfunction

  function automatic logic [511:0] dram_get(int line);
    if (!dram_data.exists(line)) begin
      dram_data[line]   = initial_line(line);
      dram_poison[line] = '0;
    end
    return dram_data[line];
  endfunction

  function automatic line_halves_t dram_get_poison(int line);
    void'(dram_get(line));
    return dram_poison[line];
  endfunction

  function automatic logic [511:0] ref_get(int axi_line);
    if (!ref_data.exists(axi_line)) ref_data[axi_line] = dram_get(ref_map(axi_line));
    return ref_data[axi_line];
  endfunction

  // Poison of a half follows the newest queue entry that settled for it: an
  // entry that writes the half clears it, a failed fill of the half sets it
  function automatic line_halves_t ref_get_poison(int axi_line);
    line_halves_t poison = dram_get_poison(ref_map(axi_line));
    for (int half = 0; half < 2; half++) begin
      if (ref_poison.exists(2 * axi_line + half)) poison[half] = ref_poison[2*axi_line+half];
    end
    return poison;
  endfunction

  function automatic void ref_settle_poison(int axi_line, int gen, line_halves_t halves,
                                            bit value);
    for (int half = 0; half < 2; half++) begin
      int key = 2 * axi_line + half;
      if (!halves[half]) continue;
      if (!ref_poison_gen.exists(key) || gen > ref_poison_gen[key]) begin
        ref_poison_gen[key] = gen;
        ref_poison[key] = value;
      end
    end
  endfunction

  // A read beat answers by the halves under its byte lanes
  function automatic bit beat_poisoned(logic [63:0] lanes, line_halves_t poison);
    for (int half = 0; half < 2; half++) begin
      if (poison[half] && lanes[32*half+:32] != '0) return 1;
    end
    return 0;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Burst construction from the AXI address rules

  function automatic void burst_layout(Burst b);
    longint unsigned number_bytes = 1 << b.ax.size;
    longint unsigned total = number_bytes * (b.ax.len + 1);
    longint unsigned start = b.ax.addr;
    longint unsigned aligned = (start / number_bytes) * number_bytes;
    longint unsigned wrap_boundary = (start / total) * total;
    longint unsigned address = start;
    b.beats = b.ax.len + 1;
    b.beat_addr = new[b.beats];
    b.beat_lanes = new[b.beats];
    b.beat_decerr = new[b.beats];
    b.beat_dropped = new[b.beats];
    for (int n = 0; n < b.beats; n++) begin
      longint unsigned lane_base;
      longint unsigned lower;
      longint unsigned upper;
      longint unsigned container;
      b.beat_addr[n] = address;
      container = (address / number_bytes) * number_bytes;
      lane_base = (address / 64) * 64;
      lower = address - lane_base;
      upper = container + number_bytes - 1 - lane_base;
      b.beat_lanes[n] = 0;
      for (longint unsigned lane = lower; lane <= upper; lane++) b.beat_lanes[n][lane] = 1'b1;
      b.beat_decerr[n] = ref_decerr(address >> 6);
      if (b.ax.burst == AXI_BURST_FIXED) begin
        address = start;
      end else begin
        address = container + number_bytes;
        if (b.ax.burst == AXI_BURST_WRAP && address >= wrap_boundary + total) begin
          address = wrap_boundary;
        end
      end
    end
  endfunction

  function automatic Burst make_burst(bit is_write, longint unsigned addr, int len, int size,
                                      logic [1:0] burst_type, int id, bit lock);
    Burst b = new();
    b.serial = serial_next++;
    b.is_write = is_write;
    b.ax = '0;
    b.ax.id = AXI_ID_BITS'(id);
    b.ax.addr = AXI_ADDR_BITS'(addr);
    b.ax.len = 8'(len);
    b.ax.size = 3'(size);
    b.ax.burst = burst_type;
    b.ax.lock = lock;
    b.ax.cache = 4'($urandom);
    b.ax.qos = 4'($urandom);
    b.excl_resp = AXI_RESP_OKAY;
    burst_layout(b);
    if (is_write) begin
      b.wdata = new[b.beats];
      b.wstrb = new[b.beats];
      for (int n = 0; n < b.beats; n++) begin
        for (int w = 0; w < 16; w++) b.wdata[n][32*w+:32] = $urandom;
        b.wstrb[n] = b.beat_lanes[n];
      end
    end
    return b;
  endfunction

  // Random strobes inside the beat's lanes, mostly full
  function automatic void random_strobes(Burst b);
    for (int n = 0; n < b.beats; n++) begin
      int pick = $urandom % 10;
      if (pick == 0) b.wstrb[n] = 0;
      else if (pick < 4) b.wstrb[n] = b.beat_lanes[n] & {$urandom, $urandom};
    end
  endfunction

  function automatic bit burst_conflicts(Burst b);
    for (int n = 0; n < b.beats; n++) begin
      int line = int'(b.beat_addr[n] >> 6);
      if (b.is_write) begin
        if (out_read_lines.exists(line) && out_read_lines[line] > 0) return 1;
        if (out_write_bytes.exists(line) && (out_write_bytes[line] & b.wstrb[n]) != 0) return 1;
      end else begin
        if (out_write_lines.exists(line) && out_write_lines[line] > 0) return 1;
      end
    end
    return 0;
  endfunction

  // Register a burst with the drivers and the expectations
  function automatic void submit(Burst b);
    for (int n = 0; n < b.beats; n++) begin
      int line = int'(b.beat_addr[n] >> 6);
      if (b.is_write) begin
        if (!out_write_lines.exists(line)) begin
          out_write_lines[line] = 0;
          out_write_bytes[line] = 0;
        end
        out_write_lines[line]++;
        out_write_bytes[line] |= b.wstrb[n];
      end else begin
        if (!out_read_lines.exists(line)) out_read_lines[line] = 0;
        out_read_lines[line]++;
      end
    end
    if (b.is_write) begin
      for (int n = 0; n < b.beats; n++) begin
        wr_insert_t ins;
        if (b.beat_decerr[n] || b.no_insert || b.wstrb[n] == 0) continue;
        ins.burst = b;
        ins.beat = n;
        ins.fill = 0;
        ins.fill_line = 0;
        exp_wr_inserts.push_back(ins);
      end
      aw_queue.push_back(b);
      w_queue.push_back(b);
      wr_pending[int'(b.ax.id)].push_back(b);
    end else begin
      b.exp_data   = new[b.beats];
      b.exp_poison = new[b.beats];
      for (int n = 0; n < b.beats; n++) begin
        rd_insert_t ins;
        int line = int'(b.beat_addr[n] >> 6);
        if (b.beat_decerr[n]) begin
          b.exp_data[n]   = '0;
          b.exp_poison[n] = 0;
          continue;
        end
        b.exp_data[n] = ref_get(line);
        b.exp_poison[n] = beat_poisoned(b.beat_lanes[n], ref_get_poison(line));
        ins.burst = b;
        ins.beat = n;
        exp_rd_inserts.push_back(ins);
      end
      ar_queue.push_back(b);
      rd_pending[int'(b.ax.id)].push_back(b);
    end
    if (b.beat_decerr.sum() with (int'(item)) > 0) decerr_bursts_expected++;
  endfunction

  function automatic void release_lines(Burst b);
    for (int n = 0; n < b.beats; n++) begin
      int line = int'(b.beat_addr[n] >> 6);
      if (b.is_write) begin
        out_write_lines[line]--;
        if (out_write_lines[line] == 0) out_write_bytes[line] = 0;
      end else begin
        out_read_lines[line]--;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("queues: ar %0d aw %0d w %0d w_current %0d, inserts due: wr %0d rd %0d, reads %0d",
               ar_queue.size(), aw_queue.size(), w_queue.size(), w_current != null,
               exp_wr_inserts.size(), exp_rd_inserts.size(), rd_requests.size());
      $fatal(1, "watchdog: test did not finish");
    end
  end

  // ---------------------------------------------------------------------------
  // AXI master drivers


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_arvalid <= 1'b0;
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid  <= 1'b0;
      ar_current = null;
      aw_current = null;
      w_current = null;
      w_beat = 0;
      w_wait = 0;
    end else begin
      // AR
      if (s_axi_arvalid && s_axi_arready) begin
        ar_current.ar_cycle = cycle;
        ar_current = null;
        s_axi_arvalid <= 1'b0;
      end
      if (ar_current == null && ar_queue.size() > 0 && chance(ar_rate)) begin
        ar_current = ar_queue.pop_front();
        s_axi_ar <= ar_current.ax;
        s_axi_arvalid <= 1'b1;
      end

      // AW; a W-first burst waits for its first W beat
      if (s_axi_awvalid && s_axi_awready) begin
        aw_current.aw_done = 1;
        aw_current = null;
        s_axi_awvalid <= 1'b0;
      end
      if (aw_current == null && aw_queue.size() > 0 && chance(aw_rate)) begin
        if (!aw_queue[0].w_first || (aw_queue[0].w_started && aw_queue[0].gap-- <= 0)) begin
          aw_current = aw_queue.pop_front();
          s_axi_aw <= aw_current.ax;
          s_axi_awvalid <= 1'b1;
        end
      end

      // W
      if (s_axi_wvalid && s_axi_wready) begin
        s_axi_wvalid <= 1'b0;
        w_beat++;
        if (w_beat == w_current.beats) begin
          w_current = null;
          w_beat = 0;
        end
      end
      if (w_current == null && w_queue.size() > 0) begin
        if (w_queue[0].w_first || w_queue[0].aw_done) begin
          w_current = w_queue.pop_front();
          w_wait = w_current.w_first ? 0 : w_current.gap;
        end
      end
      if (w_current != null && !(s_axi_wvalid && !s_axi_wready)) begin
        if (w_wait > 0) begin
          w_wait--;
        end else if (chance(w_rate)) begin
          s_axi_w.data <= w_current.wdata[w_beat];
          s_axi_w.strb <= w_current.wstrb[w_beat];
          s_axi_w.last <= (w_beat == w_current.beats - 1);
          s_axi_wvalid <= 1'b1;
          w_current.w_started = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R and B monitors

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_rready <= 1'b0;
      s_axi_bready <= 1'b0;
      r_current = null;
      r_beat = 0;
    end else begin
      if (s_axi_rvalid && s_axi_rready) begin
        r_beat_cycles.push_back(cycle);
        check_r_beat();
      end
      if (s_axi_bvalid && s_axi_bready) check_b();
      if (axi_csr_decerr) decerr_pulses++;
      s_axi_rready <= chance(r_ready_rate);
      s_axi_bready <= chance(b_ready_rate);
    end
  end

  task automatic check_r_beat();
    int id = int'(s_axi_r.id);
    logic [1:0] expected_resp;
    if (r_current == null) begin
      if (!rd_pending.exists(id) || rd_pending[id].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no read outstanding", id));
        return;
      end
      r_current = rd_pending[id].pop_front();
      r_beat = 0;
      latency_last = cycle - r_current.ar_cycle;
    end
    if (id != int'(r_current.ax.id)) fail("R beats of two bursts interleaved");
    if (r_current.beat_decerr[r_beat]) expected_resp = AXI_RESP_DECERR;
    else if (r_current.exp_poison[r_beat]) expected_resp = AXI_RESP_SLVERR;
    else expected_resp = r_current.excl_resp;
    if (s_axi_r.resp != expected_resp) begin
      fail($sformatf(
           "R resp %0d, expected %0d (burst %0d beat %0d)",
           s_axi_r.resp,
           expected_resp,
           r_current.serial,
           r_beat
           ));
    end
    if (s_axi_r.user != (expected_resp == AXI_RESP_SLVERR)) fail("RUSER disagrees with poison");
    if (s_axi_r.last != (r_beat == r_current.beats - 1)) fail("RLAST misplaced");
    if (r_current.beat_decerr[r_beat]) begin
      if (s_axi_r.data != '0) fail("DECERR beat with nonzero data");
    end else begin
      for (int lane = 0; lane < 64; lane++) begin
        if (r_current.beat_lanes[r_beat][lane]
            && s_axi_r.data[8*lane+:8] !== r_current.exp_data[r_beat][8*lane+:8]) begin
          fail($sformatf(
               "R data burst %0d beat %0d lane %0d: %h, expected %h",
               r_current.serial,
               r_beat,
               lane,
               s_axi_r.data[8*lane+:8],
               r_current.exp_data[r_beat][8*lane+:8]
               ));
          break;
        end
      end
    end
    r_beat++;
    if (r_beat == r_current.beats) begin
      r_current.done = 1;
      release_lines(r_current);
      r_current = null;
    end
  endtask

  task automatic check_b();
    int id = int'(s_axi_b.id);
    Burst b;
    logic [1:0] expected_resp;
    if (!wr_pending.exists(id) || wr_pending[id].size() == 0) begin
      fail($sformatf("B for ID %0d with no write outstanding", id));
      return;
    end
    b = wr_pending[id].pop_front();
    if (b.beat_decerr.sum() with (int'(item)) > 0) expected_resp = AXI_RESP_DECERR;
    else if (b.slverr) expected_resp = AXI_RESP_SLVERR;
    else expected_resp = b.excl_resp;
    if (s_axi_b.resp != expected_resp) begin
      fail($sformatf("B resp %0d, expected %0d (burst %0d)", s_axi_b.resp, expected_resp, b.serial
           ));
    end
    // Reference memory takes the burst's lines that reached the memory
    for (int n = 0; n < b.beats; n++) begin
      int line = int'(b.beat_addr[n] >> 6);
      logic [511:0] value;
      if (b.beat_decerr[n] || b.no_insert || b.beat_dropped[n]) continue;
      value = ref_get(line);
      for (int lane = 0; lane < 64; lane++) begin
        if (b.wstrb[n][lane]) value[8*lane+:8] = b.wdata[n][8*lane+:8];
      end
      ref_data[line] = value;
    end
    b.done = 1;
    release_lines(b);
  endtask

  // ---------------------------------------------------------------------------
  // Queue, read data path and write data path stand-ins

  function automatic int free_row();
    for (int row = 0; row < ROWS; row++) if (!e_busy[row]) return row;
    return -1;
  endfunction

  // A newer entry for a line fills and commits only after the older ones
  function automatic bit entry_waits(int row);
    for (int r = 0; r < ROWS; r++) begin
      if (r != row && e_busy[r] && !e_dropped[r] && e_line[r] == e_line[row]
          && e_gen[r] < e_gen[row])
        return 1;
    end
    return 0;
  endfunction

  function automatic bit entry_full_half(int row, int half);
    return e_strb[row][32*half+:32] == '1;
  endfunction

  // Halves that the entry's write stores, and those whose fill failed
  function automatic line_halves_t written_halves(int row);
    line_halves_t halves;
    for (int half = 0; half < 2; half++) begin
      halves[half] = !answer_settles || e_strb[row][32*half+:32] != '0;
    end
    return halves;
  endfunction

  function automatic line_halves_t failed_halves(int row);
    line_halves_t halves;
    for (int half = 0; half < 2; half++) begin
      halves[half] = e_fill_done[row][half] && e_fill_bad[row][half];
    end
    return halves;
  endfunction

  function automatic bit half_needs_fill(int row, int half);
    if (answer_settles) return e_strb[row][32*half+:32] != '0 && !entry_full_half(row, half);
    return !entry_full_half(row, half);
  endfunction

  function automatic bit entry_settled_now(int row);
    for (int half = 0; half < 2; half++) begin
      if (half_needs_fill(row, half) && !(e_fill_done[row][half] && !e_fill_bad[row][half]))
        return 0;
    end
    return 1;
  endfunction

  // A write that would leave a half of the entry partly written and unfilled
  function automatic bit merge_unsettles(int row, logic [63:0] strb);
    for (int half = 0; half < 2; half++) begin
      logic [31:0] merged = e_strb[row][32*half+:32] | strb[32*half+:32];
      if (merged != '0 && merged != '1 && !(e_fill_done[row][half] && !e_fill_bad[row][half]))
        return 1;
    end
    return 0;
  endfunction

  // Settle once every half is written or filled
  function automatic void try_settle(int row);
    bit bad = 0;
    if (e_settled[row]) return;
    // chw_txq drops the entry as soon as a fill fails, whatever the other half
    if (answer_settles) begin
      for (int half = 0; half < 2; half++) begin
        if (half_needs_fill(row, half) && e_fill_done[row][half] && e_fill_bad[row][half]) bad = 1;
      end
    end
    for (int half = 0; half < 2; half++) begin
      if (!bad && half_needs_fill(row, half)) begin
        if (!e_fill_done[row][half]) return;
        if (e_fill_bad[row][half]) bad = 1;
      end
    end
    e_settled[row] = 1;
    if (bad) count_settle_errors++;
    settle_queue.push_back('{row: row, error: bad});
    if (bad) ref_settle_poison(e_axi_line[row], e_gen[row], failed_halves(row), 1);
    else ref_settle_poison(e_axi_line[row], e_gen[row], written_halves(row), 0);
    if (bad) begin
      e_dropped[row] = 1;
      e_open[row] = 0;
      for (int k = 0; k < e_members[row].size(); k++) begin
        e_members[row][k].slverr = 1;
        e_members[row][k].beat_dropped[e_member_beats[row][k]] = 1;
      end
    end else begin
      e_pick_due[row] = cycle + rand_range(0, pick_delay_max);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_axi_rd_ready <= 1'b0;
      txq_axi_wr_ready <= 1'b0;
      txq_axi_wr_resp_valid <= 1'b0;
      txq_axi_settle_valid <= 1'b0;
      wdp_axi_wbuf_rd_en <= 1'b0;
      rdp_fill_valid <= 1'b0;
      rdp_axi_rob_valid <= 1'b0;
      wdp_check_valid = 0;
      for (int row = 0; row < ROWS; row++) begin
        e_busy[row] = 0;
        e_members[row].delete();
        e_member_beats[row].delete();
      end
      settle_queue.delete();
      rd_requests.delete();
    end else begin
      stand_in_step();
    end
  end

  task automatic stand_in_step();
    // Write data path: compare the row read last cycle, then commit it
    if (wdp_check_valid && wdp_check_wait > 0) begin
      wdp_check_wait--;
    end else if (wdp_check_valid) begin
      int row = wdp_check_row;
      for (int lane = 0; lane < 64; lane++) begin
        // An untouched half is not written
        if (answer_settles && e_strb[row][32*(lane/32)+:32] == '0) continue;
        if (!e_exp_mask[row][lane]) begin
          fail($sformatf("entry row %0d byte %0d never written or filled", row, lane));
          break;
        end
        if (axi_wdp_wbuf_rd_data[8*lane+:8] !== e_exp[row][8*lane+:8]) begin
          fail($sformatf(
               "write buffer row %0d byte %0d: %h, expected %h",
               row,
               lane,
               axi_wdp_wbuf_rd_data[8*lane+:8],
               e_exp[row][8*lane+:8]
               ));
          break;
        end
      end
      for (int half = 0; half < 2; half++) begin
        if (written_halves(row)[half]) begin
          logic [511:0] line_data = dram_get(e_line[row]);
          line_data[256*half+:256] = e_exp[row][256*half+:256];
          dram_data[e_line[row]]   = line_data;
          dram_poison[e_line[row]][half] = 1'b0;
        end
      end
      e_busy[row] = 0;
      wdp_check_valid = 0;
    end

    // Read insert
    if (axi_txq_rd_valid && txq_axi_rd_ready) rd_insert_cycles.push_back(cycle);
    if (axi_txq_wr_valid && txq_axi_wr_ready) wr_insert_cycles.push_back(cycle);
    if (txq_axi_wr_resp_valid && txq_axi_wr_resp_merged) count_merges++;
    if (u_dut.u_rd.bypass) count_bypass++;
    if (u_dut.u_wbuf.push_count != 0) count_wbuf_queued++;
    if (wdp_axi_wbuf_rd_en && u_dut.u_wbuf.overlay_mask != 0) count_overlay++;
    if (u_dut.u_rd.eng_active_q && !u_dut.u_rd.eng_known_q) count_link_wait++;
    if (u_dut.u_rd.blocked != 0 && u_dut.u_wr.blocked != 0) count_id_blocked++;
    if (axi_txq_rd_valid && txq_axi_rd_ready) begin
      rd_request_t request;
      rd_insert_t  expected;
      if (exp_rd_inserts.size() == 0) begin
        fail($sformatf("read insert not expected, line %h", axi_txq_rd_line));
      end else begin
        expected = exp_rd_inserts.pop_front();
        request.axi_line = int'(expected.burst.beat_addr[expected.beat] >> 6);
        request.line = ref_map(request.axi_line);
        if (int'(axi_txq_rd_line) != request.line) begin
          fail($sformatf(
               "read insert line %h, expected %h (burst %0d beat %0d)",
               axi_txq_rd_line,
               request.line,
               expected.burst.serial,
               expected.beat
               ));
        end
        if (exp_wr_inserts.size() > 0 && exp_wr_inserts[0].fill) fail("read inserted during fill");
        request.row = int'(axi_txq_rd_rob_row);
        request.due = cycle +
            (fixed_read_delay ? read_delay_min : rand_range(read_delay_min, read_delay_max));
        if (slow_page_valid && (request.axi_line >> 6) == (slow_page >> 12)) begin
          request.due = cycle + 300;
        end
        for (int row = 0; row < ROWS; row++) begin
          if (e_busy[row] && !e_dropped[row] && e_line[row] == request.line) begin
            request.hazard_rows.push_back(row);
            request.hazard_gens.push_back(e_gen[row]);
          end
        end
        rd_requests.push_back(request);
      end
    end

    // Write insert, answered next cycle
    txq_axi_wr_resp_valid <= 1'b0;
    if (axi_txq_wr_valid && txq_axi_wr_ready) begin
      wr_insert_t expected;
      int line;
      int axi_line;
      int row = -1;
      bit merged = 0;
      logic [511:0] data;
      if (exp_wr_inserts.size() == 0) begin
        fail("write insert not expected");
      end else begin
        expected = exp_wr_inserts.pop_front();
        if (expected.fill) begin
          axi_line = expected.fill_line;
          data = '0;
        end else begin
          axi_line = int'(expected.burst.beat_addr[expected.beat] >> 6);
          data = expected.burst.wdata[expected.beat];
        end
        line = ref_map(axi_line);
        if (int'(axi_txq_wr_line) != line) begin
          fail($sformatf("write insert line %h, expected %h", axi_txq_wr_line, line));
        end
        if (!expected.fill && axi_txq_wr_strb != expected.burst.wstrb[expected.beat]) begin
          fail("write insert strobes differ from the W beat");
        end
        if (expected.fill && axi_txq_wr_strb != '1) fail("fill insert is not a full line");
        for (int r = 0; r < ROWS; r++) begin
          if (e_busy[r] && e_open[r] && e_line[r] == line && (row < 0 || e_gen[r] > e_gen[row]))
            row = r;
        end
        if (row >= 0 && answer_settles && e_settled[row] && merge_unsettles(row, axi_txq_wr_strb))
          row = -1;
        merged = (row >= 0);
        if (row < 0) begin
          row = free_row();
          e_busy[row] = 1;
          e_gen[row] = gen_next++;
          e_line[row] = line;
          e_axi_line[row] = axi_line;
          e_open[row] = 1;
          e_settled[row] = 0;
          e_dropped[row] = 0;
          e_picked[row] = 0;
          e_strb[row] = 0;
          e_exp_mask[row] = 0;
          e_fill_done[row] = '{0, 0};
          e_fill_bad[row] = '{0, 0};
          e_fill_due[row] = cycle + rand_range(1, fill_delay_max);
          e_members[row].delete();
          e_member_beats[row].delete();
        end
        e_strb[row] |= axi_txq_wr_strb;
        for (int lane = 0; lane < 64; lane++) begin
          if (axi_txq_wr_strb[lane]) begin
            e_exp[row][8*lane+:8] = data[8*lane+:8];
            e_exp_mask[row][lane] = 1'b1;
          end
        end
        if (!expected.fill) begin
          e_members[row].push_back(expected.burst);
          e_member_beats[row].push_back(expected.beat);
        end
        txq_axi_wr_resp_valid <= 1'b1;
        txq_axi_wr_resp_row <= qidx_t'(row);
        txq_axi_wr_resp_merged <= merged;
        if (answer_settles) begin
          txq_axi_wr_resp_settled <= e_settled[row] || entry_settled_now(row);
          if (!e_settled[row] && entry_settled_now(row)) begin
            e_settled[row] = 1;
            ref_settle_poison(e_axi_line[row], e_gen[row], written_halves(row), 0);
            e_pick_due[row] = cycle + rand_range(0, pick_delay_max);
          end
        end else begin
          txq_axi_wr_resp_settled <= e_settled[row] || e_strb[row] == '1;
          if (!e_settled[row] && e_strb[row] == '1) begin
            // A fully written entry settles now; earlier members hear it by a settle
            e_settled[row] = 1;
            if (e_members[row].size() > 1) settle_queue.push_back('{row: row, error: 0});
            ref_settle_poison(e_axi_line[row], e_gen[row], written_halves(row), 0);
            e_pick_due[row] = cycle + rand_range(0, pick_delay_max);
          end else if (!e_settled[row]) begin
            try_settle(row);
          end
        end
      end
    end

    // RMW fill, one per cycle
    rdp_fill_valid <= 1'b0;
    begin : fill_pick
      for (int row = 0; row < ROWS; row++) begin
        if (e_busy[row] && !e_settled[row] && cycle >= e_fill_due[row] && !entry_waits(row)) begin
          for (int half = 0; half < 2; half++) begin
            if (half_needs_fill(row, half) && !e_fill_done[row][half]) begin
              logic [511:0] old = dram_get(e_line[row]);
              bit bad = dram_poison[e_line[row]][half];
              if (!bad && chance(uncorrectable_rate)) begin
                bad = 1;
                dram_poison[e_line[row]][half] = 1'b1;
              end
              rdp_fill_valid <= 1'b1;
              rdp_fill_row <= qidx_t'(row);
              rdp_fill_half <= half[0];
              rdp_fill_data <= old[256*half+:256];
              rdp_fill_uncorrectable <= bad;
              e_fill_done[row][half] = 1;
              e_fill_bad[row][half]  = bad;
              count_fills++;
              if (bad) count_bad_fills++;
              if (!bad) begin
                for (int lane = 32 * half; lane < 32 * half + 32; lane++) begin
                  if (!e_strb[row][lane]) begin
                    e_exp[row][8*lane+:8] = old[8*lane+:8];
                    e_exp_mask[row][lane] = 1'b1;
                  end
                end
              end
              try_settle(row);
              disable fill_pick;
            end
          end
        end
      end
    end

    // Settle events, one per cycle
    txq_axi_settle_valid <= 1'b0;
    if (settle_queue.size() > 0) begin
      settle_t event_item = settle_queue.pop_front();
      txq_axi_settle_valid <= 1'b1;
      txq_axi_settle_row   <= qidx_t'(event_item.row);
      txq_axi_settle_error <= event_item.error;
      if (event_item.error) e_busy[event_item.row] = 0;
    end

    // Pick and read one settled entry for the write data path
    wdp_axi_wbuf_rd_en <= 1'b0;
    begin : pick
      for (int row = 0; row < ROWS; row++) begin
        if (e_busy[row] && e_settled[row] && !e_dropped[row] && e_picked[row]
            && !wdp_check_valid) begin
          wdp_axi_wbuf_rd_en  <= 1'b1;
          wdp_axi_wbuf_rd_row <= qidx_t'(row);
          wdp_check_row   = row;
          wdp_check_valid = 1;
          wdp_check_wait  = 1;
          e_picked[row]   = 0;
          disable pick;
        end
      end
    end
    for (int row = 0; row < ROWS; row++) begin
      if (e_busy[row] && e_settled[row] && !e_dropped[row] && e_open[row]
          && cycle >= e_pick_due[row] && !entry_waits(
              row
          )) begin
        e_open[row]   = 0;
        e_picked[row] = 1;
      end
    end

    // Read returns, out of order, one per cycle
    rdp_axi_rob_valid <= 1'b0;
    begin : read_return
      int order[$];
      for (int k = 0; k < rd_requests.size(); k++) order.push_back(k);
      order.shuffle();
      foreach (order[j]) begin
        int k = order[j];
        bit blocked = 0;
        if (cycle < rd_requests[k].due) continue;
        foreach (rd_requests[k].hazard_rows[h]) begin
          int row = rd_requests[k].hazard_rows[h];
          if (e_busy[row] && e_gen[row] == rd_requests[k].hazard_gens[h]) blocked = 1;
        end
        if (blocked) continue;
        rdp_axi_rob_valid <= 1'b1;
        rdp_axi_rob_row <= qidx_t'(rd_requests[k].row);
        rdp_axi_rob_data <= dram_get(rd_requests[k].line);
        rdp_axi_rob_poison <= dram_poison[rd_requests[k].line];
        rd_requests.delete(k);
        disable read_return;
      end
    end

    txq_axi_rd_ready <= chance(rd_ready_rate);
    txq_axi_wr_ready <= chance(wr_ready_rate) && (free_row() >= 0);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration

  function automatic void default_map();
    int order[$];
    cfg_map = '0;
    // Bank-group bits lowest, then column pair, then BA0/BA1, SID, row
    order   = '{6, 7, 0, 1, 2, 3, 4, 5};
    if (SID_BITS == 2) order.push_back(8);
    if (SID_BITS == 2) order.push_back(9);
    for (int r = 0; r < ROW_BITS; r++) order.push_back(COL_PAIR_BITS + BANK_BITS + r);
    for (int i = 0; i < LINE_ADDR_BITS; i++) cfg_map.sel[i] = 5'd31;
    foreach (order[k]) cfg_map.sel[order[k]] = 5'(k);
    cfg_map.capacity_lines = (LINE_ADDR_BITS + 1)'(1) << (LINE_ADDR_BITS - 2 + SID_BITS);
  endfunction

  function automatic void random_map();
    int dram_bits[$];
    int line_bits[$];
    cfg_map = '0;
    for (int i = 0; i < LINE_ADDR_BITS; i++) cfg_map.sel[i] = 5'd31;
    for (int i = 0; i < LINE_ADDR_BITS; i++) begin
      if (i >= COL_PAIR_BITS + BA_BITS + SID_BITS && i < COL_PAIR_BITS + BANK_BITS) continue;
      dram_bits.push_back(i);
      line_bits.push_back(line_bits.size());
    end
    line_bits.shuffle();
    foreach (dram_bits[k]) cfg_map.sel[dram_bits[k]] = 5'(line_bits[k]);
    for (int b = 0; b < BA_BITS + SID_BITS; b++) cfg_map.xor_mask[b] = ROW_BITS'($urandom);
    cfg_map.capacity_lines = 26'hE900;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus

  longint unsigned hot_pages[$];

  function automatic Burst random_burst(bit is_write);
    Burst b;
    int kind = $urandom % 3;
    int size = (chance(50)) ? 6 : rand_range(0, 6);
    int len;
    logic [1:0] burst_type;
    longint unsigned page = hot_pages[$urandom%hot_pages.size()];
    longint unsigned addr;
    int number_bytes = 1 << size;
    if (!is_write && chance(4)) begin
      // Longer than the ROB: the burst frees rows for its own later lines
      burst_type = AXI_BURST_INCR;
      size = 4;
      len = 255;
      addr = page;
    end else if (kind == 0) begin
      burst_type = AXI_BURST_FIXED;
      len = rand_range(0, 7);
      addr = page + ($urandom % 4096);
    end else if (kind == 1) begin
      int lengths[4] = '{1, 3, 7, 15};
      burst_type = AXI_BURST_WRAP;
      len = lengths[$urandom%4];
      addr = page + (($urandom % 4096) / number_bytes) * number_bytes;
    end else begin
      longint unsigned start;
      int room;
      burst_type = AXI_BURST_INCR;
      len = chance(10) ? rand_range(0, 255) : rand_range(0, 15);
      start = $urandom % 4096;
      room = (4096 - int'((start / number_bytes) * number_bytes)) / number_bytes;
      if (len + 1 > room) len = room - 1;
      addr = page + start;
    end
    b = make_burst(is_write, addr, len, size, burst_type, rand_range(0, 3), 0);
    if (is_write) begin
      random_strobes(b);
      b.w_first = chance(30);
      b.gap = rand_range(0, 6);
    end
    return b;
  endfunction

  task automatic random_traffic(int count);
    int submitted = 0;
    while (submitted < count) begin
      @(posedge clk);
      if (ar_queue.size() + aw_queue.size() < 6 && chance(50)) begin
        Burst b = random_burst(chance(50));
        if (!burst_conflicts(b)) begin
          submit(b);
          submitted++;
          if (!b.is_write && b.beats > QUEUE_DEPTH) count_long_reads++;
          if (b.is_write && b.w_first) count_w_first++;
        end else begin
          serial_next--;
        end
      end
    end
  endtask

  task automatic wait_idle(int limit);
    int start = cycle;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0
          && w_current == null && !pending_any() && !axi_busy && rd_requests.size() == 0)
        return;
    end
    fail("traffic did not drain");
  endtask

  function automatic bit pending_any();
    foreach (rd_pending[id]) if (rd_pending[id].size() > 0) return 1;
    foreach (wr_pending[id]) if (wr_pending[id].size() > 0) return 1;
    return 0;
  endfunction

  task automatic run_burst(Burst b);
    submit(b);
    while (!b.done) @(posedge clk);
  endtask

  task automatic apply_reset(int length);
    #0.5 rst_n = 1'b0;
    repeat (length) @(posedge clk);
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    rd_pending.delete();
    wr_pending.delete();
    exp_wr_inserts.delete();
    exp_rd_inserts.delete();
    out_read_lines.delete();
    out_write_lines.delete();
    out_write_bytes.delete();
    ref_data.delete();
    ref_poison.delete();
    ref_poison_gen.delete();
    decerr_bursts_expected = 0;
    decerr_pulses = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_random(int count);
    hot_pages = '{
        32'h0000_0000,
        32'h0000_1000,
        32'h0004_0000,
        32'h003A_0000,
        32'h003A_9000,
        32'h0010_3000
    };
    random_traffic(count);
    wait_idle(100000);
    $display("merges %0d fills %0d (uncorrectable %0d) settle errors %0d bypass %0d", count_merges,
             count_fills, count_bad_fills, count_settle_errors, count_bypass);
    $display("queued buffer writes %0d, reads longer than the ROB %0d, W-first bursts %0d",
             count_wbuf_queued, count_long_reads, count_w_first);
    $display("forwarded buffer reads %0d, cycles with ID order holds %0d", count_overlay,
             count_id_blocked);
    if (count_merges == 0 || count_bad_fills == 0 || count_settle_errors == 0
        || count_bypass == 0 || count_wbuf_queued == 0 || count_long_reads == 0
        || count_w_first == 0 || decerr_pulses == 0 || count_overlay == 0
        || count_id_blocked == 0) begin
      fail("random traffic missed one of its target cases");
    end
    if (decerr_pulses != decerr_bursts_expected) begin
      fail($sformatf("%0d DECERR pulses, expected %0d", decerr_pulses, decerr_bursts_expected));
    end
  endtask

  // Full-rate lines: a 16-line read and write each insert on consecutive
  // cycles, and R streams one beat per cycle
  task automatic test_throughput();
    Burst r;
    Burst w;
    rd_ready_rate = 100;
    wr_ready_rate = 100;
    r_ready_rate = 100;
    b_ready_rate = 100;
    ar_rate = 100;
    aw_rate = 100;
    w_rate = 100;
    read_delay_min = 4;
    fixed_read_delay = 1;
    pick_delay_max = 0;
    repeat (4) @(posedge clk);
    w = make_burst(1, 32'h0000_4000, 15, 6, AXI_BURST_INCR, 1, 0);
    w.gap = 0;
    wr_insert_cycles.delete();
    run_burst(w);
    r = make_burst(0, 32'h0000_4000, 15, 6, AXI_BURST_INCR, 2, 0);
    rd_insert_cycles.delete();
    r_beat_cycles.delete();
    run_burst(r);
    for (int k = 1; k < 16; k++) begin
      if (wr_insert_cycles[k] != wr_insert_cycles[k-1] + 1) fail("write inserts not back to back");
      if (rd_insert_cycles[k] != rd_insert_cycles[k-1] + 1) fail("read inserts not back to back");
      if (r_beat_cycles[k] != r_beat_cycles[k-1] + 1) fail("R beats not back to back");
    end
    wait_idle(1000);
  endtask

  task automatic test_narrow();
    // Every size and burst type, one at a time, write then read back
    for (int size = 0; size <= 6; size++) begin
      logic [1:0] types[3] = '{AXI_BURST_INCR, AXI_BURST_WRAP, AXI_BURST_FIXED};
      foreach (types[t]) begin
        int len = (types[t] == AXI_BURST_WRAP) ? 7 : 5;
        longint unsigned addr = 32'h0000_2000 + 64 * size + (1 << size) * 3;
        Burst w = make_burst(1, addr, len, size, types[t], 1, 0);
        Burst r = make_burst(0, addr, len, size, types[t], 2, 0);
        random_strobes(w);
        w.w_first = (size % 2 == 0);
        run_burst(w);
        run_burst(r);
      end
    end
  endtask

  task automatic test_exclusive();
    Burst r;
    Burst w;
    // Success: reservation then exclusive write
    r = make_burst(0, 32'h0000_5040, 0, 6, AXI_BURST_INCR, 5, 1);
    r.excl_resp = AXI_RESP_EXOKAY;
    run_burst(r);
    w = make_burst(1, 32'h0000_5040, 0, 6, AXI_BURST_INCR, 5, 1);
    w.excl_resp = AXI_RESP_EXOKAY;
    run_burst(w);

    // Success over 128 B, two lines
    r = make_burst(0, 32'h0000_5080, 1, 6, AXI_BURST_INCR, 5, 1);
    r.excl_resp = AXI_RESP_EXOKAY;
    run_burst(r);
    w = make_burst(1, 32'h0000_5080, 1, 6, AXI_BURST_INCR, 5, 1);
    w.excl_resp = AXI_RESP_EXOKAY;
    run_burst(w);

    // Failure: an overlapping write lands between
    r = make_burst(0, 32'h0000_6000, 1, 6, AXI_BURST_INCR, 6, 1);
    r.excl_resp = AXI_RESP_EXOKAY;
    run_burst(r);
    w = make_burst(1, 32'h0000_6044, 0, 2, AXI_BURST_INCR, 9, 0);
    w.wstrb[0] = 64'h0000_0000_0000_00F0;
    run_burst(w);
    w = make_burst(1, 32'h0000_6000, 1, 6, AXI_BURST_INCR, 6, 1);
    w.no_insert = 1;
    run_burst(w);

    // A write to other bytes of the line leaves the reservation
    r = make_burst(0, 32'h0000_7000, 3, 2, AXI_BURST_INCR, 7, 1);
    r.excl_resp = AXI_RESP_EXOKAY;
    run_burst(r);
    w = make_burst(1, 32'h0000_7020, 0, 3, AXI_BURST_INCR, 8, 0);
    run_burst(w);
    w = make_burst(1, 32'h0000_7000, 3, 2, AXI_BURST_INCR, 7, 1);
    w.excl_resp = AXI_RESP_EXOKAY;
    run_burst(w);

    // Misaligned and oversized exclusives are normal accesses
    r = make_burst(0, 32'h0000_8010, 1, 6, AXI_BURST_INCR, 3, 1);
    run_burst(r);
    w = make_burst(1, 32'h0000_8010, 1, 6, AXI_BURST_INCR, 3, 1);
    run_burst(w);
    r = make_burst(0, 32'h0000_8100, 3, 6, AXI_BURST_INCR, 3, 1);
    run_burst(r);

    // Nine IDs reserve; the oldest is replaced
    for (int id = 16; id < 25; id++) begin
      r = make_burst(0, 32'h0000_9000 + 64 * id, 0, 6, AXI_BURST_INCR, id, 1);
      r.excl_resp = AXI_RESP_EXOKAY;
      run_burst(r);
    end
    w = make_burst(1, 32'h0000_9000 + 64 * 16, 0, 6, AXI_BURST_INCR, 16, 1);
    w.no_insert = 1;
    run_burst(w);
    w = make_burst(1, 32'h0000_9000 + 64 * 24, 0, 6, AXI_BURST_INCR, 24, 1);
    w.excl_resp = AXI_RESP_EXOKAY;
    run_burst(w);
    w = make_burst(1, 32'h0000_9000 + 64 * 17, 0, 6, AXI_BURST_INCR, 17, 1);
    w.excl_resp = AXI_RESP_EXOKAY;
    run_burst(w);
    wait_idle(10000);
  endtask

  // Read whose data is left to the order of its inserts: every beat is
  // inserted and answered, and none is compared
  function automatic void submit_read_loose(Burst b);
    b.exp_data   = new[b.beats];
    b.exp_poison = new[b.beats];
    for (int n = 0; n < b.beats; n++) begin
      rd_insert_t ins;
      int line = int'(b.beat_addr[n] >> 6);
      ins.burst = b;
      ins.beat = n;
      exp_rd_inserts.push_back(ins);
      b.beat_lanes[n] = 0;
      if (!out_read_lines.exists(line)) out_read_lines[line] = 0;
      out_read_lines[line]++;
    end
    ar_queue.push_back(b);
    rd_pending[int'(b.ax.id)].push_back(b);
  endfunction

  // ID 11's exclusive read and ID 10's write of the same bytes are inserted in
  // one cycle. Both inserts are held back by the queue until both are valid,
  // then let go together. The read may return either data, but it must leave
  // no reservation, so ID 11's exclusive write answers OKAY and ID 10's data
  // stays. Round 0 uses a normal write, round 1 ID 10's own exclusive pair,
  // and round 2 a 128 B exclusive read whose first line meets a write of its
  // second line.
  task automatic test_excl_same_cycle();
    for (int round = 0; round < 3; round++) begin
      longint unsigned base = 32'h0000_A000 + 32'h100 * round;
      longint unsigned write_addr = (round == 2) ? base + 64 : base;
      int read_len = (round == 2) ? 1 : 0;
      Burst r;
      Burst w;
      Burst excl_read;
      Burst excl_write;

      if (round == 1) begin
        r = make_burst(0, base, 0, 6, AXI_BURST_INCR, 10, 1);
        r.excl_resp = AXI_RESP_EXOKAY;
        run_burst(r);
      end

      rd_ready_rate = 0;
      wr_ready_rate = 0;
      repeat (2) @(posedge clk);
      w = make_burst(1, write_addr, 0, 6, AXI_BURST_INCR, 10, round == 1);
      if (round == 1) w.excl_resp = AXI_RESP_EXOKAY;
      submit(w);
      excl_read = make_burst(0, base, read_len, 6, AXI_BURST_INCR, 11, 1);
      excl_read.excl_resp = AXI_RESP_EXOKAY;
      submit_read_loose(excl_read);
      while (!(axi_txq_wr_valid && axi_txq_rd_valid)) @(posedge clk);
      rd_insert_cycles.delete();
      wr_insert_cycles.delete();
      rd_ready_rate = 100;
      wr_ready_rate = 100;
      while (!(w.done && excl_read.done)) @(posedge clk);
      if (wr_insert_cycles.size() != 1 || rd_insert_cycles.size() != excl_read.beats
          || rd_insert_cycles[0] != wr_insert_cycles[0]) begin
        fail($sformatf("round %0d: read and write lines not inserted in one cycle", round));
      end
      rd_ready_rate = 70;
      wr_ready_rate = 70;

      excl_write = make_burst(1, base, read_len, 6, AXI_BURST_INCR, 11, 1);
      excl_write.no_insert = 1;
      run_burst(excl_write);
      r = make_burst(0, base, read_len, 6, AXI_BURST_INCR, 12, 0);
      run_burst(r);
    end
    wait_idle(10000);
  endtask

  // ID 10's exclusive write passes its check and the queue then refuses it.
  // While it waits, its reservation is replaced, in round 0 by ID 10's own
  // exclusive read of the next line and in round 1 by exclusive reads of
  // eight other IDs. The insert valid must hold, and the write answers EXOKAY
  // because no other write line can be inserted ahead of it.
  task automatic test_excl_wait();
    for (int round = 0; round < 2; round++) begin
      longint unsigned base = 32'h0000_B000 + 32'h1000 * round;
      Burst r;
      Burst w;

      r = make_burst(0, base, 0, 6, AXI_BURST_INCR, 10, 1);
      r.excl_resp = AXI_RESP_EXOKAY;
      run_burst(r);
      wr_ready_rate = 0;
      repeat (2) @(posedge clk);
      w = make_burst(1, base, 0, 6, AXI_BURST_INCR, 10, 1);
      w.excl_resp = AXI_RESP_EXOKAY;
      submit(w);
      while (!axi_txq_wr_valid) @(posedge clk);

      if (round == 0) begin
        r = make_burst(0, base + 64, 0, 6, AXI_BURST_INCR, 10, 1);
        r.excl_resp = AXI_RESP_EXOKAY;
        run_burst(r);
      end else begin
        for (int id = 16; id < 24; id++) begin
          r = make_burst(0, base + 64 * (id - 15), 0, 6, AXI_BURST_INCR, id, 1);
          r.excl_resp = AXI_RESP_EXOKAY;
          run_burst(r);
        end
      end
      if (!axi_txq_wr_valid) fail($sformatf("round %0d: waiting write insert withdrawn", round));
      wr_ready_rate = 70;
      while (!w.done) @(posedge clk);
    end
    wait_idle(10000);
  endtask

  // A long INCR write is accepted just before an exclusive read of its last
  // line; its W beats lag, so the read is inserted first and the write then
  // clears the reservation. The exclusive write must fail.
  task automatic test_r4();
    Burst long_write;
    Burst r;
    Burst w;
    long_write = make_burst(1, 32'h0000_1000, 15, 6, AXI_BURST_INCR, 1, 0);
    long_write.gap = 40;
    submit(long_write);
    while (!long_write.aw_done) @(posedge clk);
    // The read is submitted while the write is outstanding, so it is not checked
    // for data; its bytes are left to the exclusive result
    r = make_burst(0, 32'h0000_13C0, 0, 6, AXI_BURST_INCR, 2, 1);
    r.excl_resp = AXI_RESP_EXOKAY;
    r.exp_data = new[1];
    submit_read_unchecked(r);
    while (!r.done) @(posedge clk);
    while (!long_write.done) @(posedge clk);
    w = make_burst(1, 32'h0000_13C0, 0, 6, AXI_BURST_INCR, 2, 1);
    w.no_insert = 1;
    run_burst(w);
    r = make_burst(0, 32'h0000_13C0, 0, 6, AXI_BURST_INCR, 2, 0);
    run_burst(r);
    wait_idle(10000);
  endtask

  function automatic void submit_read_unchecked(Burst b);
    rd_insert_t ins;
    b.exp_poison = new[1];
    ins.burst = b;
    ins.beat = 0;
    exp_rd_inserts.push_back(ins);
    ar_queue.push_back(b);
    rd_pending[int'(b.ax.id)].push_back(b);
    b.beat_lanes[0] = 0;
    out_read_lines[int'(b.beat_addr[0]>>6)] = 1;
  endfunction

  task automatic test_slverr();
    // Partial writes merge into one entry whose fill is uncorrectable
    Burst w [3];
    Burst r;
    fill_delay_max = 30;
    uncorrectable_rate = 100;
    w[0] = make_burst(1, 32'h0000_A000, 0, 4, AXI_BURST_INCR, 1, 0);
    w[1] = make_burst(1, 32'h0000_A010, 0, 4, AXI_BURST_INCR, 2, 0);
    w[2] = make_burst(1, 32'h0000_A0C0, 1, 6, AXI_BURST_INCR, 3, 0);
    w[2].wstrb[0] = 64'h0000_0000_0000_FF00;
    foreach (w[k]) submit(w[k]);
    foreach (w[k]) while (!w[k].done) @(posedge clk);
    foreach (w[k]) if (!w[k].slverr) fail($sformatf("write %0d did not meet the failed fill", k));
    uncorrectable_rate = 0;
    r = make_burst(0, 32'h0000_A000, 0, 6, AXI_BURST_INCR, 4, 0);
    run_burst(r);
    fill_delay_max = 12;
    wait_idle(10000);
  endtask

  typedef struct {
    int offset;
    int len;
    int size;
    logic [1:0] burst_type;
  } read_shape_t;

  // One uncorrectable half per line. Every beat shape reads the line, and a
  // beat answers SLVERR with RUSER only when its byte lanes reach that half.
  task automatic test_poison_half();
    read_shape_t shapes[$] = '{
        '{0, 0, 6, AXI_BURST_INCR},
        '{0, 1, 5, AXI_BURST_INCR},
        '{32, 0, 5, AXI_BURST_INCR},
        '{0, 3, 4, AXI_BURST_INCR},
        '{4, 0, 2, AXI_BURST_INCR},
        '{36, 0, 2, AXI_BURST_INCR},
        '{40, 0, 6, AXI_BURST_INCR},
        '{8, 0, 6, AXI_BURST_INCR},
        '{48, 3, 4, AXI_BURST_WRAP},
        '{56, 3, 3, AXI_BURST_FIXED},
        '{16, 3, 3, AXI_BURST_FIXED}
    };
    int clean_beats = 0;
    int poisoned_beats = 0;
    for (int half = 0; half < 2; half++) begin
      longint unsigned line_addr = 32'h0000_6000 + 64 * half;
      int dram_line = ref_map(line_addr >> 6);
      void'(dram_get(dram_line));
      dram_poison[dram_line] = line_halves_t'(1 << half);
      foreach (shapes[k]) begin
        Burst r = make_burst(0, line_addr + shapes[k].offset, shapes[k].len, shapes[k].size,
                             shapes[k].burst_type, k, 0);
        run_burst(r);
        foreach (r.exp_poison[n]) begin
          if (r.exp_poison[n]) poisoned_beats++;
          else clean_beats++;
        end
      end
    end
    $display("poisoned beats %0d, clean beats %0d", poisoned_beats, clean_beats);
    if (poisoned_beats == 0 || clean_beats == 0) fail("no beat of a clean half was read");
    wait_idle(10000);
  endtask

  // Two writes complete one 32 B burst between them while its fill is still
  // due, first with two IDs and then with one; the second answer settles the
  // entry for both. A settled entry then takes no write that would leave a
  // half partly written.
  task automatic test_merge_settle();
    Burst w[2];
    int start;
    answer_settles = 1;
    fill_delay_max = 60;
    for (int same_id = 0; same_id < 2; same_id++) begin
      longint unsigned base = 32'h0000_9000 + 32'h40 * same_id;
      w[0] = make_burst(1, base, 0, 4, AXI_BURST_INCR, 1, 0);
      w[1] = make_burst(1, base + 16, 0, 4, AXI_BURST_INCR, same_id ? 1 : 2, 0);
      foreach (w[k]) submit(w[k]);
      start = cycle;
      while (!(w[0].done && w[1].done) && cycle - start < 2000) @(posedge clk);
      foreach (w[k]) begin
        if (!w[k].done) fail($sformatf("write %0d (same ID %0d) never answered", k, same_id));
      end
    end
    w[0] = make_burst(1, 32'h0000_9100, 0, 5, AXI_BURST_INCR, 3, 0);
    w[1] = make_burst(1, 32'h0000_9120, 0, 4, AXI_BURST_INCR, 4, 0);
    foreach (w[k]) submit(w[k]);
    foreach (w[k]) while (!w[k].done) @(posedge clk);
    wait_idle(10000);
  endtask

  task automatic test_decerr();
    Burst b;
    // Capacity ends inside a page; the training row is the row of 0x20000
    cfg_map.capacity_lines = 26'd6000;
    cfg_map.train_row_en = 1'b1;
    cfg_map.train_row = row_t'(ref_map(32'h0002_0000 >> 6) >> (COL_PAIR_BITS + BANK_BITS));
    b = make_burst(0, 32'h0005_DB80, 3, 6, AXI_BURST_INCR, 1, 0);
    run_burst(b);
    b = make_burst(1, 32'h0005_DB80, 3, 6, AXI_BURST_INCR, 2, 0);
    run_burst(b);
    b = make_burst(0, 32'h0005_DB80, 3, 6, AXI_BURST_INCR, 1, 0);
    run_burst(b);
    b = make_burst(1, 32'h0002_0000, 1, 6, AXI_BURST_INCR, 3, 0);
    run_burst(b);
    b = make_burst(0, 32'h0001_FFC0, 0, 6, AXI_BURST_INCR, 3, 0);
    run_burst(b);
    b = make_burst(0, 32'h0002_0040, 1, 5, AXI_BURST_WRAP, 3, 0);
    run_burst(b);
    b = make_burst(0, 32'h0005_DB00, 0, 6, AXI_BURST_INCR, 3, 0);
    run_burst(b);
    wait_idle(10000);
    if (decerr_pulses != decerr_bursts_expected) begin
      fail($sformatf("%0d DECERR pulses, expected %0d", decerr_pulses, decerr_bursts_expected));
    end
  endtask

  task automatic test_latency();
    Burst b;
    rd_ready_rate = 100;
    r_ready_rate = 100;
    read_delay_min = 12;
    fixed_read_delay = 1;
    ar_rate = 100;
    repeat (4) @(posedge clk);
    b = make_burst(0, 32'h0000_3000, 1, 6, AXI_BURST_INCR, 1, 0);
    run_burst(b);
    $display("idle read: first R beat %0d cycles after the AR handshake", latency_last);
    if (latency_last > 16) fail($sformatf("idle read latency %0d, budget 16", latency_last));
  endtask

  // Earlier bursts with slow data hold all ROB rows but one while a 256-beat
  // read, whose data comes fast, streams through the last row. R must follow
  // the long burst's split row by row and then finish every burst.
  task automatic test_rob_pressure();
    Burst slow[$];
    Burst long_read;
    slow_page_valid = 1;
    slow_page = 32'h0000_D000;
    read_delay_min = 1;
    read_delay_max = 3;
    slow.push_back(make_burst(0, slow_page, QUEUE_DEPTH - 3, 6, AXI_BURST_INCR, 1, 0));
    slow.push_back(make_burst(0, slow_page + 32'h800, 0, 6, AXI_BURST_INCR, 2, 0));
    foreach (slow[k]) submit(slow[k]);
    long_read = make_burst(0, 32'h0000_E000, 255, 4, AXI_BURST_INCR, 12, 0);
    submit(long_read);
    while (!long_read.done) @(posedge clk);
    foreach (slow[k]) if (slow[k].done) fail("slow burst finished before the long one");
    foreach (slow[k]) while (!slow[k].done) @(posedge clk);
    $display("link waits %0d", count_link_wait);
    if (count_link_wait == 0) fail("the R engine never waited for a row of its burst");
    wait_idle(2000);
  endtask

  task automatic test_reset();
    Burst r;
    Burst w;
    int   release_cycle;
    hot_pages = '{32'h0000_0000, 32'h0000_1000};
    random_traffic(30);
    repeat (rand_range(0, 20)) @(posedge clk);
    // A burst each way presented from the first clock edge after reset ends
    ar_rate = 100;
    aw_rate = 100;
    w_rate = 100;
    r = make_burst(0, 32'h0000_B000, 0, 6, AXI_BURST_INCR, 1, 0);
    w = make_burst(1, 32'h0000_C000, 0, 6, AXI_BURST_INCR, 1, 0);
    w.w_first = 1;
    w.gap = 0;
    apply_reset(3);
    release_cycle = cycle;
    submit(r);
    submit(w);
    while (!r.done || !w.done) @(posedge clk);
    if (r.ar_cycle - release_cycle > 2) begin
      fail($sformatf("AR accepted %0d cycles after reset", r.ar_cycle - release_cycle));
    end
    ar_rate = 60;
    aw_rate = 60;
    w_rate  = 70;
    random_traffic(40);
    wait_idle(100000);
  endtask

  task automatic test_fill();
    Burst early_read;
    Burst early_write;
    cfg_map.capacity_lines = 26'd40;
    cfg_map.train_row_en = 1'b0;
    recfg_axi_open = 1'b0;
    recfg_axi_fill_req = 1'b1;
    // Requests accepted before the channel opens wait for the fill
    early_write = make_burst(1, 32'h0000_0040, 0, 6, AXI_BURST_INCR, 1, 0);
    early_read = make_burst(0, 32'h0000_0080, 0, 6, AXI_BURST_INCR, 2, 0);
    for (int line = 0; line < 40; line++) begin
      wr_insert_t ins;
      ins.burst = null;
      ins.beat = 0;
      ins.fill = 1;
      ins.fill_line = line;
      exp_wr_inserts.push_back(ins);
      ref_data[line] = '0;
    end
    submit(early_write);
    submit(early_read);
    repeat (30) @(posedge clk);
    if (axi_recfg_fill_done) fail("fill done before the channel opened");
    recfg_axi_open = 1'b1;
    while (!axi_recfg_fill_done) @(posedge clk);
    if (exp_wr_inserts.size() > 0 && exp_wr_inserts[0].fill) fail("fill done before its last line");
    while (!early_read.done || !early_write.done) @(posedge clk);
    hot_pages = '{32'h0000_0000};
    random_traffic(20);
    wait_idle(20000);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    serial_next = 0;
    gen_next = 0;
    decerr_pulses = 0;
    decerr_bursts_expected = 0;
    fixed_read_delay = 0;
    slow_page_valid = 0;
    rst_n = 1'b0;
    recfg_axi_open = 1'b1;
    recfg_axi_fill_req = 1'b0;
    s_axi_ar = '0;
    s_axi_aw = '0;
    s_axi_w = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    answer_settles = $test$plusargs("answer_settles");
    if (test_name == "random" || test_name == "reset") random_map();
    else default_map();
    if (test_name == "random") begin
      cfg_map.train_row_en = 1'b1;
      cfg_map.train_row = row_t'(ref_map((32'h0010_3000 >> 6) + 5) >> (COL_PAIR_BITS + BANK_BITS));
      uncorrectable_rate = 5;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "random": test_random(600);
      "narrow": test_narrow();
      "exclusive": test_exclusive();
      "r4": test_r4();
      "excl_same_cycle": test_excl_same_cycle();
      "excl_wait": test_excl_wait();
      "slverr": test_slverr();
      "poison_half": test_poison_half();
      "decerr": test_decerr();
      "merge_settle": test_merge_settle();
      "latency": test_latency();
      "reset": test_reset();
      "fill": test_fill();
      "throughput": test_throughput();
      "rob_pressure": test_rob_pressure();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    if (exp_wr_inserts.size() != 0)
      fail($sformatf("%0d write inserts missing", exp_wr_inserts.size()));
    if (exp_rd_inserts.size() != 0)
      fail($sformatf("%0d read inserts missing", exp_rd_inserts.size()));
    if (errors == 0) $display("TEST PASSED %s (%0d cycles)", test_name, cycle);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
