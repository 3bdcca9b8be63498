// Register block testbench, driven from the table that the C header produces
module tb_csr
  import chw_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int SID_BITS = 2,
    parameter int QUEUE_DEPTH = 64
);

  localparam int NUM_PORTS = 2 * NUM_CHANNELS;
  localparam int CLASSES = 12;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SAT_MAX = 16'hFFFF;

  // Event classes as the register document numbers them
  localparam int C_ECC_CORR = 0;
  localparam int C_ECC_UNCORR = 1;
  localparam int C_RMW_UNCORR = 2;
  localparam int C_DPAR = 3;
  localparam int C_DBI = 4;
  localparam int C_SEV = 5;
  localparam int C_AERR = 6;
  localparam int C_DERR = 7;
  localparam int C_TRAIN_FAIL = 8;
  localparam int C_ILLEGAL = 9;
  localparam int C_DECERR = 10;
  localparam int C_ALARM = 11;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_BITS-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  timing_t csr_shadow_timing;
  logic [15:0][7:0] csr_mr_shadow[NUM_CHANNELS];
  logic csr_ecc_enable;
  logic csr_init_req;
  logic csr_fill_enable;
  logic [NUM_CHANNELS-1:0] csr_update_req;
  logic csr_arfm_req;
  logic [1:0] csr_arfm_level;
  logic recfg_csr_init_done;
  logic recfg_csr_fill_done;
  logic [NUM_CHANNELS-1:0] recfg_csr_update_busy;
  logic recfg_csr_arfm_busy;
  map_cfg_t csr_map[NUM_PORTS];
  sched_cfg_t csr_sched;
  refresh_cfg_t csr_refresh;
  phy_delay_t csr_delay[NUM_CHANNELS][2];
  train_cfg_t csr_train;
  logic [NUM_CHANNELS-1:0] csr_train_wdqs_req;
  logic [NUM_PORTS-1:0] csr_train_deskew_req;
  train_status_t train_csr_status[NUM_CHANNELS];
  train_result_t train_csr_result[NUM_PORTS];
  pwr_cfg_t csr_pwr;
  logic [NUM_CHANNELS-1:0] csr_pwr_sr_enter;
  logic [NUM_CHANNELS-1:0] csr_pwr_sr_exit;
  pwr_status_t pwr_csr_status[NUM_CHANNELS];
  rd_events_t rdp_csr_events[NUM_PORTS];
  logic axi_csr_decerr[NUM_PORTS];
  logic [2:0] phy_aerr[NUM_CHANNELS];
  logic [2:0] phy_derr[NUM_CHANNELS][2];
  logic [1:0] refresh_csr_debt_alarm[NUM_CHANNELS];
  logic irq;

  chw_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SID_BITS    (SID_BITS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .csr_shadow_timing     (csr_shadow_timing),
      .csr_mr_shadow         (csr_mr_shadow),
      .csr_ecc_enable        (csr_ecc_enable),
      .csr_init_req          (csr_init_req),
      .csr_fill_enable       (csr_fill_enable),
      .csr_update_req        (csr_update_req),
      .csr_arfm_req          (csr_arfm_req),
      .csr_arfm_level        (csr_arfm_level),
      .recfg_csr_init_done   (recfg_csr_init_done),
      .recfg_csr_fill_done   (recfg_csr_fill_done),
      .recfg_csr_update_busy (recfg_csr_update_busy),
      .recfg_csr_arfm_busy   (recfg_csr_arfm_busy),
      .csr_map               (csr_map),
      .csr_sched             (csr_sched),
      .csr_refresh           (csr_refresh),
      .csr_delay             (csr_delay),
      .csr_train             (csr_train),
      .csr_train_wdqs_req    (csr_train_wdqs_req),
      .csr_train_deskew_req  (csr_train_deskew_req),
      .train_csr_status      (train_csr_status),
      .train_csr_result      (train_csr_result),
      .csr_pwr               (csr_pwr),
      .csr_pwr_sr_enter      (csr_pwr_sr_enter),
      .csr_pwr_sr_exit       (csr_pwr_sr_exit),
      .pwr_csr_status        (pwr_csr_status),
      .rdp_csr_events        (rdp_csr_events),
      .axi_csr_decerr        (axi_csr_decerr),
      .phy_aerr              (phy_aerr),
      .phy_derr              (phy_derr),
      .refresh_csr_debt_alarm(refresh_csr_debt_alarm),
      .irq                   (irq)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle_count;
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle_count);
  end

  // ---------------------------------------------------------------------------
  // Register table from the C header

  string reg_name[$];
  int unsigned reg_offset[$];
  logic [31:0] reg_reset[$];
  logic [31:0] reg_writable[$];
  logic [31:0] reg_side[$];
  bit reg_volatile[$];
  int unsigned absent_offset[$];
  int reg_index[string];
  logic [31:0] mirror[$];

  int errors;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  task automatic load_table();
    string path;
    int fd;
    string kind;
    string name;
    int unsigned offset;
    logic [31:0] reset_value;
    logic [31:0] writable;
    logic [31:0] side;
    int is_volatile;
    int fields;
    if (!$value$plusargs("table=%s", path)) $fatal(1, "no +table= given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s", kind);
      if (fields != 1) break;
      if (kind == "R") begin
        fields = $fscanf(fd, "%s %h %h %h %h %d\n", name, offset, reset_value, writable, side,
                         is_volatile);
        if (fields != 6) $fatal(1, "bad register line for %s", name);
        reg_index[name] = reg_name.size();
        reg_name.push_back(name);
        reg_offset.push_back(offset);
        reg_reset.push_back(reset_value);
        reg_writable.push_back(writable);
        reg_side.push_back(side);
        reg_volatile.push_back(is_volatile != 0);
        mirror.push_back(reset_value);
      end else if (kind == "X") begin
        fields = $fscanf(fd, "%h\n", offset);
        if (fields != 1) $fatal(1, "bad absent line");
        absent_offset.push_back(offset);
      end else begin
        $fatal(1, "unknown table line kind %s", kind);
      end
    end
    $fclose(fd);
    if (reg_name.size() < 100) $fatal(1, "register table too short: %0d", reg_name.size());
    $display("table %s: %0d registers, %0d absent offsets", path, reg_name.size(),
             absent_offset.size());
  endtask

  function automatic int find(input string name);
    if (!reg_index.exists(name)) $fatal(1, "register %s not in the table", name);
    return reg_index[name];
  endfunction

  function automatic int unsigned offset_of(input string name);
    return reg_offset[find(name)];
  endfunction

  function automatic logic [31:0] reset_of(input string name);
    return reg_reset[find(name)];
  endfunction

  // ---------------------------------------------------------------------------
  // APB master

  task automatic apb_access(input bit write, input int unsigned address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_BITS'(address);
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input int unsigned address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused_data;
    bit error;
    apb_access(1'b1, address, data, strobe, unused_data, error);
    check(error == expect_error, $sformatf(
          "write 0x%04x: PSLVERR %0d, expected %0d", address, error, expect_error));
  endtask

  task automatic apb_read(input int unsigned address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb_access(1'b0, address, 32'h0, 4'h0, data, error);
    check(error == expect_error, $sformatf(
          "read 0x%04x: PSLVERR %0d, expected %0d", address, error, expect_error));
  endtask

  task automatic expect_read(input int unsigned address, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    apb_read(address, data);
    check(data === expected, $sformatf(
          "%s (0x%04x): read 0x%08x, expected 0x%08x", what, address, data, expected));
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    check(!pready, "PREADY high during reset");
    rst_n = 1'b1;
    for (int index = 0; index < reg_name.size(); index++) mirror[index] = reg_reset[index];
    // Let the map check visit every port once
    repeat (2 * NUM_PORTS + 4) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Event drivers and reference log

  int unsigned model_count[CLASSES];
  logic [31:0] model_last[CLASSES];
  logic [CLASSES-1:0] model_status;
  logic [CLASSES-1:0] model_enable;

  function automatic void model_clear();
    for (int c = 0; c < CLASSES; c++) begin
      model_count[c] = 0;
      model_last[c]  = '0;
    end
    model_status = '0;
    model_enable = '0;
  endfunction

  // One cycle of events: valid and LAST word per class and source
  function automatic void model_cycle(input bit valid[CLASSES][NUM_PORTS],
                                      input logic [31:0] last[CLASSES][NUM_PORTS]);
    for (int c = 0; c < CLASSES; c++) begin
      int hits = 0;
      for (int source = NUM_PORTS - 1; source >= 0; source--) begin
        if (valid[c][source]) begin
          hits++;
          model_last[c] = last[c][source];
        end
      end
      if (hits > 0) begin
        model_count[c]  = (model_count[c] + hits > SAT_MAX) ? SAT_MAX : model_count[c] + hits;
        model_status[c] = 1'b1;
      end
    end
  endfunction

  task automatic clear_event_inputs();
    for (int port = 0; port < NUM_PORTS; port++) begin
      rdp_csr_events[port] = '0;
      axi_csr_decerr[port] = 1'b0;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      phy_aerr[channel] = '0;
      phy_derr[channel][0] = '0;
      phy_derr[channel][1] = '0;
      refresh_csr_debt_alarm[channel] = '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) train_csr_result[port] = '0;
  endtask

  task automatic set_wdqs_busy(input logic [NUM_CHANNELS-1:0] busy);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      train_csr_status[channel].wdqs_busy = busy[channel];
    end
  endtask

  // LAST word of a training failure, from the register document's layout
  function automatic logic [31:0] train_fail_last(input int port, input logic [1:0] kind,
                                                  input logic [5:0] groups);
    return (32'(port / 2) << 28) | (32'(groups) << 8) | (32'(kind) << 1) | 32'(port % 2);
  endfunction

  // Drives one cycle of random events with the given density in percent
  task automatic drive_random_events(input int percent, input bit wdqs_busy_random);
    bit valid[CLASSES][NUM_PORTS];
    logic [31:0] last[CLASSES][NUM_PORTS];
    @(negedge clk);
    clear_event_inputs();
    for (int c = 0; c < CLASSES; c++) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        valid[c][source] = 1'b0;
        last[c][source]  = '0;
      end
    end
    set_wdqs_busy(wdqs_busy_random ? NUM_CHANNELS'($urandom) : '0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      rd_events_t ev;
      ev = '0;
      ev.line = dram_line_t'($urandom);
      ev.sev_code = 2'($urandom);
      ev.ecc_corrected = ($urandom_range(99) < percent);
      ev.ecc_uncorrectable = ($urandom_range(99) < percent);
      ev.rmw_uncorrectable = ($urandom_range(99) < percent);
      ev.dpar_error = ($urandom_range(99) < percent);
      ev.dbi_error = ($urandom_range(99) < percent);
      ev.sev_reported = ($urandom_range(99) < percent);
      rdp_csr_events[port] = ev;
      axi_csr_decerr[port] = ($urandom_range(99) < percent);
      valid[C_ECC_CORR][port] = ev.ecc_corrected;
      valid[C_ECC_UNCORR][port] = ev.ecc_uncorrectable;
      valid[C_RMW_UNCORR][port] = ev.rmw_uncorrectable;
      valid[C_DPAR][port] = ev.dpar_error;
      valid[C_DBI][port] = ev.dbi_error;
      valid[C_SEV][port] = ev.sev_reported;
      valid[C_DECERR][port] = axi_csr_decerr[port];
      for (int c = C_ECC_CORR; c <= C_DBI; c++)
      last[c][port] = {1'b0, 3'(port), 3'd0, 25'(ev.line)};
      last[C_SEV][port] = {1'b0, 3'(port), 1'b0, ev.sev_code, 25'(ev.line)};
      last[C_DECERR][port] = {1'b0, 3'(port), 28'd0};
      if ($urandom_range(99) < percent) begin
        train_csr_result[port].fail = 1'b1;
        train_csr_result[port].fail_kind = train_kind_e'($urandom_range(3, 1));
        train_csr_result[port].fail_groups = 6'($urandom);
      end
      valid[C_TRAIN_FAIL][port] = train_csr_result[port].fail;
      last[C_TRAIN_FAIL][port] = train_fail_last(port, train_csr_result[port].fail_kind,
                                                 train_csr_result[port].fail_groups);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if ($urandom_range(99) < percent) phy_aerr[channel] = 3'($urandom_range(7, 1));
      if ($urandom_range(99) < percent) refresh_csr_debt_alarm[channel] = 2'($urandom_range(3, 1));
      valid[C_AERR][channel]  = (phy_aerr[channel] != 0);
      last[C_AERR][channel]   = {1'b0, 3'(channel), 25'd0, phy_aerr[channel]};
      valid[C_ALARM][channel] = (refresh_csr_debt_alarm[channel] != 0);
      last[C_ALARM][channel]  = {1'b0, 3'(channel), 26'd0, refresh_csr_debt_alarm[channel]};
      for (int pc = 0; pc < 2; pc++) begin
        if ($urandom_range(99) < percent) phy_derr[channel][pc] = 3'($urandom_range(7, 1));
        valid[C_DERR][2*channel+pc] = (phy_derr[channel][pc] != 0) &&
            !train_csr_status[channel].wdqs_busy;
        last[C_DERR][2*channel+pc] = {1'b0, 3'(2 * channel + pc), 25'd0, phy_derr[channel][pc]};
      end
    end
    model_cycle(valid, last);
  endtask

  task automatic settle_events();
    @(negedge clk);
    clear_event_inputs();
    set_wdqs_busy('0);
    repeat (4) @(negedge clk);
  endtask

  task automatic check_logs(input string what);
    logic [31:0] data;
    for (int c = 0; c < CLASSES; c++) begin
      apb_read(offset_of($sformatf("ERR_COUNT%0d", c)), data);
      check(data == model_count[c], $sformatf(
            "%s: class %0d count %0d, expected %0d", what, c, data, model_count[c]));
      apb_read(offset_of($sformatf("ERR_LAST%0d", c)), data);
      check(data == model_last[c], $sformatf(
            "%s: class %0d last 0x%08x, expected 0x%08x", what, c, data, model_last[c]));
    end
    apb_read(offset_of("IRQ_STATUS"), data);
    check(data == 32'(model_status), $sformatf(
          "%s: IRQ_STATUS 0x%03x, expected 0x%03x", what, data, model_status));
    check(irq == |(model_status & model_enable), $sformatf(
          "%s: irq %0d, expected %0d", what, irq, |(model_status & model_enable)));
  endtask

  // ---------------------------------------------------------------------------
  // Request pulse monitor

  int unsigned update_pulses[NUM_CHANNELS];
  int unsigned arfm_pulses;
  logic [1:0] arfm_pulse_level;
  int unsigned wdqs_pulses[NUM_CHANNELS];
  int unsigned deskew_pulses[NUM_PORTS];
  int unsigned sr_enter_pulses[NUM_CHANNELS];
  int unsigned sr_exit_pulses[NUM_CHANNELS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (csr_update_req[channel]) update_pulses[channel]++;
        if (csr_train_wdqs_req[channel]) wdqs_pulses[channel]++;
        if (csr_pwr_sr_enter[channel]) sr_enter_pulses[channel]++;
        if (csr_pwr_sr_exit[channel]) sr_exit_pulses[channel]++;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (csr_train_deskew_req[port]) deskew_pulses[port]++;
      end
      if (csr_arfm_req) begin
        arfm_pulses++;
        arfm_pulse_level = csr_arfm_level;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_reset_values(input string when);
    for (int index = 0; index < reg_name.size(); index++) begin
      expect_read(reg_offset[index], reg_reset[index], {when, " reset value of ", reg_name[index]});
    end
  endtask

  // Outputs against the header's reset values and field layout
  task automatic test_outputs_follow(input string when);
    logic [31:0] value;
    check(csr_shadow_timing.rl == mirror[find("T_RL")][7:0], {when, ": timing rl"});
    check(csr_shadow_timing.wl == mirror[find("T_WL")][7:0], {when, ": timing wl"});
    check(csr_shadow_timing.ras_h == mirror[find("T_RAS")][8:0], {when, ": timing ras"});
    check(csr_shadow_timing.rp_h == mirror[find("T_RP")][8:0], {when, ": timing rp"});
    check(csr_shadow_timing.rtp_h == mirror[find("T_RTP")][8:0], {when, ": timing rtp"});
    check(csr_shadow_timing.wr_h == mirror[find("T_WR")][8:0], {when, ": timing wr"});
    check(csr_shadow_timing.rc == mirror[find("T_RC")][7:0], {when, ": timing rc"});
    check(csr_shadow_timing.rcdrd == mirror[find("T_RCDRD")][7:0], {when, ": timing rcdrd"});
    check(csr_shadow_timing.rcdwr == mirror[find("T_RCDWR")][7:0], {when, ": timing rcdwr"});
    check(csr_shadow_timing.rrd == mirror[find("T_RRD")][7:0], {when, ": timing rrd"});
    check(csr_shadow_timing.faw == mirror[find("T_FAW")][7:0], {when, ": timing faw"});
    check(csr_shadow_timing.ccds == mirror[find("T_CCDS")][7:0], {when, ": timing ccds"});
    check(csr_shadow_timing.ccdl == mirror[find("T_CCDL")][7:0], {when, ": timing ccdl"});
    check(csr_shadow_timing.ccdr == mirror[find("T_CCDR")][7:0], {when, ": timing ccdr"});
    check(csr_shadow_timing.wtrs == mirror[find("T_WTRS")][7:0], {when, ": timing wtrs"});
    check(csr_shadow_timing.wtrl == mirror[find("T_WTRL")][7:0], {when, ": timing wtrl"});
    check(csr_shadow_timing.rtw == mirror[find("T_RTW")][7:0], {when, ": timing rtw"});
    check(csr_shadow_timing.rrefd == mirror[find("T_RREFD")][7:0], {when, ": timing rrefd"});
    check(csr_shadow_timing.rfcab == mirror[find("T_RFCAB")][11:0], {when, ": timing rfcab"});
    check(csr_shadow_timing.rfcpb == mirror[find("T_RFCPB")][11:0], {when, ": timing rfcpb"});
    check(csr_shadow_timing.mrd == mirror[find("T_MRD")][7:0], {when, ": timing mrd"});
    check(csr_shadow_timing.mod == mirror[find("T_MOD")][7:0], {when, ": timing mod"});
    check(csr_shadow_timing.rdmrs == mirror[find("T_RDMRS")][7:0], {when, ": timing rdmrs"});
    check(csr_shadow_timing.xp == mirror[find("T_XP")][7:0], {when, ": timing xp"});
    check(csr_shadow_timing.xs == mirror[find("T_XS")][11:0], {when, ": timing xs"});
    check(csr_shadow_timing.refi == mirror[find("T_REFI")][13:0], {when, ": timing refi"});
    check(csr_shadow_timing.ap_rtp == mirror[find("T_AP_RTP")][7:0], {when, ": timing ap_rtp"});
    check(csr_shadow_timing.ap_wr == mirror[find("T_AP_WR")][7:0], {when, ": timing ap_wr"});
    check(csr_shadow_timing.ap_ras == mirror[find("T_AP_RAS")][7:0], {when, ": timing ap_ras"});
    value = mirror[find("T_BG_SEL")];
    check(csr_shadow_timing.bg_sel[0] == value[1:0] && csr_shadow_timing.bg_sel[1] == value[3:2], {
          when, ": timing bg_sel"});
    check(csr_shadow_timing.power_up == mirror[find("T_POWER_UP")][19:0], {when, ": timing power_up"
          });

    value = mirror[find("CTRL")];
    check(csr_ecc_enable == value[4] && csr_fill_enable == value[1], {when, ": ctrl outputs"});
    value = mirror[find("ARFM")];
    check(csr_arfm_level == (mirror[find("REFRESH")][9] ? value[1:0] : 2'b00), {when, ": ARFM level"
          });

    value = mirror[find("SCHED0")];
    check(
        csr_sched.age_cap == value[7:0] && csr_sched.idle_close == value[15:8] &&
          csr_sched.bg_aware == value[16],
        {when, ": scheduler 0"});
    value = mirror[find("SCHED1")];
    check(csr_sched.wr_high_wm == value[6:0] && csr_sched.wr_low_wm == value[22:16], {
          when, ": scheduler 1"});
    value = mirror[find("REFRESH")];
    check(
        csr_refresh.per_bank == value[0] && csr_refresh.urgent_level == value[7:4] &&
          csr_refresh.dev_rfm == value[8] && csr_refresh.dev_arfm == value[9] &&
          csr_refresh.raa_enable == value[19:16],
        {when, ": refresh"});
    check(csr_refresh.raasrf == mirror[find("RAASRF")][11:0], {when, ": tRAASRF"});
    for (int level = 0; level < 4; level++) begin
      value = mirror[find($sformatf("RAA_LEVEL%0d", level))];
      check(
          csr_refresh.level[level].imt == value[7:0] &&
            csr_refresh.level[level].mmt == value[15:8] &&
            csr_refresh.level[level].dec == value[23:16],
          $sformatf("%s: RAA level %0d", when, level));
    end
    value = mirror[find("PWR_IDLE")];
    check(csr_pwr.pd_idle == value[15:0] && csr_pwr.sr_idle == value[31:16], {when, ": power idle"
          });
    value = mirror[find("PWR_MIN")];
    check(csr_pwr.pd_min == value[7:0] && csr_pwr.sr_min == value[31:16], {
          when, ": power minimum stays"});
    check(32'(csr_train.interval) == mirror[find("DESKEW_INTERVAL"
          )] && 32'(csr_train.length) == mirror[find("DESKEW_LENGTH"
          )] && 32'(csr_train.gap) == mirror[find("DESKEW_GAP")], {when, ": deskew windows"});
    value = mirror[find("TRAIN_CTRL")];
    check(csr_train.wdqs_at_init == value[16] && csr_train.deskew_at_init == value[17], {
          when, ": training at initialization"});
    value = mirror[find("WDQS_SWEEP")];
    check(
        csr_train.wdqs_low == value[7:0] && csr_train.wdqs_high == value[15:8] &&
          csr_train.wdqs_step == value[23:16],
        {when, ": WDQS sweep"});
    value = mirror[find("WDQS_FILTER")];
    check(csr_train.settle == value[7:0] && csr_train.samples == value[15:8], {when, ": WDQS filter"
          });
    value = mirror[find("DESKEW_SWEEP")];
    check(
        csr_train.deskew_low == value[7:0] && csr_train.deskew_high == value[15:8] &&
          csr_train.deskew_step == value[23:16] && csr_train.coarse_step == value[31:24],
        {when, ": deskew sweep"});

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int n = 0; n < 16; n++) begin
        check(32'(csr_mr_shadow[channel][n]) == mirror[find($sformatf("MR%0d_%0d", channel, n))],
              $sformatf("%s: MR%0d of channel %0d", when, n, channel));
      end
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      phy_delay_t delay;
      delay = csr_delay[port/2][port%2];
      for (int bit_index = 0; bit_index < LINE_ADDR_BITS; bit_index++) begin
        value = mirror[find($sformatf("P%0d_MAP_SEL%0d", port, bit_index/4))];
        check(32'(csr_map[port].sel[bit_index]) == ((value >> (8 * (bit_index % 4))) & 32'h1F),
              $sformatf("%s: port %0d select of DRAM bit %0d", when, port, bit_index));
      end
      for (int bank_bit = 0; bank_bit < BANK_BITS; bank_bit++) begin
        check(32'(csr_map[port].xor_mask[bank_bit]) == mirror[find(
              $sformatf("P%0d_MAP_XOR%0d", port, bank_bit))], $sformatf(
              "%s: port %0d XOR mask %0d", when, port, bank_bit));
      end
      check(32'(csr_map[port].capacity_lines) == mirror[find($sformatf("P%0d_MAP_CAPACITY", port))],
            $sformatf("%s: port %0d capacity", when, port));
      value = mirror[find($sformatf("P%0d_MAP_TRAIN", port))];
      check(csr_map[port].train_row == value[14:0] && csr_map[port].train_row_en == value[31],
            $sformatf("%s: port %0d training row", when, port));
      value = mirror[find($sformatf("P%0d_PHY_WDQS", port))];
      check(delay.wdqs_code == value[7:0] && delay.wdqs_run == value[10:8], $sformatf(
            "%s: port %0d WDQS", when, port));
      for (int group = 0; group < 6; group++) begin
        value = mirror[find($sformatf("P%0d_PHY_RD_CODE%0d", port, group/4))];
        check(delay.rd_code[group] == value[8*(group%4)+:8], $sformatf(
              "%s: port %0d read code %0d", when, port, group));
        value = mirror[find($sformatf("P%0d_PHY_WR_CODE%0d", port, group/4))];
        check(delay.wr_code[group] == value[8*(group%4)+:8], $sformatf(
              "%s: port %0d write code %0d", when, port, group));
      end
    end
  endtask

  // PSLVERR on every offset the header says is absent, with no side effect
  task automatic test_absent();
    logic [31:0] data;
    foreach (absent_offset[index]) begin
      apb_read(absent_offset[index], data, 1'b1);
      check(data == 0, $sformatf("read of absent 0x%04x returned 0x%08x", absent_offset[index], data
            ));
      apb_write(absent_offset[index], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    for (int index = 0; index < reg_name.size(); index++) begin
      if (!reg_volatile[index]) begin
        expect_read(reg_offset[index], mirror[index], {"after absent writes, ", reg_name[index]});
      end
    end
    check(!csr_init_req && update_pulses.sum() == 0 && arfm_pulses == 0,
          "request raised by a PSLVERR write");
    check(
        wdqs_pulses.sum() == 0 && deskew_pulses.sum() == 0 && sr_enter_pulses.sum() == 0 &&
            sr_exit_pulses.sum() == 0,
        "training or power request raised by a PSLVERR write");
  endtask

  // Random data and strobes into every register without side effects
  task automatic test_write_read(input int passes);
    for (int pass = 0; pass < passes; pass++) begin
      int order[$];
      for (int index = 0; index < reg_name.size(); index++) order.push_back(index);
      order.shuffle();
      foreach (order[position]) begin
        int index;
        logic [31:0] data;
        logic [3:0] strobe;
        logic [31:0] byte_mask;
        index = order[position];
        if (reg_volatile[index]) continue;
        data   = $urandom & ~reg_side[index];
        strobe = (pass == 0) ? 4'hF : 4'($urandom);
        for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{strobe[lane]}};
        apb_write(reg_offset[index], data, strobe);
        mirror[index] = (mirror[index] & ~(reg_writable[index] & byte_mask)) |
            (data & reg_writable[index] & byte_mask);
        if ($urandom_range(3) == 0) begin
          expect_read(reg_offset[index], mirror[index], {"read after write of ", reg_name[index]});
        end
      end
      for (int index = 0; index < reg_name.size(); index++) begin
        if (!reg_volatile[index]) begin
          expect_read(reg_offset[index], mirror[index], $sformatf(
                      "pass %0d readback of %s", pass, reg_name[index]));
        end
      end
      test_outputs_follow($sformatf("pass %0d", pass));
    end
  endtask

  task automatic test_requests();
    int unsigned pulses_before[NUM_CHANNELS];
    logic [31:0] channel_mask;
    channel_mask = (32'd1 << NUM_CHANNELS) - 1;

    // Initialization request is write-one-to-set
    apb_write(offset_of("CTRL"), 32'h0000_0010, 4'hF);
    check(!csr_init_req, "INIT_REQ set by a write of 0");
    apb_write(offset_of("CTRL"), 32'h0000_0011, 4'hE);
    check(!csr_init_req, "INIT_REQ set with its byte strobe low");
    apb_write(offset_of("CTRL"), 32'h0000_0011, 4'h1);
    check(csr_init_req, "INIT_REQ not set");
    expect_read(offset_of("CTRL"), 32'h0000_0011, "CTRL after INIT_REQ");
    apb_write(offset_of("CTRL"), 32'h0000_0010, 4'hF);
    check(csr_init_req, "INIT_REQ cleared by a write of 0");

    // Update pulses, one cycle per written bit
    for (int trial = 0; trial < 8; trial++) begin
      logic [31:0] bits;
      bits = $urandom_range(15);
      foreach (pulses_before[channel]) pulses_before[channel] = update_pulses[channel];
      apb_write(offset_of("UPDATE"), bits, 4'h1);
      repeat (3) @(negedge clk);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        check(update_pulses[channel] - pulses_before[channel] == 32'(bits[channel]), $sformatf(
              "update request of channel %0d: %0d pulses for bits 0x%x",
              channel,
              update_pulses[channel] - pulses_before[channel],
              bits
              ));
      end
      expect_read(offset_of("UPDATE"), 32'h0, "UPDATE reads 0");
    end
    foreach (pulses_before[channel]) pulses_before[channel] = update_pulses[channel];
    apb_write(offset_of("UPDATE"), channel_mask, 4'h0);
    repeat (3) @(negedge clk);
    check(update_pulses.sum() == pulses_before.sum(), "update request with PSTRB 0");
  endtask

  task automatic test_arfm();
    int unsigned pulses_before;
    int unsigned illegal_before;
    logic [31:0] data;

    apb_read(offset_of("ERR_COUNT9"), data);
    illegal_before = data;

    // Device without ARFM: only level 0 is legal
    apb_write(offset_of("REFRESH"), reset_of("REFRESH") & ~32'h200);
    for (int level = 0; level < 4; level++) begin
      pulses_before = arfm_pulses;
      apb_write(offset_of("ARFM"), 32'h100 | level);
      repeat (4) @(negedge clk);
      if (level == 0) begin
        check(arfm_pulses == pulses_before + 1 && arfm_pulse_level == 0,
              "legal ARFM level 0 refused");
      end else begin
        check(arfm_pulses == pulses_before, $sformatf(
              "ARFM level %0d sent to a device without ARFM", level));
        illegal_before++;
        model_count[C_ILLEGAL]  = illegal_before;
        model_last[C_ILLEGAL]   = 32'h0000_0001;
        model_status[C_ILLEGAL] = 1'b1;
        expect_read(offset_of("ERR_COUNT9"), illegal_before, "illegal ARFM count");
        expect_read(offset_of("ERR_LAST9"), 32'h0000_0001, "illegal ARFM last");
      end
    end

    // Device with ARFM, with and without RFM: every level is legal
    for (int rfm = 0; rfm < 2; rfm++) begin
      apb_write(offset_of("REFRESH"), reset_of("REFRESH") | 32'h200 | (rfm << 8));
      for (int level = 0; level < 4; level++) begin
        pulses_before = arfm_pulses;
        apb_write(offset_of("ARFM"), 32'h100 | level);
        repeat (4) @(negedge clk);
        check(arfm_pulses == pulses_before + 1 && arfm_pulse_level == 2'(level), $sformatf(
              "ARFM level %0d refused with DEV_RFM %0d", level, rfm));
      end
    end
    expect_read(offset_of("ERR_COUNT9"), illegal_before, "no illegal event for legal levels");

    // Initialization with a level the device does not have
    apb_write(offset_of("REFRESH"), reset_of("REFRESH") & ~32'h200);
    apb_write(offset_of("ARFM"), 32'h3);
    @(negedge clk);
    check(csr_arfm_level == 2'b00, "illegal ARFM level passed on");
    apb_write(offset_of("CTRL"), 32'h11);
    repeat (4) @(negedge clk);
    illegal_before++;
    model_count[C_ILLEGAL]  = illegal_before;
    model_last[C_ILLEGAL]   = 32'h0000_0001;
    model_status[C_ILLEGAL] = 1'b1;
    expect_read(offset_of("ERR_COUNT9"), illegal_before, "illegal ARFM level at INIT_REQ");
    expect_read(offset_of("ERR_LAST9"), 32'h0000_0001, "illegal ARFM level at INIT_REQ, last");
    apb_write(offset_of("REFRESH"), reset_of("REFRESH") | 32'h200);
    @(negedge clk);
    check(csr_arfm_level == 2'b11, "ARFM level not passed on once DEV_ARFM is set");

    // A level write without REQ sends nothing
    pulses_before = arfm_pulses;
    apb_write(offset_of("ARFM"), 32'h2);
    repeat (4) @(negedge clk);
    check(arfm_pulses == pulses_before, "ARFM request without REQ");
    expect_read(offset_of("ARFM"), 32'h2, "ARFM level readback");
  endtask

  // Reference permutation check from the register document
  function automatic bit map_legal(input int port);
    int line_bits;
    bit seen[32];
    line_bits = 23 + SID_BITS;
    for (int bit_index = 0; bit_index < LINE_ADDR_BITS; bit_index++) begin
      int select;
      if (bit_index >= 8 && bit_index < 10 && (bit_index - 8) >= SID_BITS) continue;
      select = (mirror[find($sformatf("P%0d_MAP_SEL%0d", port, bit_index/4))] >>
                (8 * (bit_index % 4))) & 32'h1F;
      if (select >= line_bits || seen[select]) return 1'b0;
      seen[select] = 1'b1;
    end
    return 1'b1;
  endfunction

  task automatic write_select(input int port, input int bit_index, input int select);
    int index;
    logic [31:0] value;
    index = find($sformatf("P%0d_MAP_SEL%0d", port, bit_index / 4));
    value = mirror[index];
    value[8*(bit_index%4)+:8] = 8'(select);
    apb_write(reg_offset[index], value);
    mirror[index] = value & reg_writable[index];
  endtask

  task automatic expect_map_status(input string what);
    logic [31:0] expected;
    expected = '0;
    for (int port = 0; port < NUM_PORTS; port++) expected[port] = !map_legal(port);
    repeat (2 * NUM_PORTS + 4) @(negedge clk);
    expect_read(offset_of("MAP_STATUS"), expected, what);
  endtask

  // Ports are checked in turn, so with several illegal maps LAST may name any of them
  task automatic arm_and_check(input bit use_update, input string what, input int requests = 1);
    logic [31:0] candidates[$];
    logic [31:0] data;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!map_legal(port)) begin
        model_count[C_ILLEGAL] += requests;
        candidates.push_back({1'b0, 3'(port), 28'd2});
        model_status[C_ILLEGAL] = 1'b1;
      end
    end
    if (candidates.size() == 0) candidates.push_back(model_last[C_ILLEGAL]);
    for (int request = 0; request < requests; request++) begin
      if (use_update) apb_write(offset_of("UPDATE"), 32'h1);
      else apb_write(offset_of("CTRL"), 32'h11);
    end
    repeat (8 * NUM_PORTS + 8) @(negedge clk);
    expect_read(offset_of("ERR_COUNT9"), model_count[C_ILLEGAL], {what, ": illegal count"});
    apb_read(offset_of("ERR_LAST9"), data);
    check(data inside {candidates}, $sformatf("%s: illegal last 0x%08x", what, data));
    model_last[C_ILLEGAL] = data;
  endtask

  task automatic test_map_check();
    int line_bits;
    int last_port;
    int top_select[NUM_PORTS];
    logic [31:0] count_before;
    logic [31:0] count_after;
    line_bits = 23 + SID_BITS;
    last_port = NUM_PORTS - 1;

    expect_map_status("default maps are legal");
    arm_and_check(1'b0, "default maps");

    // Duplicate select on the last port: flagged at once, logged at a request
    write_select(last_port, 0, 3);
    expect_map_status("duplicate select");
    expect_read(offset_of("ERR_COUNT9"), model_count[C_ILLEGAL], "no event before a request");
    arm_and_check(1'b0, "duplicate select at INIT_REQ");

    // Out of range on port 0 as well, logged on an update request
    write_select(0, 24, line_bits);
    expect_map_status("select beyond the line address");
    arm_and_check(1'b1, "two illegal maps at UPDATE");

    // A legal swap of two selects clears the flags
    write_select(last_port, 0, 2);
    write_select(0, 24, line_bits - 1);
    write_select(0, 0, 3);
    write_select(0, 1, 2);
    expect_map_status("swapped selects");
    arm_and_check(1'b1, "legal maps at UPDATE");

    // Requests as close as APB allows each get their own reports
    for (int port = 0; port < NUM_PORTS; port++) begin
      top_select[port] = (mirror[find($sformatf("P%0d_MAP_SEL6", port))] & 32'h1F);
      write_select(port, 24, line_bits);
    end
    expect_map_status("every map illegal");
    arm_and_check(1'b1, "two requests back to back", 2);
    arm_and_check(1'b1, "ten requests back to back", 10);

    // A longer run fills the count of waiting requests, which holds 7
    apb_read(offset_of("ERR_COUNT9"), count_before);
    for (int request = 0; request < 16; request++) apb_write(offset_of("UPDATE"), 32'h1);
    repeat (8 * NUM_PORTS + 8) @(negedge clk);
    apb_read(offset_of("ERR_COUNT9"), count_after);
    check(count_after - count_before inside {[8 * NUM_PORTS : 16 * NUM_PORTS]}, $sformatf(
          "sixteen requests back to back: %0d reports", count_after - count_before));
    model_count[C_ILLEGAL] = count_after;
    for (int port = 0; port < NUM_PORTS; port++) write_select(port, 24, top_select[port]);
    expect_map_status("maps restored");

    // Absent SID selects take no part in the small build
    if (SID_BITS == 0) begin
      write_select(0, 8, 5);
      expect_map_status("write to an absent SID select");
    end
  endtask

  task automatic test_events(input int cycles, input int percent);
    for (int cycle = 0; cycle < cycles; cycle++) drive_random_events(percent, 1'b1);
    settle_events();
    check_logs($sformatf("random events at %0d%%", percent));
  endtask

  task automatic test_irq();
    logic [31:0] data;
    for (int trial = 0; trial < 24; trial++) begin
      logic [CLASSES-1:0] enable;
      logic [CLASSES-1:0] clear;
      logic [3:0] strobe;
      enable = CLASSES'($urandom);
      apb_write(offset_of("IRQ_ENABLE"), 32'(enable));
      model_enable = enable;
      @(negedge clk);
      check(irq == |(model_status & model_enable), $sformatf(
            "irq %0d with enable 0x%03x", irq, enable));
      clear  = CLASSES'($urandom);
      strobe = 4'($urandom);
      apb_write(offset_of("IRQ_STATUS"), 32'(clear), strobe);
      for (int c = 0; c < CLASSES; c++) begin
        if (clear[c] && strobe[c/8]) model_status[c] = 1'b0;
      end
      @(negedge clk);
      apb_read(offset_of("IRQ_STATUS"), data);
      check(
          data == 32'(model_status), $sformatf(
          "W1C 0x%03x strobe %x: status 0x%03x, expected 0x%03x", clear, strobe, data, model_status
          ));
      check(irq == |(model_status & model_enable), "irq after W1C");
      for (int cycle = 0; cycle < 4; cycle++) drive_random_events(3, 1'b0);
      settle_events();
      check(irq == |(model_status & model_enable), "irq after events");
    end
    check_logs("after interrupt trials");

    // Count clears, one byte per strobe; a write without strobes clears nothing
    for (int c = 0; c < CLASSES; c++) begin
      apb_write(offset_of($sformatf("ERR_COUNT%0d", c)), 32'h0, 4'h0);
    end
    check_logs("after count writes without strobes");
    for (int c = 0; c < CLASSES; c++) begin
      logic [3:0] strobe;
      strobe = (c == 0) ? 4'b0001 : (c == 1) ? 4'b0010 : 4'($urandom);
      apb_write(offset_of($sformatf("ERR_COUNT%0d", c)), 32'h0, strobe);
      if (strobe[0]) model_count[c] &= ~32'h00FF;
      if (strobe[1]) model_count[c] &= ~32'hFF00;
    end
    check_logs("after count clears by byte");
    for (int c = 0; c < CLASSES; c++) begin
      apb_write(offset_of($sformatf("ERR_COUNT%0d", c)), 32'h0, 4'b0011);
      model_count[c] = 0;
    end
    check_logs("after count clears");
  endtask

  // A DECERR of port 0 in the wait state of a write reaches the log in its last
  // access cycle
  task automatic write_with_event(input string name, input logic [31:0] data);
    bit valid[CLASSES][NUM_PORTS];
    logic [31:0] last[CLASSES][NUM_PORTS];
    foreach (valid[c, source]) begin
      valid[c][source] = 1'b0;
      last[c][source]  = '0;
    end
    valid[C_DECERR][0] = 1'b1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = APB_ADDR_BITS'(offset_of(name));
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    axi_csr_decerr[0] = 1'b1;
    check(!pready, "collision write without its wait state");
    @(negedge clk);
    axi_csr_decerr[0] = 1'b0;
    check(pready, "collision write took more than one wait state");
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;
    model_cycle(valid, last);
  endtask

  task automatic test_clear_collision();
    drive_random_events(0, 1'b0);
    axi_csr_decerr[0] = 1'b1;
    @(negedge clk);
    axi_csr_decerr[0] = 1'b0;
    model_count[C_DECERR] = (model_count[C_DECERR] + 1 > SAT_MAX) ? SAT_MAX :
        model_count[C_DECERR] + 1;
    model_last[C_DECERR] = '0;
    model_status[C_DECERR] = 1'b1;
    settle_events();
    check_logs("before collisions");

    // Status clear and a new event in the same cycle: the bit stays set
    write_with_event("IRQ_STATUS", 32'(1) << C_DECERR);
    settle_events();
    check_logs("status clear beside an event");

    // Counter clear and a new event in the same cycle: the event is counted
    model_count[C_DECERR] = 0;
    write_with_event($sformatf("ERR_COUNT%0d", C_DECERR), 32'h0);
    settle_events();
    check_logs("count clear beside an event");
  endtask

  // Every port reports ECC corrected in every cycle until the counter saturates
  task automatic test_saturation();
    int cycles;
    logic [31:0] data;
    cycles = (SAT_MAX / NUM_PORTS) + 16;
    @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      rdp_csr_events[port] = '0;
      rdp_csr_events[port].ecc_corrected = 1'b1;
      rdp_csr_events[port].line = dram_line_t'(port + 1);
    end
    repeat (cycles) @(negedge clk);
    clear_event_inputs();
    repeat (4) @(negedge clk);
    apb_read(offset_of("ERR_COUNT0"), data);
    check(data == SAT_MAX, $sformatf("ECC corrected count 0x%x, expected saturation", data));
    expect_read(offset_of("ERR_LAST0"), 32'h0000_0001, "last source after saturation");
    rdp_csr_events[0].ecc_corrected = 1'b1;
    @(negedge clk);
    clear_event_inputs();
    repeat (4) @(negedge clk);
    expect_read(offset_of("ERR_COUNT0"), SAT_MAX, "count stays saturated");
    apb_write(offset_of("ERR_COUNT0"), 32'h0);
    expect_read(offset_of("ERR_COUNT0"), 32'h0, "count cleared");
  endtask

  // Reset asserted during an access phase that the master holds through reset
  task automatic test_reset_mid_access();
    apb_write(offset_of("T_RL"), 32'd20);

    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = APB_ADDR_BITS'(offset_of("T_WL"));
    pwdata = 32'd12;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!pready, "PREADY high during reset");
    end
    rst_n = 1'b1;
    check(!pready, "transfer held through reset completed without a decode");
    @(negedge clk);
    check(!pready, "transfer held through reset completed without its wait state");
    @(negedge clk);
    check(pready && !pslverr, "transfer held through reset not completed");
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;
    for (int index = 0; index < reg_name.size(); index++) mirror[index] = reg_reset[index];
    mirror[find("T_WL")] = 32'd12;
    expect_read(offset_of("T_RL"), reset_of("T_RL"), "T_RL after reset");
    expect_read(offset_of("T_WL"), 32'd12, "write held through reset");

    // Reset in the middle of a read, setup phase in reset, access after it
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = APB_ADDR_BITS'(offset_of("ID"));
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    while (!pready) @(negedge clk);
    check(prdata == reset_of("ID") && !pslverr, "read across reset release");
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;
    mirror[find("T_WL")] = reset_of("T_WL");

    // Setup phase in the first cycle after reset ends
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = APB_ADDR_BITS'(offset_of("BUILD"));
    @(negedge clk);
    penable = 1'b1;
    check(!pready, "first access after reset without its wait state");
    @(negedge clk);
    check(pready, "first access after reset took more than one wait state");
    check(prdata == reset_of("BUILD") && !pslverr, $sformatf(
          "first access after reset read 0x%08x", prdata));
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;

    // Write in the first cycle after reset ends
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    apb_write(offset_of("T_FAW"), 32'd30);
    expect_read(offset_of("T_FAW"), 32'd30, "write right after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Training and power registers

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  // Register write into the mirror, as the generic test does
  function automatic void mirror_write(input string name, input logic [31:0] data,
                                       input logic [3:0] strobe);
    int index;
    logic [31:0] mask;
    index = find(name);
    mask = reg_writable[index] & strobe_mask(strobe);
    mirror[index] = (mirror[index] & ~mask) | (data & mask);
  endfunction

  // W1P requests: one pulse per written one, strobes honoured, nothing read back
  task automatic test_train_pwr_requests();
    for (int trial = 0; trial < 24; trial++) begin
      int unsigned wdqs_before[NUM_CHANNELS];
      int unsigned deskew_before[NUM_PORTS];
      int unsigned enter_before[NUM_CHANNELS];
      int unsigned exit_before[NUM_CHANNELS];
      logic [31:0] train_data;
      logic [31:0] pwr_data;
      logic [3:0] train_strobe;
      logic [3:0] pwr_strobe;
      foreach (wdqs_before[channel]) begin
        wdqs_before[channel]  = wdqs_pulses[channel];
        enter_before[channel] = sr_enter_pulses[channel];
        exit_before[channel]  = sr_exit_pulses[channel];
      end
      foreach (deskew_before[port]) deskew_before[port] = deskew_pulses[port];
      train_data   = $urandom;
      pwr_data     = $urandom;
      train_strobe = (trial < 4) ? 4'hF : 4'($urandom);
      pwr_strobe   = (trial < 4) ? 4'hF : 4'($urandom);

      apb_write(offset_of("TRAIN_CTRL"), train_data, train_strobe);
      mirror_write("TRAIN_CTRL", train_data, train_strobe);
      apb_write(offset_of("PWR_CTRL"), pwr_data, pwr_strobe);
      repeat (3) @(negedge clk);

      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        bit enter;
        bit leave;
        enter = pwr_strobe[0] && pwr_data[channel];
        leave = pwr_strobe[1] && pwr_data[8+channel];
        check(
            wdqs_pulses[channel] - wdqs_before[channel] == 32'(train_strobe[0] &&
                                                                train_data[channel]),
            $sformatf(
            "WDQS request of channel %0d, data 0x%08x strobe %x", channel, train_data, train_strobe
            ));
        check(sr_enter_pulses[channel] - enter_before[channel] == 32'(enter && !leave), $sformatf(
              "SR_ENTER of channel %0d, data 0x%08x strobe %x", channel, pwr_data, pwr_strobe));
        check(sr_exit_pulses[channel] - exit_before[channel] == 32'(leave), $sformatf(
              "SR_EXIT of channel %0d, data 0x%08x strobe %x", channel, pwr_data, pwr_strobe));
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        check(
            deskew_pulses[port] - deskew_before[port] == 32'(train_strobe[1] && train_data[8+port]),
            $sformatf(
            "deskew request of port %0d, data 0x%08x strobe %x", port, train_data, train_strobe));
      end
      expect_read(offset_of("TRAIN_CTRL"), mirror[find("TRAIN_CTRL")], "TRAIN_CTRL after requests");
      expect_read(offset_of("PWR_CTRL"), 32'h0, "PWR_CTRL reads 0");
      test_outputs_follow($sformatf("request trial %0d", trial));
    end
  endtask

  // Status registers follow their inputs and ignore writes
  task automatic test_train_pwr_status();
    for (int trial = 0; trial < 16; trial++) begin
      logic [31:0] train_expected;
      logic [31:0] pwr_expected;
      train_expected = '0;
      pwr_expected   = '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        train_csr_status[channel] = train_status_t'($urandom);
        pwr_csr_status[channel] = '0;
        pwr_csr_status[channel].state = pwr_state_e'($urandom_range(3));
        train_expected[channel] = train_csr_status[channel].wdqs_busy;
        for (int pc = 0; pc < 2; pc++) begin
          train_expected[8+2*channel+pc]  = train_csr_status[channel].deskew_busy[pc];
          train_expected[16+2*channel+pc] = train_csr_status[channel].wdqs_fail[pc];
          train_expected[24+2*channel+pc] = train_csr_status[channel].deskew_fail[pc];
        end
        pwr_expected[2*channel+:2] = 2'(pwr_csr_status[channel].state);
      end
      expect_read(offset_of("TRAIN_STATUS"), train_expected, "TRAIN_STATUS");
      expect_read(offset_of("PWR_STATUS"), pwr_expected, "PWR_STATUS");
      apb_write(offset_of("TRAIN_STATUS"), $urandom, 4'($urandom));
      apb_write(offset_of("PWR_STATUS"), $urandom, 4'($urandom));
      expect_read(offset_of("TRAIN_STATUS"), train_expected, "TRAIN_STATUS after a write");
      expect_read(offset_of("PWR_STATUS"), pwr_expected, "PWR_STATUS after a write");
    end
    foreach (train_csr_status[channel]) train_csr_status[channel] = '0;
    foreach (pwr_csr_status[channel]) pwr_csr_status[channel] = '0;
  endtask

  // Entry counters
  int unsigned pd_model[NUM_CHANNELS];
  int unsigned sr_model[NUM_CHANNELS];

  function automatic int unsigned saturate(input int unsigned count);
    return (count > SAT_MAX) ? SAT_MAX : count;
  endfunction

  task automatic pulse_entries(input int cycles, input int percent);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        pwr_csr_status[channel].pd_entry = ($urandom_range(99) < percent);
        pwr_csr_status[channel].sr_entry = ($urandom_range(99) < percent);
        if (pwr_csr_status[channel].pd_entry) pd_model[channel] = saturate(pd_model[channel] + 1);
        if (pwr_csr_status[channel].sr_entry) sr_model[channel] = saturate(sr_model[channel] + 1);
      end
    end
    @(negedge clk);
    foreach (pwr_csr_status[channel]) pwr_csr_status[channel] = '0;
  endtask

  task automatic check_counts(input string what);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      expect_read(offset_of($sformatf("PWR_COUNT%0d", channel)),
                  (32'(sr_model[channel]) << 16) | 32'(pd_model[channel]), $sformatf(
                  "%s: PWR_COUNT%0d", what, channel));
    end
  endtask

  function automatic void clear_count_model(input int channel, input logic [3:0] strobe);
    logic [31:0] value;
    value = ((32'(sr_model[channel]) << 16) | 32'(pd_model[channel])) & ~strobe_mask(strobe);
    pd_model[channel] = value[15:0];
    sr_model[channel] = value[31:16];
  endfunction

  // Counter clear with an entry of the same channel in its last access cycle
  task automatic clear_beside_entry(input int channel, input logic [3:0] strobe);
    fork
      apb_write(offset_of($sformatf("PWR_COUNT%0d", channel)), 32'h0, strobe);
      begin
        repeat (3) @(negedge clk);
        pwr_csr_status[channel].pd_entry = 1'b1;
        pwr_csr_status[channel].sr_entry = 1'b1;
        @(negedge clk);
        pwr_csr_status[channel] = '0;
      end
    join
    clear_count_model(channel, strobe);
    pd_model[channel] = saturate(pd_model[channel] + 1);
    sr_model[channel] = saturate(sr_model[channel] + 1);
  endtask

  task automatic test_pwr_counts();
    foreach (pd_model[channel]) begin
      pd_model[channel] = 0;
      sr_model[channel] = 0;
    end
    check_counts("after reset");
    pulse_entries(700, 50);
    check_counts("after entries");

    // Writes clear the strobed bytes only
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      apb_write(offset_of($sformatf("PWR_COUNT%0d", channel)), 32'hFFFF_FFFF, 4'h0);
    end
    check_counts("after writes without strobes");
    for (int trial = 0; trial < 12; trial++) begin
      int channel;
      logic [3:0] strobe;
      channel = $urandom_range(NUM_CHANNELS - 1);
      strobe  = (trial < 4) ? 4'(1 << trial) : 4'($urandom);
      apb_write(offset_of($sformatf("PWR_COUNT%0d", channel)), $urandom, strobe);
      clear_count_model(channel, strobe);
      check_counts($sformatf("clear of channel %0d with strobe %x", channel, strobe));
      pulse_entries(300, 50);
    end

    // An entry beside its clear is counted
    for (int channel = 0; channel < NUM_CHANNELS; channel++) clear_beside_entry(channel, 4'hF);
    check_counts("clear beside an entry");
    pulse_entries(300, 60);
    clear_beside_entry(0, 4'b0101);
    check_counts("partial clear beside an entry");

    // Saturation, then a clear of the high byte lets the count carry again
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pd_model[channel] = SAT_MAX;
      sr_model[channel] = SAT_MAX;
    end
    @(negedge clk);
    foreach (pwr_csr_status[channel]) begin
      pwr_csr_status[channel].pd_entry = 1'b1;
      pwr_csr_status[channel].sr_entry = 1'b1;
    end
    repeat (SAT_MAX + 8) @(negedge clk);
    foreach (pwr_csr_status[channel]) pwr_csr_status[channel] = '0;
    check_counts("saturated");
    apb_write(offset_of("PWR_COUNT0"), 32'h0, 4'b1010);
    clear_count_model(0, 4'b1010);
    check_counts("high bytes cleared at saturation");
    @(negedge clk);
    pwr_csr_status[0].pd_entry = 1'b1;
    @(negedge clk);
    pwr_csr_status[0] = '0;
    pd_model[0] = saturate(pd_model[0] + 1);
    check_counts("carry into the high byte");
  endtask

  // PHY codes of a port as the registers lay them out
  function automatic void mirror_load(input int port, input train_result_t result);
    int index;
    if (result.load_wdqs) begin
      index = find($sformatf("P%0d_PHY_WDQS", port));
      mirror[index][7:0] = result.code.wdqs_code;
    end
    for (int group = 0; group < 6; group++) begin
      if (result.load_rd) begin
        index = find($sformatf("P%0d_PHY_RD_CODE%0d", port, group / 4));
        mirror[index][8*(group%4)+:8] = result.code.rd_code[group];
      end
      if (result.load_wr) begin
        index = find($sformatf("P%0d_PHY_WR_CODE%0d", port, group / 4));
        mirror[index][8*(group%4)+:8] = result.code.wr_code[group];
      end
    end
  endfunction

  function automatic train_result_t random_load();
    train_result_t result;
    result = '0;
    result.code = phy_delay_t'({$urandom, $urandom, $urandom, $urandom});
    result.load_wdqs = 1'($urandom);
    result.load_rd = 1'($urandom);
    result.load_wr = 1'($urandom);
    return result;
  endfunction

  task automatic check_codes(input int port, input string what);
    string names[5];
    names = '{"PHY_WDQS", "PHY_RD_CODE0", "PHY_RD_CODE1", "PHY_WR_CODE0", "PHY_WR_CODE1"};
    foreach (names[n]) begin
      string name;
      name = $sformatf("P%0d_%s", port, names[n]);
      expect_read(offset_of(name), mirror[find(name)], {what, ": ", name});
    end
  endtask

  // Software write of a code register with a load of the same port in its
  // setup cycle or wait state (the write comes later and wins for its bytes)
  // or in its last access cycle (the load wins for the codes it loads)
  task automatic write_beside_load(input int port, input string name, input logic [31:0] data,
                                   input logic [3:0] strobe, input train_result_t result,
                                   input int load_cycle);
    string full_name;
    bit before_write;
    full_name = $sformatf("P%0d_%s", port, name);
    before_write = (load_cycle < 2);
    fork
      apb_write(offset_of(full_name), data, strobe);
      begin
        repeat (load_cycle + 1) @(negedge clk);
        train_csr_result[port] = result;
        @(negedge clk);
        train_csr_result[port] = '0;
      end
    join
    if (before_write) begin
      mirror_load(port, result);
      mirror_write(full_name, data, strobe);
    end else begin
      mirror_write(full_name, data, strobe);
      mirror_load(port, result);
    end
  endtask

  task automatic test_code_loads();
    string names[5];
    names = '{"PHY_WDQS", "PHY_RD_CODE0", "PHY_RD_CODE1", "PHY_WR_CODE0", "PHY_WR_CODE1"};

    // Loads alone, one port at a time
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int trial = 0; trial < 6; trial++) begin
        train_result_t result;
        result = random_load();
        @(negedge clk);
        train_csr_result[port] = result;
        @(negedge clk);
        train_csr_result[port] = '0;
        mirror_load(port, result);
        check_codes(port, $sformatf("load 0x%0x", {result.load_wdqs, result.load_rd, result.load_wr}
                    ));
      end
    end

    // Every port loads in the same cycle
    begin
      train_result_t results[NUM_PORTS];
      @(negedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        results[port] = random_load();
        train_csr_result[port] = results[port];
      end
      @(negedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        train_csr_result[port] = '0;
        mirror_load(port, results[port]);
      end
      for (int port = 0; port < NUM_PORTS; port++) check_codes(port, "loads of every port");
    end

    // Loads beside software writes of the same port
    for (int trial = 0; trial < 40; trial++) begin
      int port;
      string name;
      train_result_t result;
      logic [3:0] strobe;
      int load_cycle;
      port = $urandom_range(NUM_PORTS - 1);
      name = names[$urandom_range(4)];
      result = random_load();
      strobe = (trial < 8) ? 4'hF : 4'($urandom);
      load_cycle = trial % 3;
      if (trial < 6) begin
        result.load_wdqs = 1'b1;
        result.load_rd   = 1'b1;
        result.load_wr   = 1'b1;
      end
      write_beside_load(port, name, $urandom, strobe, result, load_cycle);
      check_codes(port, $sformatf(
                  "%s write with strobe %x beside a load in its %s cycle",
                  name,
                  strobe,
                  (load_cycle == 0) ? "setup" : (load_cycle == 1) ? "wait" : "access"
                  ));
    end
    test_outputs_follow("after code loads");
  endtask

  // One cycle of training failures, given per port (kind 0 means none)
  task automatic drive_train_fail(input logic [1:0] kind[NUM_PORTS],
                                  input logic [5:0] groups[NUM_PORTS]);
    bit valid[CLASSES][NUM_PORTS];
    logic [31:0] last[CLASSES][NUM_PORTS];
    foreach (valid[c, source]) begin
      valid[c][source] = 1'b0;
      last[c][source]  = '0;
    end
    @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      train_csr_result[port] = '0;
      if (kind[port] != 0) begin
        train_csr_result[port].fail = 1'b1;
        train_csr_result[port].fail_kind = train_kind_e'(kind[port]);
        train_csr_result[port].fail_groups = groups[port];
        valid[C_TRAIN_FAIL][port] = 1'b1;
        last[C_TRAIN_FAIL][port] = train_fail_last(port, kind[port], groups[port]);
      end
    end
    @(negedge clk);
    clear_event_inputs();
    model_cycle(valid, last);
    repeat (3) @(negedge clk);
  endtask

  task automatic test_train_fail();
    logic [1:0] kind[NUM_PORTS];
    logic [5:0] groups[NUM_PORTS];
    int last_channel;
    last_channel = NUM_CHANNELS - 1;

    // One PC alone, then both PCs of a channel together
    foreach (kind[port]) begin
      kind[port]   = 2'd0;
      groups[port] = 6'd0;
    end
    kind[2*last_channel+1]   = 2'd2;
    groups[2*last_channel+1] = 6'b100101;
    drive_train_fail(kind, groups);
    check_logs("write deskew failure of PC 1");
    expect_read(offset_of("ERR_LAST8"), {1'b0, 3'(last_channel), 14'd0, 6'b100101, 5'd0, 2'd2, 1'b1
                }, "TRAIN_FAIL detail of PC 1");
    kind[2*last_channel]   = 2'd1;
    groups[2*last_channel] = 6'd0;
    kind[2*last_channel+1] = 2'd3;
    drive_train_fail(kind, groups);
    check_logs("both PCs of a channel");

    // Two channels: LAST names the lower one
    foreach (kind[port]) kind[port] = 2'd0;
    kind[1] = 2'd3;
    groups[1] = 6'b010000;
    kind[2*last_channel] = 2'd2;
    groups[2*last_channel] = 6'b111111;
    drive_train_fail(kind, groups);
    check_logs("two channels");

    // A failure that also loads the passing groups' codes
    begin
      train_result_t result;
      result = random_load();
      result.fail = 1'b1;
      result.fail_kind = TRAIN_KIND_READ;
      result.fail_groups = 6'b000110;
      @(negedge clk);
      train_csr_result[0] = result;
      @(negedge clk);
      clear_event_inputs();
      mirror_load(0, result);
      model_count[C_TRAIN_FAIL]  = saturate(model_count[C_TRAIN_FAIL] + 1);
      model_last[C_TRAIN_FAIL]   = train_fail_last(0, 2'd3, 6'b000110);
      model_status[C_TRAIN_FAIL] = 1'b1;
      repeat (3) @(negedge clk);
      check_logs("failure with a load");
      check_codes(0, "failure with a load");
    end

    // Random failures on every port
    for (int cycle = 0; cycle < 200; cycle++) begin
      foreach (kind[port]) begin
        kind[port]   = ($urandom_range(3) == 0) ? 2'($urandom_range(3, 1)) : 2'd0;
        groups[port] = 6'($urandom);
      end
      drive_train_fail(kind, groups);
    end
    check_logs("random training failures");
  endtask

  // Loads, failures and entries while reset is asserted are dropped, and a
  // load in the first cycle after reset is taken
  task automatic test_reset_with_reports();
    train_result_t result;
    @(negedge clk);
    rst_n = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      train_csr_result[port] = random_load();
      train_csr_result[port].load_wdqs = 1'b1;
      train_csr_result[port].fail = 1'b1;
      train_csr_result[port].fail_kind = TRAIN_KIND_WDQS;
    end
    foreach (pwr_csr_status[channel]) begin
      pwr_csr_status[channel].pd_entry = 1'b1;
      pwr_csr_status[channel].sr_entry = 1'b1;
    end
    repeat (3) @(negedge clk);
    clear_event_inputs();
    foreach (pwr_csr_status[channel]) pwr_csr_status[channel] = '0;
    rst_n = 1'b1;
    result = random_load();
    result.load_wdqs = 1'b1;
    result.load_rd = 1'b1;
    result.load_wr = 1'b1;
    train_csr_result[0] = result;
    @(negedge clk);
    train_csr_result[0] = '0;
    for (int index = 0; index < reg_name.size(); index++) mirror[index] = reg_reset[index];
    mirror_load(0, result);
    repeat (4) @(negedge clk);
    for (int index = 0; index < reg_name.size(); index++) begin
      expect_read(reg_offset[index], mirror[index], {"after reports in reset, ", reg_name[index]});
    end
  endtask

  task automatic test_status_inputs();
    logic [31:0] expected;
    for (int trial = 0; trial < 8; trial++) begin
      recfg_csr_init_done = 1'($urandom);
      recfg_csr_fill_done = 1'($urandom);
      recfg_csr_arfm_busy = 1'($urandom);
      recfg_csr_update_busy = NUM_CHANNELS'($urandom);
      expected = {
        20'd0,
        4'(recfg_csr_update_busy),
        5'd0,
        recfg_csr_arfm_busy,
        recfg_csr_fill_done,
        recfg_csr_init_done
      };
      expect_read(offset_of("STATUS"), expected, "STATUS follows reconfiguration");
    end
    recfg_csr_init_done   = 1'b0;
    recfg_csr_fill_done   = 1'b0;
    recfg_csr_arfm_busy   = 1'b0;
    recfg_csr_update_busy = '0;
  endtask

  initial begin
    errors = 0;
    cycle_count = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    recfg_csr_init_done = 1'b0;
    recfg_csr_fill_done = 1'b0;
    recfg_csr_update_busy = '0;
    recfg_csr_arfm_busy = 1'b0;
    foreach (train_csr_status[channel]) train_csr_status[channel] = '0;
    foreach (pwr_csr_status[channel]) pwr_csr_status[channel] = '0;
    clear_event_inputs();
    arfm_pulses = 0;
    foreach (update_pulses[channel]) update_pulses[channel] = 0;
    foreach (wdqs_pulses[channel]) begin
      wdqs_pulses[channel] = 0;
      sr_enter_pulses[channel] = 0;
      sr_exit_pulses[channel] = 0;
    end
    foreach (deskew_pulses[port]) deskew_pulses[port] = 0;
    model_clear();
    load_table();

    reset_dut();
    test_reset_values("first");
    test_outputs_follow("reset");
    test_absent();
    test_write_read(3);
    test_status_inputs();

    reset_dut();
    test_reset_values("second");
    test_outputs_follow("second reset");
    test_train_pwr_requests();
    test_train_pwr_status();
    test_code_loads();
    test_pwr_counts();
    test_requests();
    test_arfm();
    test_map_check();

    reset_dut();
    test_reset_values("third");
    model_clear();
    test_events(300, 10);
    test_events(100, 60);
    test_irq();
    test_clear_collision();
    test_train_fail();
    test_saturation();

    test_reset_mid_access();
    test_reset_with_reports();
    reset_dut();
    test_reset_values("final");

    if (errors == 0) $display("TEST PASSED tb_csr channels %0d sid %0d", NUM_CHANNELS, SID_BITS);
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
