// One AXI burst as the master sends it, with what came back
typedef enum int {
  HALF_CLEAN,
  HALF_UNKNOWN,
  HALF_POISONED
} half_state_e;

class axi_burst;

  bit is_write;
  int port;
  bit [AXI_ID_BITS-1:0] id;
  bit [AXI_ADDR_BITS-1:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;

  // Write beats
  bit [AXI_DATA_BITS-1:0] wdata[$];
  bit [AXI_STRB_BITS-1:0] wstrb[$];

  // Responses
  bit [1:0] bresp;
  bit [AXI_DATA_BITS-1:0] rdata[$];
  bit [1:0] rresp[$];
  bit ruser[$];

  // Cycle stamps, -1 until the event happens
  longint t_queued = -1;
  longint t_addr = -1;
  longint t_first_data = -1;
  longint t_last_data = -1;
  longint t_done = -1;
  int w_sent;
  bit started;
  bit done;
  bit dropped;

  // Reference model bookkeeping for reads
  byte unsigned snapshot[$];
  bit snapshot_known[$];
  // Order and write key of the value each byte held at AR
  longint snapshot_order[$];
  longint snapshot_key[$];
  // State of each 32 B half at AR, two per beat
  half_state_e half_state[$];
  // Writes: state of each touched 32 B half when the write started
  half_state_e start_state[longint unsigned];
  axi_burst overlapping[$];
  bit [1:0] expect_bresp[$];

  // First handshake of the address or the data
  function longint start_time();
    if (t_first_data >= 0 && (t_addr < 0 || t_first_data < t_addr)) return t_first_data;
    return t_addr;
  endfunction

  function int unsigned beat_bytes();
    return 1 << size;
  endfunction

  function int unsigned total_bytes();
    return beat_bytes() * (int'(len) + 1);
  endfunction

  // Address of beat i as the AXI rules give it
  function bit [AXI_ADDR_BITS-1:0] beat_addr(int i);
    bit [AXI_ADDR_BITS-1:0] aligned;
    bit [AXI_ADDR_BITS-1:0] boundary;
    bit [AXI_ADDR_BITS-1:0] next;
    int unsigned span;
    aligned = addr & ~(AXI_ADDR_BITS'(beat_bytes()) - 1);
    case (burst)
      AXI_BURST_FIXED: return addr;
      AXI_BURST_WRAP: begin
        span = total_bytes();
        boundary = addr & ~(AXI_ADDR_BITS'(span) - 1);
        next = addr + AXI_ADDR_BITS'(i * beat_bytes());
        if (next >= boundary + span) next -= span;
        return next;
      end
      default: return (i == 0) ? addr : aligned + AXI_ADDR_BITS'(i * beat_bytes());
    endcase
  endfunction

  // Byte lanes of beat i, inclusive
  function void beat_lanes(int i, output int lo, output int hi);
    bit [AXI_ADDR_BITS-1:0] a;
    bit [AXI_ADDR_BITS-1:0] aligned;
    a = beat_addr(i);
    aligned = a & ~(AXI_ADDR_BITS'(beat_bytes()) - 1);
    lo = int'(a % LINE_BYTES);
    hi = int'(aligned % LINE_BYTES) + int'(beat_bytes()) - 1;
  endfunction

  function bit [AXI_ADDR_BITS-1:0] beat_line_addr(int i);
    return beat_addr(i) & ~AXI_ADDR_BITS'(LINE_BYTES - 1);
  endfunction

  // Lowest and highest byte address the burst touches
  function void range(output longint unsigned lo, output longint unsigned hi);
    int l;
    int h;
    longint unsigned a;
    lo = '1;
    hi = 0;
    for (int i = 0; i <= int'(len); i++) begin
      beat_lanes(i, l, h);
      a = longint'(beat_line_addr(i));
      if (a + l < lo) lo = a + l;
      if (a + h > hi) hi = a + h;
    end
  endfunction

  function bit overlaps(axi_burst other);
    longint unsigned lo_a;
    longint unsigned hi_a;
    longint unsigned lo_b;
    longint unsigned hi_b;
    range(lo_a, hi_a);
    other.range(lo_b, hi_b);
    return other.port == port && lo_a <= hi_b && lo_b <= hi_a;
  endfunction

  // Exclusive accesses the monitor treats as such: at most 128 B, aligned
  // to their size, with a power-of-two number of bytes. The size is beat
  // bytes times beats for every burst type, FIXED included.
  function bit exclusive_eligible();
    int unsigned n;
    n = total_bytes();
    return lock && n <= 128 && (n & (n - 1)) == 0 && (addr % n) == 0;
  endfunction

  function string describe();
    return $sformatf(
        "%s port %0d id %0h addr %h len %0d size %0d burst %0d%s",
        is_write ? "write" : "read",
        port,
        id,
        addr,
        len,
        size,
        burst,
        lock ? " excl" : ""
    );
  endfunction

  // Fill write beats with random data and random strobes inside the lanes
  function void fill_random(bit full_strobes);
    int lo;
    int hi;
    bit [AXI_STRB_BITS-1:0] mask;
    wdata.delete();
    wstrb.delete();
    for (int i = 0; i <= int'(len); i++) begin
      bit [AXI_DATA_BITS-1:0] d;
      bit [AXI_STRB_BITS-1:0] s;
      for (int k = 0; k < AXI_DATA_BITS / 32; k++) d[32*k+:32] = $urandom();
      s = {$urandom(), $urandom()};
      beat_lanes(i, lo, hi);
      mask = '0;
      for (int k = lo; k <= hi; k++) mask[k] = 1'b1;
      wdata.push_back(d);
      wstrb.push_back((full_strobes ? '1 : s) & mask);
    end
  endfunction

endclass

// Random legal burst inside [base, base + span) of one port
function automatic axi_burst random_burst(int port, bit is_write, bit [AXI_ADDR_BITS-1:0] base,
                                          int unsigned span, int unsigned id_count,
                                          int unsigned max_len);
  axi_burst b;
  int unsigned bytes;
  b = new();
  b.port = port;
  b.is_write = is_write;
  b.id = AXI_ID_BITS'($urandom_range(id_count - 1));
  b.size = 3'($urandom_range(6));
  if ($urandom_range(3) != 0) b.size = 3'd6;
  case ($urandom_range(
      9
  ))
    0: b.burst = AXI_BURST_FIXED;
    1, 2: b.burst = AXI_BURST_WRAP;
    default: b.burst = AXI_BURST_INCR;
  endcase
  if (b.burst == AXI_BURST_WRAP) begin
    b.len = 8'((2 << $urandom_range(3)) - 1);
  end else if (b.burst == AXI_BURST_FIXED) begin
    b.len = 8'($urandom_range(3));
  end else begin
    b.len = 8'($urandom_range(max_len - 1));
    if ($urandom_range(4) == 0) b.len = 0;
  end
  bytes = b.total_bytes();
  // INCR stays inside its 4 KB page, WRAP is aligned to its span
  if (b.burst == AXI_BURST_INCR && bytes > 4096) begin
    b.len = 8'(4096 / b.beat_bytes() - 1);
    bytes = b.total_bytes();
  end
  b.addr = base + AXI_ADDR_BITS'($urandom_range(span - 1));
  if (b.burst == AXI_BURST_WRAP) begin
    b.addr = b.addr & ~AXI_ADDR_BITS'(b.beat_bytes() - 1);
  end else if (b.burst == AXI_BURST_INCR) begin
    if ((b.addr % 4096) + bytes > 4096) b.addr = (b.addr & ~AXI_ADDR_BITS'(4095)) + 4096 - bytes;
    if ($urandom_range(3) != 0) b.addr = b.addr & ~AXI_ADDR_BITS'(b.beat_bytes() - 1);
  end
  if (b.addr + bytes > base + span) b.addr = base + span - AXI_ADDR_BITS'(bytes);
  if (b.burst == AXI_BURST_WRAP) b.addr = b.addr & ~AXI_ADDR_BITS'(b.beat_bytes() - 1);
  if (b.burst == AXI_BURST_INCR && (b.addr % 4096) + bytes > 4096)
    b.addr = b.addr & ~AXI_ADDR_BITS'(4095);
  if (is_write) b.fill_random($urandom_range(2) == 0);
  return b;
endfunction

// Burst with the given fields; write beats get random data and full strobes
function automatic axi_burst make_burst(int port, bit is_write, bit [AXI_ID_BITS-1:0] id,
                                        bit [AXI_ADDR_BITS-1:0] addr, int len, int size = 6,
                                        bit [1:0] burst = AXI_BURST_INCR, bit lock = 0);
  axi_burst b;
  b = new();
  b.port = port;
  b.is_write = is_write;
  b.id = id;
  b.addr = addr;
  b.len = 8'(len);
  b.size = 3'(size);
  b.burst = burst;
  b.lock = lock;
  if (is_write) b.fill_random(1);
  return b;
endfunction
