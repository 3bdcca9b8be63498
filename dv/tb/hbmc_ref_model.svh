// Transaction-level reference model of the AXI ports
class hbmc_ref_model;

  typedef enum int {
    EXPECT_OKAY,
    EXPECT_SLVERR,
    EXPECT_EITHER
  } outcome_e;

  typedef struct {
    bit valid;
    bit [AXI_ADDR_BITS-1:0] addr;
    int unsigned bytes;
    longint t_addr;
    longint t_last;
    bit ambiguous;
  } reservation_t;

  // A read beat's place in the write order of its line, as write keys: it
  // holds every write beat up to lo and none from next on
  typedef struct {
    longint rank;
    longint lo;
    longint next;
    string what;
  } line_view_t;

  int num_ports;
  int errors;
  int checked_bytes;
  int checked_beats;
  hbmc_addr_map maps[];

  // Writes of a port take effect in AW order, whatever order their BRESPs
  // come back in, so each byte keeps the value of the answered write that is
  // latest in AW order, and that write's order key. A read may return that
  // value as it stood at AR, or the data of a write later in AW order that
  // was in flight during the read (any beat of a FIXED one). Bytes we cannot know (DRAM never written
  // without the fill, writes cut by a reset) are not compared.
  byte unsigned mem[MAX_PORTS][longint unsigned];
  longint mem_order[MAX_PORTS][longint unsigned];
  int mem_beat[MAX_PORTS][longint unsigned];
  // Reads of a port take effect in insertion order (AR order, then beat
  // order), so the compared beats of each line must fit one rising sequence
  // of points. Views of beats older than every open read fold into a floor.
  line_view_t line_views[MAX_PORTS][longint unsigned][$];
  line_view_t line_floor[MAX_PORTS][longint unsigned];
  bit known_default[MAX_PORTS];
  // Uncorrectable 32 B bursts, with the bytes written over them since
  bit [BURST_BYTES-1:0] poison[MAX_PORTS][longint unsigned];
  axi_burst pending_writes[MAX_PORTS][$];
  axi_burst stale_writes[MAX_PORTS][$];
  axi_burst open_reads[MAX_PORTS][$];
  axi_burst finished_writes[MAX_PORTS][$];
  reservation_t resv[MAX_PORTS][1 << AXI_ID_BITS];
  // The reservation of its ID that an exclusive write in flight started
  // with, kept when a newer exclusive read of that ID replaces it
  reservation_t replaced_resv[axi_burst];
  // Outcome predicted for the last exclusive write of each port, coded as
  // exclusive_outcome() does, or -2 for one done as a normal access
  int exclusive_prediction[MAX_PORTS];
  // Read beats that a test made uncorrectable on the read path, or whose
  // response it leaves open
  int expect_poison[MAX_PORTS];
  int allow_poison[MAX_PORTS];

  // +TRACE_ADDR=<hex> lists every burst that touches one byte
  bit trace_on;
  longint unsigned trace_addr;

  function new(int num_ports, int sid_bits);
    this.num_ports = num_ports;
    trace_on = $value$plusargs("TRACE_ADDR=%h", trace_addr);
    maps = new[num_ports];
    for (int p = 0; p < num_ports; p++) begin
      maps[p] = new(sid_bits);
      known_default[p] = 0;
    end
  endfunction

  function void fail(string msg);
    errors++;
    $error("reference model: %s", msg);
  endfunction

  // Init fill writes zero lines over the whole capacity
  function void set_filled(int port);
    mem[port].delete();
    mem_order[port].delete();
    mem_beat[port].delete();
    forget_views(port);
    poison[port].delete();
    stale_writes[port].delete();
    known_default[port] = 1;
  endfunction

  function void forget(int port);
    mem[port].delete();
    mem_order[port].delete();
    mem_beat[port].delete();
    forget_views(port);
    poison[port].delete();
    stale_writes[port].delete();
    known_default[port] = 0;
  endfunction

  // Backdoor knowledge of DRAM content
  function void set_byte(int port, longint unsigned addr, byte unsigned value);
    mem[port][addr] = value;
    if (mem_order[port].exists(addr)) mem_order[port].delete(addr);
    if (mem_beat[port].exists(addr)) mem_beat[port].delete(addr);
    if (line_views[port].exists(addr >> LINE_OFFSET_BITS))
      line_views[port].delete(addr >> LINE_OFFSET_BITS);
    if (line_floor[port].exists(addr >> LINE_OFFSET_BITS))
      line_floor[port].delete(addr >> LINE_OFFSET_BITS);
  endfunction

  function void forget_views(int port);
    line_views[port].delete();
    line_floor[port].delete();
  endfunction

  function void set_uncorrectable(int port, longint unsigned addr, bit value);
    longint unsigned half;
    half = addr >> 5;
    if (value) poison[port][half] = '0;
    else if (poison[port].exists(half)) poison[port].delete(half);
  endfunction

  // AXI4 sends W data in AW order, so the first handshake of either ranks
  // the writes of a port as their AW acceptance does, also for a write whose
  // W beats lead its AW
  function longint write_order(axi_burst w);
    return w.start_time();
  endfunction

  // Order key of the write a byte holds, -1 for fill or backdoor data
  function longint byte_order(int port, longint unsigned addr);
    return mem_order[port].exists(addr) ? mem_order[port][addr] : -1;
  endfunction

  // Order key of one write beat. Each beat is a line request of its own, so
  // the beats of one burst follow each other in the write order.
  function longint beat_key(longint order, int beat);
    return order * 256 + beat;
  endfunction

  function longint byte_key(int port, longint unsigned addr);
    if (!mem_order[port].exists(addr)) return beat_key(-1, 0);
    return beat_key(mem_order[port][addr], mem_beat[port].exists(addr) ? mem_beat[port][addr] : 0);
  endfunction

  function string key_text(longint key);
    if (key < 0) return "the data from before any write";
    return $sformatf("beat %0d of the write started at %0d", key % 256, key / 256);
  endfunction

  function bit byte_known(int port, longint unsigned addr, output byte unsigned value);
    if (mem[port].exists(addr)) begin
      value = mem[port][addr];
      return 1;
    end
    value = 0;
    return known_default[port];
  endfunction

  function bit burst_decode_error(axi_burst b);
    for (int i = 0; i <= int'(b.len); i++) if (maps[b.port].decode_error(b.beat_addr(i))) return 1;
    return 0;
  endfunction

  // Another write in flight over the same 32 B burst may merge with this one
  function bit half_contested(axi_burst b, longint unsigned half);
    foreach (b.overlapping[k]) if (write_touches_half(b.overlapping[k], half)) return 1;
    return 0;
  endfunction

  function bit write_touches_half(axi_burst b, longint unsigned half);
    int lo;
    int hi;
    longint unsigned line;
    for (int i = 0; i <= int'(b.len); i++) begin
      b.beat_lanes(i, lo, hi);
      line = longint'(b.beat_line_addr(i));
      for (int k = lo; k <= hi; k++) if (b.wstrb[i][k] && ((line + k) >> 5) == half) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Writes

  function void write_started(axi_burst b);
    int lo;
    int hi;
    longint unsigned line;
    for (int i = 0; i <= int'(b.len); i++) begin
      b.beat_lanes(i, lo, hi);
      line = longint'(b.beat_line_addr(i));
      for (int h = 0; h < 2; h++) b.start_state[(line>>5)+h] = half_state(b.port, (line >> 5) + h);
    end
    b.overlapping.delete();
    for (int k = 0; k < pending_writes[b.port].size(); k++) begin
      if (pending_writes[b.port][k].overlaps(b)) begin
        b.overlapping.push_back(pending_writes[b.port][k]);
        pending_writes[b.port][k].overlapping.push_back(b);
      end
    end
    for (int k = 0; k < stale_writes[b.port].size(); k++)
    if (stale_writes[b.port][k].overlaps(b)) b.overlapping.push_back(stale_writes[b.port][k]);
    pending_writes[b.port].push_back(b);
    for (int k = 0; k < open_reads[b.port].size(); k++)
    if (open_reads[b.port][k].overlaps(b)) open_reads[b.port][k].overlapping.push_back(b);
  endfunction

  // Each W beat is inserted on its own, so only a beat that covers a whole
  // 32 B burst is sure to need no fill. A burst completed by several beats
  // may see its RMW read return before the last beat merges.
  function outcome_e write_outcome(axi_burst b);
    bit [BURST_BYTES-1:0] coverage[longint unsigned];
    bit single_full[longint unsigned];
    bit touched[longint unsigned];
    int lo;
    int hi;
    longint unsigned line;
    longint unsigned a;
    outcome_e result;
    for (int i = 0; i <= int'(b.len); i++) begin
      bit [BURST_BYTES-1:0] beat_cover[2];
      b.beat_lanes(i, lo, hi);
      line = longint'(b.beat_line_addr(i));
      touched[line>>5] = 1;
      touched[(line>>5)+1] = 1;
      beat_cover = '{'0, '0};
      for (int k = lo; k <= hi; k++) begin
        a = line + k;
        if (!coverage.exists(a >> 5)) coverage[a>>5] = '0;
        if (b.wstrb[i][k]) begin
          coverage[a>>5][a%BURST_BYTES] = 1'b1;
          beat_cover[k/BURST_BYTES][a%BURST_BYTES] = 1'b1;
        end
      end
      for (int h = 0; h < 2; h++) if (beat_cover[h] == '1) single_full[(line>>5)+h] = 1;
    end
    result = EXPECT_OKAY;
    foreach (touched[half]) begin
      bit bad;
      bit unknown;
      if (single_full.exists(half)) continue;
      bad = b.start_state[half] == HALF_POISONED;
      unknown = b.start_state[half] == HALF_UNKNOWN;
      if (!bad && !unknown) continue;
      // A burst with no strobes of this write may or may not need a fill
      if (!coverage.exists(
              half
          ) || coverage[half] == '0 || coverage[half] == '1 || unknown || half_contested(
              b, half
          ))
        result = EXPECT_EITHER;
      else if (result == EXPECT_OKAY) result = EXPECT_SLVERR;
    end
    return result;
  endfunction

  // Exclusive write outcome: 1 must succeed, 0 must fail, -1 either. The
  // port inserts reads and writes in separate streams, so an exclusive read
  // of the same ID accepted while the write is in flight can be inserted
  // before or after the write's check, and the outcome is taken from both.
  function int exclusive_outcome(axi_burst b);
    int current;
    int earlier;
    current = exclusive_outcome_for(b, resv[b.port][b.id]);
    if (!replaced_resv.exists(b)) return current;
    earlier = exclusive_outcome_for(b, replaced_resv[b]);
    return (earlier == current) ? current : -1;
  endfunction

  function int exclusive_outcome_for(axi_burst b, reservation_t r);
    int live;
    if (!r.valid) return 0;
    if (r.addr != b.addr || r.bytes != b.total_bytes()) return 0;
    if (r.ambiguous || r.t_last < 0 || r.t_last >= b.start_time()) return -1;
    live = 0;
    for (int id = 0; id < (1 << AXI_ID_BITS); id++) if (resv[b.port][id].valid) live++;
    for (int k = 0; k < finished_writes[b.port].size(); k++) begin
      axi_burst w;
      w = finished_writes[b.port][k];
      if (w == b || failed_exclusive(w) || !strobes_touch(w, r.addr, r.bytes)) continue;
      if (w.t_done < r.t_addr) continue;
      if (w.t_first_data > r.t_last && w.t_done < b.start_time() && w.bresp != AXI_RESP_DECERR)
        return 0;
      return -1;
    end
    for (int k = 0; k < pending_writes[b.port].size(); k++) begin
      axi_burst w;
      w = pending_writes[b.port][k];
      if (w != b && strobes_touch(w, r.addr, r.bytes)) return -1;
    end
    for (int k = 0; k < stale_writes[b.port].size(); k++)
    if (strobes_touch(stale_writes[b.port][k], r.addr, r.bytes)) return -1;
    if (live > EXCL_ENTRIES) return -1;
    return 1;
  endfunction

  // A failed exclusive write writes nothing, so it leaves every reservation
  function bit failed_exclusive(axi_burst w);
    return w.lock && w.exclusive_eligible() && w.bresp == AXI_RESP_OKAY && !burst_decode_error(w);
  endfunction

  // A write line counts against a reservation only where its strobes are
  // high, so lanes it leaves unwritten inside the reserved bytes do not
  function bit strobes_touch(axi_burst w, bit [AXI_ADDR_BITS-1:0] addr, int unsigned bytes);
    int lo;
    int hi;
    longint unsigned line;
    longint unsigned a;
    for (int i = 0; i <= int'(w.len); i++) begin
      w.beat_lanes(i, lo, hi);
      line = longint'(w.beat_line_addr(i));
      for (int k = lo; k <= hi; k++) begin
        a = line + k;
        if (w.wstrb[i][k] && a >= longint'(addr) && a < longint'(addr) + bytes) return 1;
      end
    end
    return 0;
  endfunction

  // A byte already holding a write later in AW order keeps it. Beats of one
  // burst share a key, so a later beat of a FIXED burst still wins.
  function void apply_write(axi_burst b);
    int lo;
    int hi;
    longint unsigned line;
    longint unsigned a;
    longint order;
    order = write_order(b);
    for (int i = 0; i <= int'(b.len); i++) begin
      b.beat_lanes(i, lo, hi);
      line = longint'(b.beat_line_addr(i));
      if (maps[b.port].decode_error(line)) continue;
      for (int k = lo; k <= hi; k++) begin
        if (!b.wstrb[i][k]) continue;
        a = line + k;
        if (byte_order(b.port, a) <= order) begin
          mem[b.port][a] = b.wdata[i][8*k+:8];
          mem_order[b.port][a] = order;
          mem_beat[b.port][a] = i;
        end
        // A partial write over an uncorrectable burst is answered OKAY only
        // when merged writes complete it, which makes a fresh codeword
        if (poison[b.port].exists(a >> 5)) begin
          poison[b.port][a>>5][a%BURST_BYTES] = 1'b1;
          if (poison[b.port][a>>5] == '1) poison[b.port].delete(a >> 5);
        end
      end
    end
  endfunction

  function void remove_pending(axi_burst b);
    for (int k = 0; k < pending_writes[b.port].size(); k++) begin
      if (pending_writes[b.port][k] == b) begin
        pending_writes[b.port].delete(k);
        break;
      end
    end
  endfunction

  function void trace(axi_burst b, string what);
    longint unsigned lo;
    longint unsigned hi;
    byte unsigned value;
    if (!trace_on) return;
    b.range(lo, hi);
    if (trace_addr < lo || trace_addr > hi) return;
    if (b.is_write && write_byte(b, trace_addr, value))
      $display(
          "trace %h: %s %s, byte %h, queued %0d addr %0d data %0d done %0d resp %0d",
          trace_addr,
          what,
          b.describe(),
          value,
          b.t_queued,
          b.t_addr,
          b.t_first_data,
          b.t_done,
          b.bresp
      );
    else if (!b.is_write)
      $display(
          "trace %h: %s %s, AR %0d done %0d", trace_addr, what, b.describe(), b.t_addr, b.t_done
      );
  endfunction

  function void write_done(axi_burst b);
    bit decerr;
    outcome_e outcome;
    int excl;
    bit [1:0] want;
    trace(b, "BRESP");
    decerr = burst_decode_error(b);
    outcome = write_outcome(b);
    excl = b.exclusive_eligible() ? exclusive_outcome(b) : -2;
    if (b.lock) exclusive_prediction[b.port] = excl;
    remove_pending(b);

    if (decerr) begin
      if (b.bresp != AXI_RESP_DECERR)
        fail($sformatf("%s: BRESP %0d, want DECERR", b.describe(), b.bresp));
      // The lines inside the capacity are still written
      if (outcome == EXPECT_OKAY && excl == -2) apply_write(b);
      else stale_writes[b.port].push_back(b);
    end else if (b.bresp == AXI_RESP_SLVERR) begin
      if (outcome == EXPECT_OKAY)
        fail($sformatf("%s: BRESP SLVERR, want OKAY (old data correctable)", b.describe()));
      stale_writes[b.port].push_back(b);
    end else begin
      if (outcome == EXPECT_SLVERR)
        fail($sformatf(
             "%s: BRESP %0d, want SLVERR (partial write over uncorrectable data)",
             b.describe(),
             b.bresp
             ));
      if (excl == -2) begin
        if (b.bresp != AXI_RESP_OKAY)
          fail($sformatf("%s: BRESP %0d, want OKAY", b.describe(), b.bresp));
        apply_write(b);
      end else begin
        want = (excl == 1) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
        if (excl >= 0 && b.bresp != want)
          fail($sformatf("%s: BRESP %0d, want %0d", b.describe(), b.bresp, want));
        if (b.bresp == AXI_RESP_EXOKAY) apply_write(b);
        else if (b.bresp != AXI_RESP_OKAY)
          fail($sformatf("%s: BRESP %0d on an exclusive write", b.describe(), b.bresp));
        // A failed exclusive write may or may not leave the reservation. One
        // that a newer read replaced leaves the newer one, which it may
        // have been checked against.
        if (!replaced_resv.exists(b)) resv[b.port][b.id].valid = (b.bresp == AXI_RESP_OKAY);
        resv[b.port][b.id].ambiguous = 1;
      end
    end

    // Every inserted write line clears the reservations its strobes touch
    for (int id = 0; id < (1 << AXI_ID_BITS); id++) begin
      if (id == b.id && excl != -2) continue;
      if (failed_exclusive(b)) break;
      if (resv[b.port][id].valid && strobes_touch(
              b, resv[b.port][id].addr, resv[b.port][id].bytes
          )) begin
        if (resv[b.port][id].t_last >= 0 && b.t_first_data > resv[b.port][id].t_last)
          resv[b.port][id].valid = 0;
        else resv[b.port][id].ambiguous = 1;
      end
    end
    if (replaced_resv.exists(b)) replaced_resv.delete(b);
    b.overlapping.delete();
    finished_writes[b.port].push_back(b);
    if (finished_writes[b.port].size() > 256) void'(finished_writes[b.port].pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Reads

  function void read_started(axi_burst b);
    int lo;
    int hi;
    longint unsigned line;
    byte unsigned value;
    trace(b, "AR");
    b.snapshot.delete();
    b.snapshot_known.delete();
    b.half_state.delete();
    b.snapshot_order.delete();
    b.snapshot_key.delete();
    for (int i = 0; i <= int'(b.len); i++) begin
      b.beat_lanes(i, lo, hi);
      line = longint'(b.beat_line_addr(i));
      for (int h = 0; h < 2; h++) b.half_state.push_back(half_state(b.port, (line >> 5) + h));
      for (int k = 0; k < LINE_BYTES; k++) begin
        bit known;
        known = (k >= lo && k <= hi) ? byte_known(b.port, line + k, value) : 0;
        b.snapshot.push_back(value);
        b.snapshot_known.push_back(known);
        b.snapshot_order.push_back(byte_order(b.port, line + k));
        b.snapshot_key.push_back(byte_key(b.port, line + k));
      end
    end
    for (int k = 0; k < pending_writes[b.port].size(); k++)
    if (pending_writes[b.port][k].overlaps(b)) b.overlapping.push_back(pending_writes[b.port][k]);
    for (int k = 0; k < stale_writes[b.port].size(); k++)
    if (stale_writes[b.port][k].overlaps(b)) b.overlapping.push_back(stale_writes[b.port][k]);
    open_reads[b.port].push_back(b);
    // A FIXED burst reserves beat bytes times beats from its address, like
    // an INCR burst of the same shape, although it reads only one beat's bytes
    if (b.lock && b.exclusive_eligible()) begin
      reservation_t r;
      r.valid = 1;
      r.addr = b.addr;
      r.bytes = b.total_bytes();
      r.t_addr = b.t_addr;
      r.t_last = -1;
      r.ambiguous = 0;
      // Another exclusive read of the same ID still open makes the order unclear
      if (resv[b.port][b.id].valid && resv[b.port][b.id].t_last < 0) r.ambiguous = 1;
      foreach (pending_writes[b.port][k]) begin
        axi_burst w;
        w = pending_writes[b.port][k];
        if (w.id == b.id && w.lock && w.exclusive_eligible() && !replaced_resv.exists(w))
          replaced_resv[w] = resv[b.port][b.id];
      end
      resv[b.port][b.id] = r;
    end
  endfunction

  function half_state_e half_state(int port, longint unsigned half);
    byte unsigned value;
    if (poison[port].exists(half)) return HALF_POISONED;
    for (int k = 0; k < BURST_BYTES; k++)
    if (!byte_known(port, half * BURST_BYTES + k, value)) return HALF_UNKNOWN;
    return HALF_CLEAN;
  endfunction

  // Whether beat i of write w wrote the byte at addr, and its value
  function bit beat_byte(axi_burst w, int i, longint unsigned addr, output byte unsigned value);
    int lo;
    int hi;
    longint unsigned line;
    value = 0;
    w.beat_lanes(i, lo, hi);
    line = longint'(w.beat_line_addr(i));
    if (addr < line + lo || addr > line + hi || !w.wstrb[i][addr-line]) return 0;
    value = w.wdata[i][8*(addr-line)+:8];
    return 1;
  endfunction

  // The value that write w leaves in the byte at addr: that of its last beat
  // over the byte
  function bit write_byte(axi_burst w, longint unsigned addr, output byte unsigned value);
    byte unsigned beat_value;
    bit found;
    found = 0;
    value = 0;
    for (int i = 0; i <= int'(w.len); i++) begin
      if (beat_byte(w, i, addr, beat_value)) begin
        value = beat_value;
        found = 1;
      end
    end
    return found;
  endfunction

  function bit write_pending_on(int port, longint unsigned half, axi_burst b);
    foreach (b.overlapping[k]) if (write_touches_half(b.overlapping[k], half)) return 1;
    return 0;
  endfunction

  // A beat of an overlapping write that meets the bytes of a read beat, with
  // its lanes worked out once for the whole read beat
  typedef struct {
    axi_burst burst;
    int beat;
    longint order;
    longint key;
    bit sure;
    longint unsigned line;
    int lo;
    int hi;
  } write_beat_t;

  function bit write_beat_byte(write_beat_t w, longint unsigned addr, output byte unsigned value);
    value = 0;
    if (addr < w.line + w.lo || addr > w.line + w.hi || !w.burst.wstrb[w.beat][addr-w.line])
      return 0;
    value = w.burst.wdata[w.beat][8*(addr-w.line)+:8];
    return 1;
  endfunction

  function void read_beat(axi_burst b, int beat, longint now);
    int lo;
    int hi;
    longint place_lo;
    longint place_next;
    int lo_byte;
    int next_byte;
    write_beat_t touching[$];
    longint unsigned line;
    bit [1:0] resp;
    bit user;
    bit decerr;
    bit covered_bad;
    bit maybe_bad;
    bit [1:0] ok_resp;
    resp = b.rresp[beat];
    user = b.ruser[beat];
    b.beat_lanes(beat, lo, hi);
    line   = longint'(b.beat_line_addr(beat));
    decerr = maps[b.port].decode_error(line);
    checked_beats++;
    if (decerr) begin
      if (resp != AXI_RESP_DECERR)
        fail($sformatf("%s beat %0d: RRESP %0d, want DECERR", b.describe(), beat, resp));
      else if (b.rdata[beat] != '0)
        fail($sformatf("%s beat %0d: DECERR beat with nonzero data", b.describe(), beat));
      return;
    end

    // Poison is per 32 B burst, so only the halves that the beat's bytes
    // come from decide its response. A half is surely bad when it was
    // uncorrectable at AR and no write touched it since; writes never make a
    // good half bad.
    covered_bad = 0;
    maybe_bad   = 0;
    for (int h = 0; h < 2; h++) begin
      longint unsigned half;
      half_state_e state;
      half  = (line >> 5) + h;
      state = b.half_state[2*beat+h];
      if (lo >= (h + 1) * BURST_BYTES || hi < h * BURST_BYTES) continue;
      if (state == HALF_POISONED && !write_pending_on(b.port, half, b)) covered_bad = 1;
      else if (state != HALF_CLEAN) maybe_bad = 1;
    end
    ok_resp = b.exclusive_eligible() ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
    if (expect_poison[b.port] > 0) begin
      expect_poison[b.port]--;
      covered_bad = 1;
    end
    if (allow_poison[b.port] > 0) begin
      allow_poison[b.port]--;
      maybe_bad = 1;
    end

    if (resp == AXI_RESP_SLVERR) begin
      if (!user) fail($sformatf("%s beat %0d: SLVERR without RUSER poison", b.describe(), beat));
      if (!covered_bad && !maybe_bad)
        fail($sformatf("%s beat %0d: SLVERR on correctable data", b.describe(), beat));
      return;
    end
    if (covered_bad) begin
      fail($sformatf("%s beat %0d: RRESP %0d, want SLVERR with poison", b.describe(), beat, resp));
      return;
    end
    if (resp != ok_resp || user)
      fail($sformatf(
           "%s beat %0d: RRESP %0d RUSER %0d, want %0d", b.describe(), beat, resp, user, ok_resp));

    // Data, byte by byte over the beat's lanes. A write in flight that is
    // older in AW order than the one the byte held at AR is already overtaken,
    // and a newer one may show any of its beats. Each byte narrows the place
    // of the beat in the line's write order: at or after the oldest version
    // its value can be, and before the first sure write beat over it after
    // the newest one.
    place_lo = beat_key(-1, 0);
    place_next = beat_key(now + 1, 0);
    lo_byte = -1;
    next_byte = -1;

    // Write beats over this beat's bytes
    foreach (b.overlapping[w]) begin
      write_beat_t t;
      t.burst = b.overlapping[w];
      t.order = write_order(t.burst);
      t.sure  = write_sure(t.burst);
      for (int i = 0; i <= int'(t.burst.len); i++) begin
        t.beat = i;
        t.key  = beat_key(t.order, i);
        t.burst.beat_lanes(i, t.lo, t.hi);
        t.line = longint'(t.burst.beat_line_addr(i));
        if (t.line + t.hi >= line + lo && t.line + t.lo <= line + hi) touching.push_back(t);
      end
    end
    for (int k = lo; k <= hi; k++) begin
      byte unsigned got;
      bit ok;
      int index;
      longint byte_lo;
      longint byte_hi;
      longint byte_next;
      got = b.rdata[beat][8*k+:8];
      index = beat * LINE_BYTES + k;
      ok = !b.snapshot_known[index] || b.snapshot[index] == got;
      byte_lo = b.snapshot_key[index];
      byte_hi = byte_lo;
      foreach (touching[t]) begin
        byte unsigned value;
        if (touching[t].order <= b.snapshot_order[index]) continue;
        if (!write_beat_byte(touching[t], line + k, value) || value != got) continue;
        if (!ok || touching[t].key < byte_lo) byte_lo = touching[t].key;
        if (!ok || touching[t].key > byte_hi) byte_hi = touching[t].key;
        ok = 1;
      end
      checked_bytes++;
      if (!ok) begin
        fail($sformatf(
             "%s beat %0d byte %h: got %h, want %h",
             b.describe(),
             beat,
             line + k,
             got,
             b.snapshot[index]
             ));
        return;
      end
      byte_next = place_next;
      foreach (touching[t]) begin
        byte unsigned value;
        if (!touching[t].sure || touching[t].order <= b.snapshot_order[index]) continue;
        if (write_beat_byte(touching[t], line + k, value) && touching[t].key > byte_hi &&
            touching[t].key < byte_next)
          byte_next = touching[t].key;
      end
      if (byte_lo > place_lo) begin
        place_lo = byte_lo;
        lo_byte = k;
      end
      if (byte_next < place_next) begin
        place_next = byte_next;
        next_byte = k;
      end
    end

    // One line request reads the whole line at one place in its write order
    if (place_lo >= place_next) begin
      fail($sformatf(
           "%s beat %0d (AR at %0d, compared at %0d): byte %h holds %s, but byte %h lacks %s",
           b.describe(),
           beat,
           b.t_addr,
           now,
           line + lo_byte,
           key_text(place_lo),
           line + next_byte,
           key_text(place_next)
           ));
      return;
    end
    check_line_order(b, beat, line, place_lo, place_next, now);
  endfunction

  // A write beat that surely lands once inserted: not exclusive, not cut by a
  // reset, and answered OKAY or sure to be
  function bit write_sure(axi_burst w);
    if (w.lock || w.dropped || burst_decode_error(w)) return 0;
    if (w.done) return w.bresp == AXI_RESP_OKAY;
    return write_outcome(w) == EXPECT_OKAY;
  endfunction

  // A read beat inserted after another one of its port must not hold an
  // older version of the line than that one returned, and one inserted
  // before it must not hold a newer one
  function void check_line_order(axi_burst b, int beat, longint unsigned line, longint lo,
                                 longint next, longint now);
    longint unsigned line_addr;
    line_view_t view;
    line_view_t views[$];
    line_view_t kept[$];
    line_view_t floor;
    bit has_floor;
    longint oldest_open;
    axi_burst reads[$];
    line_addr = line >> LINE_OFFSET_BITS;
    view.rank = beat_key(b.t_addr, beat);
    view.lo = lo;
    view.next = next;
    view.what = $sformatf("%s beat %0d (AR at %0d, compared at %0d)", b.describe(), beat,
                          b.t_addr, now);
    if (line_views[b.port].exists(line_addr)) views = line_views[b.port][line_addr];
    has_floor = line_floor[b.port].exists(line_addr);
    if (has_floor) floor = line_floor[b.port][line_addr];

    if (has_floor && floor.lo >= next) line_order_fail(view, floor, line);
    else begin
      foreach (views[k]) begin
        if (views[k].rank < view.rank && views[k].lo >= next) begin
          line_order_fail(view, views[k], line);
          break;
        end
        if (views[k].rank > view.rank && lo >= views[k].next) begin
          line_order_fail(views[k], view, line);
          break;
        end
      end
    end
    views.push_back(view);

    // Every later compare comes from a read of later rank than these
    oldest_open = beat_key(now + 1, 0);
    reads = open_reads[b.port];
    foreach (reads[k])
      if (beat_key(reads[k].t_addr, 0) < oldest_open) oldest_open = beat_key(reads[k].t_addr, 0);
    foreach (views[k]) begin
      if (views[k].rank >= oldest_open) kept.push_back(views[k]);
      else if (!has_floor || views[k].lo > floor.lo) begin
        floor = views[k];
        has_floor = 1;
      end
    end
    line_views[b.port][line_addr] = kept;
    if (has_floor) line_floor[b.port][line_addr] = floor;
  endfunction

  function void line_order_fail(line_view_t later, line_view_t earlier, longint unsigned line);
    fail($sformatf(
         "line %h out of insertion order: %s lacks %s, which the earlier %s holds",
         line,
         later.what,
         key_text(later.next),
         earlier.what
         ));
  endfunction

  function void read_done(axi_burst b);
    for (int k = 0; k < open_reads[b.port].size(); k++) begin
      if (open_reads[b.port][k] == b) begin
        open_reads[b.port].delete(k);
        break;
      end
    end
    if (b.lock && b.exclusive_eligible() && resv[b.port][b.id].valid &&
        resv[b.port][b.id].t_addr == b.t_addr)
      resv[b.port][b.id].t_last = b.t_done;
    b.overlapping.delete();
    b.snapshot.delete();
    b.snapshot_known.delete();
    b.half_state.delete();
    b.snapshot_order.delete();
    b.snapshot_key.delete();
  endfunction

  // A reset drops whatever was in flight, so those writes may or may not
  // have landed
  function void port_reset(int port);
    foreach (pending_writes[port][k])
    if (replaced_resv.exists(pending_writes[port][k])) replaced_resv.delete(pending_writes[port][k]);
    for (int k = 0; k < pending_writes[port].size(); k++)
    stale_writes[port].push_back(pending_writes[port][k]);
    pending_writes[port].delete();
    for (int k = 0; k < open_reads[port].size(); k++) begin
      open_reads[port][k].snapshot_order.delete();
      open_reads[port][k].snapshot_key.delete();
    end
    open_reads[port].delete();
    forget_views(port);
    for (int id = 0; id < (1 << AXI_ID_BITS); id++) resv[port][id].valid = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Activate-limited bound for random 64 B reads, in lines per CK per PC

  static function real act_bound_lines_per_ck(int rrd, int faw);
    real per_act;
    per_act = real'(rrd);
    if (real'(faw) / 4.0 > per_act) per_act = real'(faw) / 4.0;
    // A line also holds the PC's data bus for 4 CK, which is longer than its
    // share of the channel's row bus (one ACT per 1.5 CK for two PCs)
    if (per_act < 4.0) per_act = 4.0;
    return 1.0 / per_act;
  endfunction

endclass
