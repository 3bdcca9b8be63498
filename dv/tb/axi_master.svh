// AXI4 master for one port, stepped once per clock by the testbench
class axi_master;

  virtual chw_axi_if vif;
  int port;
  hbmc_ref_model model;
  longint now;

  // Backpressure and pacing, in percent of cycles
  int aw_idle_pct;
  int w_idle_pct;
  int ar_idle_pct;
  int b_ready_pct = 100;
  int r_ready_pct = 100;
  // W beats of a burst wait for its AW plus up to w_lag_max cycles, unless
  // w_may_lead allows them ahead of the AW
  bit w_may_lead;
  int w_lag_max;
  int max_reads = 64;
  int max_writes = 64;

  axi_burst aw_q[$];
  axi_burst w_q[$];
  axi_burst ar_q[$];
  axi_burst wr_open[$];
  axi_burst rd_open[$];
  axi_burst cur_aw;
  axi_burst cur_w;
  axi_burst cur_ar;
  axi_burst r_active;
  int w_beat;
  int w_wait;
  longint seq;
  bit was_in_reset;

  int errors;
  int reads_done;
  int writes_done;
  int beats_read;
  longint last_progress;

  function new(virtual chw_axi_if vif, int port, hbmc_ref_model model);
    this.vif   = vif;
    this.port  = port;
    this.model = model;
    drive_idle();
  endfunction

  function void fail(string msg);
    errors++;
    $error("port %0d: %s", port, msg);
  endfunction

  function void set_backpressure(int idle_pct, int ready_pct, int lag_max, bit may_lead);
    aw_idle_pct = idle_pct;
    w_idle_pct  = idle_pct;
    ar_idle_pct = idle_pct;
    b_ready_pct = ready_pct;
    r_ready_pct = ready_pct;
    w_lag_max   = lag_max;
    w_may_lead  = may_lead;
  endfunction

  function void submit(axi_burst b);
    b.port = port;
    b.cache = 4'($urandom());
    b.prot = 3'($urandom());
    b.qos = 4'($urandom());
    b.t_queued = now;
    seq++;
    if (b.is_write) begin
      aw_q.push_back(b);
      w_q.push_back(b);
    end else begin
      ar_q.push_back(b);
    end
  endfunction

  function int in_flight();
    return aw_q.size() + w_q.size() + ar_q.size() + wr_open.size() + rd_open.size() +
        (cur_aw != null) + (cur_ar != null);
  endfunction

  function bit idle();
    return in_flight() == 0 && cur_w == null;
  endfunction

  function string oldest_open();
    string text;
    text = "";
    if (wr_open.size() > 0)
      text = $sformatf(
          "; oldest write %s, AW at %0d, %0d W beats sent",
          wr_open[0].describe(),
          wr_open[0].t_addr,
          wr_open[0].w_sent
      );
    if (rd_open.size() > 0)
      text = {
        text,
        $sformatf(
            "; oldest read %s, AR at %0d, %0d beats back",
            rd_open[0].describe(),
            rd_open[0].t_addr,
            rd_open[0].rdata.size()
        )
      };
    return text;
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
    vif.aw <= '0;
    vif.w <= '0;
    vif.ar <= '0;
  endfunction

  function bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function void note_write_start(axi_burst b);
    if (b.started) return;
    b.started = 1;
    model.write_started(b);
    cover_write(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Cover points

  bit [4:0] stalled_q;

  function void cover_burst(axi_burst b, string direction);
    string kind;
    case (b.burst)
      AXI_BURST_FIXED: kind = "fixed";
      AXI_BURST_WRAP: kind = "wrap";
      default: kind = "incr";
    endcase
    tb_cover_pkg::hit($sformatf("axi_%s_%s", direction, kind));
    if (b.size < 3'd6) tb_cover_pkg::hit($sformatf("axi_%s_narrow", direction));
  endfunction

  // A write that meets a pending one may merge; one that covers part of a
  // 32 B half needs a read-modify-write
  function void cover_write(axi_burst b);
    bit partial;
    if (b.overlapping.size() != 0) tb_cover_pkg::hit("hazard_write_after_write");
    partial = 1'b0;
    foreach (b.wstrb[i])
    for (int h = 0; h < AXI_STRB_BITS / 32; h++)
    if (b.wstrb[i][32*h+:32] != '0 && b.wstrb[i][32*h+:32] != '1) partial = 1'b1;
    if (partial) tb_cover_pkg::hit("hazard_partial_write");
  endfunction

  function void cover_read(axi_burst b);
    foreach (model.pending_writes[port][k]) begin
      if (model.pending_writes[port][k].overlaps(b)) begin
        tb_cover_pkg::hit("hazard_read_after_write");
        break;
      end
    end
  endfunction

  // Each start of a stall, per AXI channel and port
  function void cover_stalls();
    bit [4:0] stalled;
    string names[5] = '{"aw", "w", "ar", "r", "b"};
    stalled = {
      vif.bvalid && !vif.bready,
      vif.rvalid && !vif.rready,
      vif.arvalid && !vif.arready,
      vif.wvalid && !vif.wready,
      vif.awvalid && !vif.awready
    };
    for (int k = 0; k < 5; k++)
    if (stalled[k] && !stalled_q[k])
      tb_cover_pkg::hit($sformatf("stall_%s_port%0d", names[k], port));
    stalled_q = stalled;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset: bursts with any handshake are dropped, untouched ones stay queued

  function void keep_untouched(ref axi_burst q[$], input axi_burst extra);
    axi_burst kept[$];
    if (extra != null) q.push_front(extra);
    foreach (q[k]) begin
      if (q[k].start_time() < 0) begin
        kept.push_back(q[k]);
      end else begin
        q[k].done = 1;
        q[k].dropped = 1;
      end
    end
    q = kept;
  endfunction

  function void enter_reset();
    foreach (wr_open[k]) {wr_open[k].done, wr_open[k].dropped} = 2'b11;
    foreach (rd_open[k]) {rd_open[k].done, rd_open[k].dropped} = 2'b11;
    if (cur_w != null && cur_w.start_time() >= 0) {cur_w.done, cur_w.dropped} = 2'b11;
    wr_open.delete();
    rd_open.delete();
    keep_untouched(aw_q, cur_aw);
    w_q = aw_q;
    keep_untouched(ar_q, cur_ar);
    cur_aw = null;
    cur_w = null;
    cur_ar = null;
    r_active = null;
    w_beat = 0;
    model.port_reset(port);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-clock step

  // Handshakes are sampled in the edge's active region, before the design's
  // flops update, and the next values are driven with nonblocking writes.

  function void step(bit in_reset, longint cycle);
    now = cycle;
    if (in_reset) begin
      if (!was_in_reset) enter_reset();
      was_in_reset = 1;
      if (vif.awready || vif.wready || vif.arready)
        fail("a ready is high while the port is in reset");
      if (vif.bvalid || vif.rvalid) fail("a response valid is high while the port is in reset");
      drive_idle();
      return;
    end
    was_in_reset = 0;
    sample ();
    drive();
  endfunction

  function void sample ();
    cover_stalls();

    // AW
    if (vif.awvalid && vif.awready && cur_aw != null) begin
      cover_burst(cur_aw, "write");
      cur_aw.t_addr = now;
      note_write_start(cur_aw);
      wr_open.push_back(cur_aw);
      cur_aw = null;
      last_progress = now;
    end

    // W
    if (vif.wvalid && vif.wready && cur_w != null) begin
      if (w_beat == 0) begin
        cur_w.t_first_data = now;
        note_write_start(cur_w);
      end
      w_beat++;
      cur_w.w_sent  = w_beat;
      last_progress = now;
      if (w_beat > int'(cur_w.len)) begin
        cur_w.t_last_data = now;
        cur_w = null;
        w_beat = 0;
      end
    end

    // B
    if (vif.bvalid && vif.bready) take_b();

    // AR
    if (vif.arvalid && vif.arready && cur_ar != null) begin
      cover_burst(cur_ar, "read");
      cover_read(cur_ar);
      cur_ar.t_addr = now;
      model.read_started(cur_ar);
      rd_open.push_back(cur_ar);
      cur_ar = null;
      last_progress = now;
    end

    // R
    if (vif.rvalid && vif.rready) take_r();
  endfunction

  function void take_b();
    axi_burst b;
    int index;
    index = -1;
    foreach (wr_open[k]) begin
      if (wr_open[k].id == vif.b.id) begin
        index = k;
        break;
      end
    end
    if (index < 0) begin
      fail($sformatf("BRESP for ID %0h with no write open", vif.b.id));
      return;
    end
    b = wr_open[index];
    wr_open.delete(index);
    if (b.w_sent != int'(b.len) + 1)
      fail($sformatf("%s: BRESP after %0d of %0d W beats", b.describe(), b.w_sent, b.len + 1));
    b.bresp = vif.b.resp;
    if (b.lock && b.exclusive_eligible())
      tb_cover_pkg::hit((b.bresp == AXI_RESP_EXOKAY) ? "exclusive_pass" : "exclusive_fail");
    b.t_done = now;
    b.done   = 1;
    writes_done++;
    last_progress = now;
    model.write_done(b);
  endfunction

  function void take_r();
    axi_burst b;
    int index;
    int beat;
    if (r_active != null) begin
      if (vif.r.id != r_active.id)
        fail($sformatf("R beat of ID %0h inside the burst of ID %0h", vif.r.id, r_active.id));
      b = r_active;
    end else begin
      index = -1;
      foreach (rd_open[k]) begin
        if (rd_open[k].id == vif.r.id && rd_open[k].rdata.size() == 0) begin
          index = k;
          break;
        end
      end
      if (index < 0) begin
        fail($sformatf("R beat for ID %0h with no read open", vif.r.id));
        return;
      end
      b = rd_open[index];
      b.t_first_data = now;
      r_active = b;
    end
    beat = b.rdata.size();
    b.rdata.push_back(vif.r.data);
    b.rresp.push_back(vif.r.resp);
    b.ruser.push_back(vif.r.user);
    beats_read++;
    last_progress = now;
    model.read_beat(b, beat, now);
    if (vif.r.last != (beat == int'(b.len)))
      fail($sformatf("%s: RLAST %0d on beat %0d", b.describe(), vif.r.last, beat));
    if (beat == int'(b.len)) begin
      b.t_done = now;
      b.done   = 1;
      reads_done++;
      r_active = null;
      foreach (rd_open[k]) begin
        if (rd_open[k] == b) begin
          rd_open.delete(k);
          break;
        end
      end
      model.read_done(b);
    end
  endfunction

  function void drive();
    // AW
    if (cur_aw == null && aw_q.size() > 0 && wr_open.size() < max_writes && !chance(
            aw_idle_pct
        )) begin
      cur_aw = aw_q.pop_front();
    end
    vif.awvalid <= (cur_aw != null);
    if (cur_aw != null) vif.aw <= ax_of(cur_aw);

    // W, in AW order
    if (cur_w == null && w_q.size() > 0) begin
      axi_burst n;
      n = w_q[0];
      if (w_may_lead || (n.t_addr >= 0 && now >= n.t_addr + w_wait)) begin
        cur_w  = w_q.pop_front();
        w_beat = 0;
        w_wait = (w_lag_max > 0) ? $urandom_range(w_lag_max) : 0;
      end
    end
    if (cur_w != null && !(vif.wvalid && !vif.wready) && chance(w_idle_pct)) begin
      vif.wvalid <= 1'b0;
    end else if (cur_w != null) begin
      axi_w_t w;
      w.data = cur_w.wdata[w_beat];
      w.strb = cur_w.wstrb[w_beat];
      w.last = (w_beat == int'(cur_w.len));
      vif.w <= w;
      vif.wvalid <= 1'b1;
    end else begin
      vif.wvalid <= 1'b0;
    end

    // AR
    if (cur_ar == null && ar_q.size() > 0 && rd_open.size() < max_reads && !chance(
            ar_idle_pct
        )) begin
      cur_ar = ar_q.pop_front();
    end
    vif.arvalid <= (cur_ar != null);
    if (cur_ar != null) vif.ar <= ax_of(cur_ar);

    vif.bready <= chance(b_ready_pct);
    vif.rready <= chance(r_ready_pct);
  endfunction

  function axi_ax_t ax_of(axi_burst b);
    axi_ax_t a;
    a = '0;
    a.id = b.id;
    a.addr = b.addr;
    a.len = b.len;
    a.size = b.size;
    a.burst = b.burst;
    a.lock = b.lock;
    a.cache = b.cache;
    a.prot = b.prot;
    a.qos = b.qos;
    return a;
  endfunction

endclass
