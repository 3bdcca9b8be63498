// APB4 register block: configuration, shadows, error logs and interrupt
//
// The setup phase registers the block selects and word offset of PADDR. The
// first access cycle, a wait state, forms the read word, PSLVERR and the write
// selects from those flops and registers them, and the transfer completes in
// the second access cycle. A write merges its strobed bytes into the
// registered read word and takes effect at the end of that cycle. If reset
// ends between the setup and access phases, the address is taken again in the
// access phase, which costs one more wait state.
module chw_csr
  import chw_pkg::*;
  import chw_csr_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int SID_BITS = 2,
    parameter int QUEUE_DEPTH = 64,
    localparam int NUM_PORTS = 2 * NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [APB_ADDR_BITS-1:0] paddr,
    input  logic [APB_DATA_BITS-1:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [APB_DATA_BITS-1:0] prdata,
    output logic                     pready,
    output logic                     pslverr,

    // Reconfiguration
    output timing_t                         csr_shadow_timing,
    output logic    [    MR_COUNT-1:0][7:0] csr_mr_shadow        [NUM_CHANNELS],
    output logic                            csr_ecc_enable,
    output logic                            csr_init_req,
    output logic                            csr_fill_enable,
    output logic    [NUM_CHANNELS-1:0]      csr_update_req,
    output logic                            csr_arfm_req,
    output logic    [             1:0]      csr_arfm_level,
    input  logic                            recfg_csr_init_done,
    input  logic                            recfg_csr_fill_done,
    input  logic    [NUM_CHANNELS-1:0]      recfg_csr_update_busy,
    input  logic                            recfg_csr_arfm_busy,

    // Unit settings
    output map_cfg_t     csr_map    [   NUM_PORTS],
    output sched_cfg_t   csr_sched,
    output refresh_cfg_t csr_refresh,
    output phy_delay_t   csr_delay  [NUM_CHANNELS][2],

    // Training and power states
    output train_cfg_t                       csr_train,
    output logic          [NUM_CHANNELS-1:0] csr_train_wdqs_req,
    output logic          [   NUM_PORTS-1:0] csr_train_deskew_req,
    input  train_status_t                    train_csr_status    [NUM_CHANNELS],
    input  train_result_t                    train_csr_result    [   NUM_PORTS],
    output pwr_cfg_t                         csr_pwr,
    output logic          [NUM_CHANNELS-1:0] csr_pwr_sr_enter,
    output logic          [NUM_CHANNELS-1:0] csr_pwr_sr_exit,
    input  pwr_status_t                      pwr_csr_status      [NUM_CHANNELS],

    // Events
    input rd_events_t       rdp_csr_events        [   NUM_PORTS],
    input logic             axi_csr_decerr        [   NUM_PORTS],
    input logic       [2:0] phy_aerr              [NUM_CHANNELS],
    input logic       [2:0] phy_derr              [NUM_CHANNELS][2],
    input logic       [1:0] refresh_csr_debt_alarm[NUM_CHANNELS],

    output logic irq
);

  localparam int CHANNEL_BITS = 2;
  localparam int PORT_BITS = 3;
  localparam int MAP_PORT_BITS = $clog2(NUM_PORTS);
  localparam int LATENCY_SLOT = 2;
  localparam int EVENT_SOURCES = (NUM_PORTS > LATENCY_SLOT + NUM_CHANNELS) ? NUM_PORTS :
      LATENCY_SLOT + NUM_CHANNELS;
  localparam int WORD_OFFSET_BITS = 9;  // PADDR[10:2]
  localparam logic [APB_DATA_BITS-1:0] BUILD_VALUE = {
    16'd0, 8'(QUEUE_DEPTH), 4'(SID_BITS), 4'(NUM_CHANNELS)
  };

  // Register state
  logic init_req_q;
  logic fill_enable_q;
  logic ecc_enable_q;
  logic [1:0] arfm_level_q;
  logic [EVENT_CLASSES-1:0] irq_enable_q;
  timing_t timing_q;
  sched_cfg_t sched_q;
  refresh_cfg_t refresh_q;
  logic [MR_COUNT-1:0][7:0] mr_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] latency_legal;

  // ---------------------------------------------------------------------------
  // APB transfer

  logic access_done;
  logic address_capture;
  logic word_capture;
  logic address_valid_q;
  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_BITS-1:0] read_word_q;

  assign access_done = psel && penable && pready_q;
  assign address_capture = psel && !address_valid_q;
  assign word_capture = psel && address_valid_q && !pready_q;

  // Address decode
  // PADDR reaches only the block selects and word offset registered in the
  // setup phase, because it arrives late and the read word is a wide mux.
  logic address_aligned;
  logic global_block;
  logic mr_block;
  logic port_block;
  logic global_select_q;
  logic mr_block_q;
  logic port_block_q;
  logic [WORD_OFFSET_BITS-1:0] word_offset_q;
  logic [WORD_BITS-1:0] global_word;
  logic [CHANNEL_BITS-1:0] mr_channel;
  logic [3:0] mr_index;
  logic [PORT_BITS-1:0] port_index;
  logic [PORT_WORD_BITS-1:0] port_word;
  logic [NUM_CHANNELS-1:0] mr_select;
  logic [NUM_PORTS-1:0] port_select;

  assign address_aligned = (paddr[1:0] == 2'b00);
  assign global_block = (paddr[15:10] == 6'h00);
  assign mr_block = (paddr[15:8] == 8'h04);
  assign port_block = (paddr[15:11] == 5'b00010);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_valid_q <= 1'b0;
      global_select_q <= 1'b0;
      mr_block_q <= 1'b0;
      port_block_q <= 1'b0;
      word_offset_q <= '0;
    end else begin
      address_valid_q <= psel && !access_done;
      if (address_capture) begin
        global_select_q <= address_aligned && global_block;
        mr_block_q <= address_aligned && mr_block;
        port_block_q <= address_aligned && port_block;
        word_offset_q <= paddr[WORD_OFFSET_BITS+1:2];
      end
    end
  end

  assign global_word = word_offset_q[7:0];
  assign mr_channel = word_offset_q[5:4];
  assign mr_index = word_offset_q[3:0];
  assign port_index = word_offset_q[8:6];
  assign port_word = word_offset_q[5:0];

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      mr_select[channel] = mr_block_q && (int'(mr_channel) == channel);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_select[port] = port_block_q && (int'(port_index) == port);
    end
  end

  logic [APB_DATA_BITS-1:0] global_read;
  logic global_mapped;
  logic [APB_DATA_BITS-1:0] port_read[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_mapped;
  logic [APB_DATA_BITS-1:0] read_word;
  logic address_error;
  logic write_allowed;

  always_comb begin
    read_word = '0;
    address_error = 1'b1;
    if (global_select_q) begin
      read_word = global_read;
      address_error = !global_mapped;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (mr_select[channel]) begin
          read_word = {24'd0, mr_q[channel][mr_index]};
          address_error = 1'b0;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_select[port]) begin
          read_word = port_read[port];
          address_error = !port_mapped[port];
        end
      end
    end
  end

  assign write_allowed = pwrite && !address_error;

  // Wait-state registers
  // The write decode and strobes are registered here, which APB4 allows
  // because the transfer holds until its access phase completes. PWDATA is
  // still taken live in the last access cycle.
  logic write_global_q;
  logic [NUM_CHANNELS-1:0] write_mr_q;
  logic [NUM_PORTS-1:0] write_port_q;
  logic [WORD_BITS-1:0] write_index_q;
  logic [3:0] write_strobe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= word_capture;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_word_q <= '0;
      pslverr_q <= 1'b0;
      write_global_q <= 1'b0;
      write_mr_q <= '0;
      write_port_q <= '0;
      write_index_q <= '0;
      write_strobe_q <= '0;
    end else if (word_capture) begin
      read_word_q <= read_word;
      pslverr_q <= address_error;
      write_global_q <= write_allowed && global_select_q;
      write_mr_q <= write_allowed ? mr_select : '0;
      write_port_q <= write_allowed ? port_select : '0;
      write_index_q <= global_word;
      write_strobe_q <= pstrb;
    end
  end

  assign prdata  = read_word_q;
  assign pready  = pready_q;
  assign pslverr = pslverr_q;

  // Write data
  // Only APB writes change the stored fields, so the word read in the wait
  // state is still current, and the merge stays off the address decode path.
  // The PHY codes and the counters also change in hardware, so they take the
  // strobed bytes alone and never use the merged word.
  logic [APB_DATA_BITS-1:0] byte_mask;
  logic [APB_DATA_BITS-1:0] write_word;
  logic [EVENT_CLASSES-1:0] write_ones;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{write_strobe_q[lane]}};
  end

  assign write_word = (read_word_q & ~byte_mask) | (pwdata & byte_mask);
  assign write_ones = pwdata[EVENT_CLASSES-1:0] & byte_mask[EVENT_CLASSES-1:0];

  // ---------------------------------------------------------------------------
  // Global registers

  logic global_write;
  logic [NUM_CHANNELS-1:0] mr_write;
  logic [NUM_PORTS-1:0] port_write;

  assign global_write = access_done && write_global_q;
  assign mr_write = access_done ? write_mr_q : '0;
  assign port_write = access_done ? write_port_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_req_q <= 1'b0;
      fill_enable_q <= 1'b0;
      ecc_enable_q <= 1'b1;
      arfm_level_q <= '0;
      irq_enable_q <= '0;
    end else if (global_write) begin
      case (write_index_q)
        // An INIT_REQ refused for its latencies drops the whole CTRL write
        WORD_CTRL: begin
          if (!write_ones[0] || (latency_legal == '1)) begin
            if (write_ones[0]) init_req_q <= 1'b1;
            fill_enable_q <= write_word[1];
            ecc_enable_q  <= write_word[4];
          end
        end
        WORD_ARFM: arfm_level_q <= write_word[1:0];
        WORD_IRQ_ENABLE: irq_enable_q <= write_word[EVENT_CLASSES-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q.age_cap <= 8'd64;
      sched_q.idle_close <= 8'd0;
      sched_q.bg_aware <= 1'b1;
      sched_q.wr_high_wm <= (QIDX_BITS + 1)'(QUEUE_DEPTH * 3 / 4);
      sched_q.wr_low_wm <= (QIDX_BITS + 1)'(QUEUE_DEPTH / 4);
      refresh_q.per_bank <= 1'b0;
      refresh_q.urgent_level <= 4'd4;
      refresh_q.dev_rfm <= 1'b0;
      refresh_q.dev_arfm <= 1'b0;
      refresh_q.raa_enable <= '0;
      refresh_q.level <= RAA_RESET;
      refresh_q.raasrf <= '1;
    end else if (global_write) begin
      case (write_index_q)
        WORD_SCHED0: begin
          sched_q.age_cap <= write_word[7:0];
          sched_q.idle_close <= write_word[15:8];
          sched_q.bg_aware <= write_word[16];
        end
        WORD_SCHED1: begin
          sched_q.wr_high_wm <= write_word[QIDX_BITS:0];
          sched_q.wr_low_wm  <= write_word[16+:QIDX_BITS+1];
        end
        WORD_REFRESH: begin
          refresh_q.per_bank <= write_word[0];
          refresh_q.urgent_level <= write_word[7:4];
          refresh_q.dev_rfm <= write_word[8];
          refresh_q.dev_arfm <= write_word[9];
          refresh_q.raa_enable <= write_word[19:16];
        end
        WORD_RAASRF: refresh_q.raasrf <= write_word[LONG_TIMER_BITS-1:0];
        WORD_RAA_LEVEL0, WORD_RAA_LEVEL1, WORD_RAA_LEVEL2, WORD_RAA_LEVEL3: begin
          refresh_q.level[write_index_q[1:0]].imt <= write_word[7:0];
          refresh_q.level[write_index_q[1:0]].mmt <= write_word[15:8];
          refresh_q.level[write_index_q[1:0]].dec <= write_word[23:16];
        end
        default: ;
      endcase
    end
  end

  // Shadow timing set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= TIMING_RESET;
    end else if (global_write) begin
      case (write_index_q)
        WORD_T_RL: timing_q.rl <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_WL: timing_q.wl <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RAS: timing_q.ras_h <= write_word[HALF_TIMER_BITS-1:0];
        WORD_T_RP: timing_q.rp_h <= write_word[HALF_TIMER_BITS-1:0];
        WORD_T_RTP: timing_q.rtp_h <= write_word[HALF_TIMER_BITS-1:0];
        WORD_T_WR: timing_q.wr_h <= write_word[HALF_TIMER_BITS-1:0];
        WORD_T_RC: timing_q.rc <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RCDRD: timing_q.rcdrd <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RCDWR: timing_q.rcdwr <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RRD: timing_q.rrd <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_FAW: timing_q.faw <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_CCDS: timing_q.ccds <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_CCDL: timing_q.ccdl <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_CCDR: timing_q.ccdr <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_WTRS: timing_q.wtrs <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_WTRL: timing_q.wtrl <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RTW: timing_q.rtw <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RREFD: timing_q.rrefd <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RFCAB: timing_q.rfcab <= write_word[LONG_TIMER_BITS-1:0];
        WORD_T_RFCPB: timing_q.rfcpb <= write_word[LONG_TIMER_BITS-1:0];
        WORD_T_MRD: timing_q.mrd <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_MOD: timing_q.mod <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_RDMRS: timing_q.rdmrs <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_XP: timing_q.xp <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_XS: timing_q.xs <= write_word[LONG_TIMER_BITS-1:0];
        WORD_T_REFI: timing_q.refi <= write_word[REFI_BITS-1:0];
        WORD_T_AP_RTP: timing_q.ap_rtp <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_AP_WR: timing_q.ap_wr <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_AP_RAS: timing_q.ap_ras <= write_word[CK_TIMER_BITS-1:0];
        WORD_T_BG_SEL: timing_q.bg_sel <= write_word[3:0];
        WORD_T_POWER_UP: timing_q.power_up <= write_word[POWER_UP_BITS-1:0];
        default: ;
      endcase
    end
  end

  // Mode-register shadows
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_mr
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mr_q[channel] <= MR_RESET;
      end else if (mr_write[channel]) begin
        mr_q[channel][write_index_q[3:0]] <= write_word[7:0];
      end
    end
  end

  // Latency range of each channel's MR shadows, which an INIT_REQ or UPDATE
  // write checks as they stand in its access cycle
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      latency_legal[channel] = (mr_q[channel][2] >= 8'(RL_MIN)) &&
          (mr_q[channel][2] <= 8'(RL_MAX)) && (mr_q[channel][1][4:0] >= 5'(WL_MIN));
    end
  end

  // ---------------------------------------------------------------------------
  // Requests to reconfiguration

  logic update_write;
  logic init_write;
  logic arfm_write;
  logic arfm_request;
  logic [1:0] arfm_level_next;
  logic dev_arfm_next;
  logic arfm_level_legal;
  logic [NUM_CHANNELS-1:0] update_req_q;
  logic [NUM_CHANNELS-1:0] latency_refused;
  logic [NUM_CHANNELS-1:0] latency_refused_q;
  logic arfm_req_q;
  logic arfm_illegal_q;
  logic [1:0] arfm_level_out_q;

  assign update_write = global_write && (write_index_q == WORD_UPDATE);
  assign init_write = global_write && (write_index_q == WORD_CTRL) && write_ones[0];
  assign arfm_write = global_write && (write_index_q == WORD_ARFM);
  assign arfm_request = arfm_write && write_ones[8];
  assign arfm_level_next = arfm_write ? write_word[1:0] : arfm_level_q;
  assign dev_arfm_next = (global_write && (write_index_q == WORD_REFRESH)) ? write_word[9] :
      refresh_q.dev_arfm;

  // A device without ARFM knows only level 0 (Table 37). The level is checked
  // at an ARFM request and at the initialization request, which both hand it
  // to reconfiguration, and the level passed on is 0 while it is illegal.
  assign arfm_level_legal = refresh_q.dev_arfm || (arfm_level_next == 2'b00);

  // An update is refused per channel. A refused INIT_REQ is logged once, for
  // the lowest channel out of range.
  always_comb begin
    latency_refused = '0;
    if (update_write) latency_refused = write_ones[NUM_CHANNELS-1:0] & ~latency_legal;
    if (init_write) latency_refused = ~latency_legal & (latency_legal + 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_req_q <= '0;
      latency_refused_q <= '0;
      arfm_req_q <= 1'b0;
      arfm_illegal_q <= 1'b0;
      arfm_level_out_q <= '0;
    end else begin
      update_req_q <= update_write ? write_ones[NUM_CHANNELS-1:0] & latency_legal : '0;
      latency_refused_q <= latency_refused;
      arfm_req_q <= arfm_request && arfm_level_legal;
      arfm_illegal_q <= (arfm_request || init_write) && !arfm_level_legal;
      arfm_level_out_q <= dev_arfm_next ? arfm_level_next : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Ports

  map_cfg_t   port_map  [NUM_PORTS];
  phy_delay_t port_delay[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    chw_csr_port #(
        .SID_BITS(SID_BITS)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_index  (port_word),
        .write_index (write_index_q[PORT_WORD_BITS-1:0]),
        .write_en    (port_write[port]),
        .write_word  (write_word),
        .write_strobe(write_strobe_q),
        .train_result(train_csr_result[port]),
        .read_word   (port_read[port]),
        .word_mapped (port_mapped[port]),
        .port_map    (port_map[port]),
        .port_delay  (port_delay[port])
    );
  end

  // Map check, armed by an initialization or update request
  logic map_check_arm;
  logic [NUM_PORTS-1:0] map_invalid;
  logic map_illegal_valid;
  logic [MAP_PORT_BITS-1:0] map_illegal_port;

  assign map_check_arm = init_write || (update_write && (write_ones[NUM_CHANNELS-1:0] != '0));

  chw_csr_map_check #(
      .NUM_PORTS(NUM_PORTS),
      .SID_BITS (SID_BITS)
  ) u_map_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .map_cfg      (port_map),
      .check_arm    (map_check_arm),
      .map_invalid  (map_invalid),
      .illegal_valid(map_illegal_valid),
      .illegal_port (map_illegal_port)
  );

  // ---------------------------------------------------------------------------
  // Training and power registers

  logic [APB_DATA_BITS-1:0] train_read;
  logic train_mapped;
  logic [APB_DATA_BITS-1:0] pwr_read;
  logic pwr_mapped;

  chw_csr_train #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_train (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_index  (global_word),
      .write_index (write_index_q),
      .write_en    (global_write),
      .write_word  (write_word),
      .read_word   (train_read),
      .word_mapped (train_mapped),
      .train_status(train_csr_status),
      .train_cfg   (csr_train),
      .wdqs_req    (csr_train_wdqs_req),
      .deskew_req  (csr_train_deskew_req)
  );

  chw_csr_pwr #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_pwr (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_index  (global_word),
      .write_index (write_index_q),
      .write_en    (global_write),
      .write_word  (write_word),
      .write_strobe(write_strobe_q),
      .read_word   (pwr_read),
      .word_mapped (pwr_mapped),
      .pwr_status  (pwr_csr_status),
      .pwr_cfg     (csr_pwr),
      .sr_enter    (csr_pwr_sr_enter),
      .sr_exit     (csr_pwr_sr_exit)
  );

  // ---------------------------------------------------------------------------
  // Error logs

  logic [EVENT_CLASSES-1:0][EVENT_SOURCES-1:0] event_valid;
  logic [EVENT_CLASSES-1:0][EVENT_SOURCES-1:0] event_double;
  logic [EVENT_CLASSES-1:0][EVENT_SOURCES-1:0][SOURCE_BITS-1:0] event_source;
  logic [EVENT_CLASSES-1:0][EVENT_SOURCES-1:0][DETAIL_BITS-1:0] event_detail;
  logic [EVENT_CLASSES-1:0][COUNT_BITS-1:0] log_count;
  logic [EVENT_CLASSES-1:0][SOURCE_BITS-1:0] log_source;
  logic [EVENT_CLASSES-1:0][DETAIL_BITS-1:0] log_detail;
  logic [EVENT_CLASSES-1:0] log_event;
  logic [EVENT_CLASSES-1:0][COUNT_BYTES-1:0] count_clear;

  always_comb begin
    event_valid  = '0;
    event_double = '0;
    event_detail = '0;
    for (int event_class = 0; event_class < EVENT_CLASSES; event_class++) begin
      for (int source = 0; source < EVENT_SOURCES; source++) begin
        event_source[event_class][source] = SOURCE_BITS'(source);
      end
    end

    // Bit 1 of a read count is a second burst in the cycle
    for (int port = 0; port < NUM_PORTS; port++) begin
      {event_double[EVT_ECC_CORR][port], event_valid[EVT_ECC_CORR][port]} =
          rdp_csr_events[port].ecc_corrected;
      {event_double[EVT_ECC_UNCORR][port], event_valid[EVT_ECC_UNCORR][port]} =
          rdp_csr_events[port].ecc_uncorrectable;
      {event_double[EVT_RMW_UNCORR][port], event_valid[EVT_RMW_UNCORR][port]} =
          rdp_csr_events[port].rmw_uncorrectable;
      {event_double[EVT_DPAR][port], event_valid[EVT_DPAR][port]} = rdp_csr_events[port].dpar_error;
      {event_double[EVT_DBI][port], event_valid[EVT_DBI][port]} = rdp_csr_events[port].dbi_error;
      {event_double[EVT_SEV][port], event_valid[EVT_SEV][port]} = rdp_csr_events[port].sev_reported;
      event_detail[EVT_ECC_CORR][port] = DETAIL_BITS'(rdp_csr_events[port].line);
      event_detail[EVT_ECC_UNCORR][port] = DETAIL_BITS'(rdp_csr_events[port].line);
      event_detail[EVT_RMW_UNCORR][port] = DETAIL_BITS'(rdp_csr_events[port].line);
      event_detail[EVT_DPAR][port] = DETAIL_BITS'(rdp_csr_events[port].line);
      event_detail[EVT_DBI][port] = DETAIL_BITS'(rdp_csr_events[port].line);
      event_detail[EVT_SEV][port] = DETAIL_BITS'({
        rdp_csr_events[port].sev_code, rdp_csr_events[port].line
      });
      event_valid[EVT_DECERR][port] = axi_csr_decerr[port];
    end

    // Training failures of both PCs of a channel are counted, and LAST names
    // the channel with the PC in the detail
    for (int port = 0; port < NUM_PORTS; port++) begin
      event_valid[EVT_TRAIN_FAIL][port] = train_csr_result[port].fail;
      event_source[EVT_TRAIN_FAIL][port] = SOURCE_BITS'(port / 2);
      event_detail[EVT_TRAIN_FAIL][port] = DETAIL_BITS'({
        train_csr_result[port].fail_groups, 5'd0, train_csr_result[port].fail_kind, 1'(port % 2)
      });
    end

    // DERR is the expected result of the WDQS-to-CK sweep
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      event_valid[EVT_AERR][channel] = |phy_aerr[channel];
      event_detail[EVT_AERR][channel] = DETAIL_BITS'(phy_aerr[channel]);
      event_valid[EVT_REFRESH_ALARM][channel] = |refresh_csr_debt_alarm[channel];
      event_detail[EVT_REFRESH_ALARM][channel] = DETAIL_BITS'(refresh_csr_debt_alarm[channel]);
      for (int pc = 0; pc < 2; pc++) begin
        event_valid[EVT_DERR][2*channel+pc] = (|phy_derr[channel][pc]) &&
            !train_csr_status[channel].wdqs_busy;
        event_detail[EVT_DERR][2*channel+pc] = DETAIL_BITS'(phy_derr[channel][pc]);
      end
    end

    event_valid[EVT_ILLEGAL_CFG][0] = arfm_illegal_q;
    event_detail[EVT_ILLEGAL_CFG][0] = ILLEGAL_ARFM_LEVEL;
    event_valid[EVT_ILLEGAL_CFG][1] = map_illegal_valid;
    event_source[EVT_ILLEGAL_CFG][1] = '0;
    event_source[EVT_ILLEGAL_CFG][1][MAP_PORT_BITS-1:0] = map_illegal_port;
    event_detail[EVT_ILLEGAL_CFG][1] = ILLEGAL_MAP;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      event_valid[EVT_ILLEGAL_CFG][LATENCY_SLOT+channel]  = latency_refused_q[channel];
      event_source[EVT_ILLEGAL_CFG][LATENCY_SLOT+channel] = SOURCE_BITS'(channel);
      event_detail[EVT_ILLEGAL_CFG][LATENCY_SLOT+channel] = ILLEGAL_LATENCY;
    end
  end

  always_comb begin
    for (int event_class = 0; event_class < EVENT_CLASSES; event_class++) begin
      count_clear[event_class] = (global_write &&
          (write_index_q == WORD_ERR_FIRST + WORD_BITS'(2 * event_class))) ?
          write_strobe_q[COUNT_BYTES-1:0] : '0;
    end
  end

  for (genvar event_class = 0; event_class < EVENT_CLASSES; event_class++) begin : g_log
    chw_csr_errlog #(
        .SOURCES(EVENT_SOURCES)
    ) u_errlog (
        .clk         (clk),
        .rst_n       (rst_n),
        .event_valid (event_valid[event_class]),
        .event_double(event_double[event_class]),
        .event_source(event_source[event_class]),
        .event_detail(event_detail[event_class]),
        .count_clear (count_clear[event_class]),
        .log_count   (log_count[event_class]),
        .log_source  (log_source[event_class]),
        .log_detail  (log_detail[event_class]),
        .log_event   (log_event[event_class])
    );
  end

  // Sticky status and interrupt
  // An event in the same cycle as a write-one-to-clear keeps its bit set.
  logic [EVENT_CLASSES-1:0] irq_status_q;
  logic [EVENT_CLASSES-1:0] irq_status_next;
  logic [EVENT_CLASSES-1:0] irq_enable_next;
  logic irq_q;
  logic irq_status_clear;

  assign irq_status_clear = global_write && (write_index_q == WORD_IRQ_STATUS);
  assign irq_status_next = (irq_status_q & ~(irq_status_clear ? write_ones : '0)) | log_event;
  assign irq_enable_next = (global_write && (write_index_q == WORD_IRQ_ENABLE)) ?
      write_word[EVENT_CLASSES-1:0] : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_q <= |(irq_status_next & irq_enable_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Global read

  always_comb begin
    global_read   = '0;
    global_mapped = 1'b1;
    if ((global_word >= WORD_ERR_FIRST) && (global_word <= WORD_ERR_LAST)) begin
      for (int event_class = 0; event_class < EVENT_CLASSES; event_class++) begin
        if (global_word == WORD_ERR_FIRST + WORD_BITS'(2 * event_class)) begin
          global_read = 32'(log_count[event_class]);
        end
        if (global_word == WORD_ERR_FIRST + WORD_BITS'(2 * event_class + 1)) begin
          global_read = {1'b0, log_source[event_class], log_detail[event_class]};
        end
      end
    end else begin
      case (global_word)
        WORD_ID: global_read = ID_VALUE;
        WORD_BUILD: global_read = BUILD_VALUE;
        WORD_CTRL: global_read = {27'd0, ecc_enable_q, 2'd0, fill_enable_q, init_req_q};
        WORD_STATUS: begin
          global_read[0] = recfg_csr_init_done;
          global_read[1] = recfg_csr_fill_done;
          global_read[2] = recfg_csr_arfm_busy;
          global_read[8+:NUM_CHANNELS] = recfg_csr_update_busy;
        end
        WORD_UPDATE: global_read = '0;
        WORD_ARFM: global_read = {30'd0, arfm_level_q};
        WORD_IRQ_STATUS: global_read = 32'(irq_status_q);
        WORD_IRQ_ENABLE: global_read = 32'(irq_enable_q);
        WORD_MAP_STATUS: global_read = 32'(map_invalid);
        WORD_SCHED0: begin
          global_read = {15'd0, sched_q.bg_aware, sched_q.idle_close, sched_q.age_cap};
        end
        WORD_SCHED1: begin
          global_read[QIDX_BITS:0] = sched_q.wr_high_wm;
          global_read[16+:QIDX_BITS+1] = sched_q.wr_low_wm;
        end
        WORD_REFRESH: begin
          global_read[0] = refresh_q.per_bank;
          global_read[7:4] = refresh_q.urgent_level;
          global_read[8] = refresh_q.dev_rfm;
          global_read[9] = refresh_q.dev_arfm;
          global_read[19:16] = refresh_q.raa_enable;
        end
        WORD_RAASRF: global_read = 32'(refresh_q.raasrf);
        WORD_RAA_LEVEL0, WORD_RAA_LEVEL1, WORD_RAA_LEVEL2, WORD_RAA_LEVEL3: begin
          global_read = {
            8'd0,
            refresh_q.level[global_word[1:0]].dec,
            refresh_q.level[global_word[1:0]].mmt,
            refresh_q.level[global_word[1:0]].imt
          };
        end
        WORD_T_RL: global_read = 32'(timing_q.rl);
        WORD_T_WL: global_read = 32'(timing_q.wl);
        WORD_T_RAS: global_read = 32'(timing_q.ras_h);
        WORD_T_RP: global_read = 32'(timing_q.rp_h);
        WORD_T_RTP: global_read = 32'(timing_q.rtp_h);
        WORD_T_WR: global_read = 32'(timing_q.wr_h);
        WORD_T_RC: global_read = 32'(timing_q.rc);
        WORD_T_RCDRD: global_read = 32'(timing_q.rcdrd);
        WORD_T_RCDWR: global_read = 32'(timing_q.rcdwr);
        WORD_T_RRD: global_read = 32'(timing_q.rrd);
        WORD_T_FAW: global_read = 32'(timing_q.faw);
        WORD_T_CCDS: global_read = 32'(timing_q.ccds);
        WORD_T_CCDL: global_read = 32'(timing_q.ccdl);
        WORD_T_CCDR: global_read = 32'(timing_q.ccdr);
        WORD_T_WTRS: global_read = 32'(timing_q.wtrs);
        WORD_T_WTRL: global_read = 32'(timing_q.wtrl);
        WORD_T_RTW: global_read = 32'(timing_q.rtw);
        WORD_T_RREFD: global_read = 32'(timing_q.rrefd);
        WORD_T_RFCAB: global_read = 32'(timing_q.rfcab);
        WORD_T_RFCPB: global_read = 32'(timing_q.rfcpb);
        WORD_T_MRD: global_read = 32'(timing_q.mrd);
        WORD_T_MOD: global_read = 32'(timing_q.mod);
        WORD_T_RDMRS: global_read = 32'(timing_q.rdmrs);
        WORD_T_XP: global_read = 32'(timing_q.xp);
        WORD_T_XS: global_read = 32'(timing_q.xs);
        WORD_T_REFI: global_read = 32'(timing_q.refi);
        WORD_T_AP_RTP: global_read = 32'(timing_q.ap_rtp);
        WORD_T_AP_WR: global_read = 32'(timing_q.ap_wr);
        WORD_T_AP_RAS: global_read = 32'(timing_q.ap_ras);
        WORD_T_BG_SEL: global_read = 32'(timing_q.bg_sel);
        WORD_T_POWER_UP: global_read = 32'(timing_q.power_up);
        default: begin
          if (pwr_mapped) global_read = pwr_read;
          else if (train_mapped) global_read = train_read;
          else global_mapped = 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs

  assign csr_shadow_timing = timing_q;
  assign csr_ecc_enable = ecc_enable_q;
  assign csr_init_req = init_req_q;
  assign csr_fill_enable = fill_enable_q;
  assign csr_update_req = update_req_q;
  assign csr_arfm_req = arfm_req_q;
  assign csr_arfm_level = arfm_level_out_q;
  assign csr_sched = sched_q;
  assign csr_refresh = refresh_q;
  assign irq = irq_q;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel_out
    assign csr_mr_shadow[channel] = mr_q[channel];
    assign csr_delay[channel][0]  = port_delay[2*channel];
    assign csr_delay[channel][1]  = port_delay[2*channel+1];
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_out
    assign csr_map[port] = port_map[port];
  end

endmodule
