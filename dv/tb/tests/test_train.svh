// Training: WDQS-to-CK alignment and per-group deskew, against our own sweep
// of the edges and eyes injected into the channel models

localparam int TRAIN_DESKEW_REQ_SHIFT = 8;
localparam bit [31:0] TRAIN_WDQS_AT_INIT = 32'h0001_0000;
localparam bit [31:0] TRAIN_DESKEW_AT_INIT = 32'h0002_0000;
localparam int TRAIN_DESKEW_BUSY_SHIFT = 8;
localparam int TRAIN_WDQS_FAIL_SHIFT = 16;
localparam int TRAIN_DESKEW_FAIL_SHIFT = 24;
localparam bit [31:0] MAP_TRAIN_EN = 32'h8000_0000;
localparam int TRAIN_ROW = 1000;

// Allowed lag between a hold release and the PRE that precedes it on the frame
localparam int WINDOW_SLACK_CYCLES = 3;
// The first host column command after a hold may need a PRE and an ACT first
localparam int WINDOW_RESTART_CYCLES = 24;

typedef struct {
  int low;
  int high;
  int step;
  int settle;
  int samples;
} wdqs_sweep_t;

typedef struct {
  int low;
  int high;
  int step;
  int coarse;
} deskew_sweep_t;

typedef struct {
  int write_low;
  int write_high;
  int read_low;
  int read_high;
} group_eye_t;

typedef struct {
  int write_code[DESKEW_GROUPS];
  int read_code[DESKEW_GROUPS];
  logic [DESKEW_GROUPS-1:0] failed;
  int windows;
} deskew_result_t;

// One deskew window on the command log of a PC: reserved-row ACT to the PRE
// that closes it, in halves
typedef struct {
  longint act_half;
  longint close_half;
  int writes;
  int reads;
  bit [1:0] write_cols;
  bit [1:0] read_cols;
  int other_cols;
  int normal_columns;
  int normal_acts;
  longint last_normal_before;
  longint first_normal_after;
  int span_refreshes;
} train_window_t;

longint train_worst_debt;

// DBI of the sweep in each direction, for our own sweep
bit deskew_write_dbi;
bit deskew_read_dbi;

// Phase detector of the channel models: codes per half CK (0 for a single
// edge), and how far a trained code may lie from our own sweep's code
int wdqs_half_codes = 0;
int wdqs_tolerance = 0;

// ---------------------------------------------------------------------------
// Expected results

// Early or Late at one code. With a single edge a code below it reads Early.
// With a period, the half CK from the edge up reads Late and the half CK
// below it Early, repeating every CK.
function automatic bit wdqs_reads_early(int edge_code, int code);
  int phase;
  if (wdqs_half_codes <= 0) return code < edge_code;
  phase = ((code - edge_code) % (2 * wdqs_half_codes) + 2 * wdqs_half_codes) %
      (2 * wdqs_half_codes);
  return phase >= wdqs_half_codes;
endfunction

// First swept code that reads Late after one that read Early, -1 for none.
// Late codes before the first Early one are stepped over. A STEP of 0
// counts as 1.
function automatic int wdqs_expected(int edge_code, wdqs_sweep_t sweep);
  bit early;
  early = 0;
  if (sweep.step == 0) sweep.step = 1;
  for (int code = sweep.low; code <= sweep.high; code += sweep.step) begin
    if (wdqs_reads_early(edge_code, code)) early = 1;
    else if (early) return code;
  end
  return -1;
endfunction

function automatic void set_wdqs_phase(int half_codes, int noise_width, int noise_percent);
  wdqs_half_codes = half_codes;
  foreach (channels[c])
  for (int pc = 0; pc < 2; pc++) begin
    channels[c].set_wdqs_period(pc, half_codes);
    channels[c].set_wdqs_noise(pc, noise_width, noise_percent);
  end
endfunction

function automatic bit eye_pass(group_eye_t eye, int write_code, int read_code);
  return write_code >= eye.write_low && write_code <= eye.write_high &&
      read_code >= eye.read_low && read_code <= eye.read_high;
endfunction

// Groups that pass one window at these codes. With DBI on in a direction a
// group also needs the DBI pins of its bytes, which take the codes of T2
// (DBI0 and DBI1) or T5 (DBI2 and DBI3). A DBI pin received wrong inverts
// every group of its byte in that UI.
function automatic logic [DESKEW_GROUPS-1:0] deskew_passing(group_eye_t eyes[DESKEW_GROUPS],
                                                            int write_code[DESKEW_GROUPS],
                                                            int read_code[DESKEW_GROUPS]);
  logic [DESKEW_GROUPS-1:0] passing;
  bit dbi_right[2];
  for (int half = 0; half < 2; half++) begin
    int dbi_group;
    dbi_group = 3 * half + 2;
    dbi_right[half] = 1;
    if (deskew_write_dbi && (write_code[dbi_group] < eyes[dbi_group].write_low ||
                             write_code[dbi_group] > eyes[dbi_group].write_high))
      dbi_right[half] = 0;
    if (deskew_read_dbi && (read_code[dbi_group] < eyes[dbi_group].read_low ||
                            read_code[dbi_group] > eyes[dbi_group].read_high))
      dbi_right[half] = 0;
  end
  for (int g = 0; g < DESKEW_GROUPS; g++)
  passing[g] = eye_pass(eyes[g], write_code[g], read_code[g]) && dbi_right[g/3];
  return passing;
endfunction

// Passing pair from the current codes or the coarse grid, then the write
// sweep at the pair's read code, then the read sweep at the write centre.
// With DBI on in a direction its sweep takes two passes over the range,
// T0, T1, T3 and T4 first and then T2 and T5, while the groups not swept
// hold the codes of their pairs, or their start codes without a pair or a
// write centre (specification, Training, Deskew sweep).
function automatic deskew_result_t deskew_expected(group_eye_t eyes[DESKEW_GROUPS],
                                                   int start_write[DESKEW_GROUPS],
                                                   int start_read[DESKEW_GROUPS],
                                                   deskew_sweep_t sweep);
  deskew_result_t result;
  int pair_write[DESKEW_GROUPS];
  int pair_read[DESKEW_GROUPS];
  bit paired[DESKEW_GROUPS];
  bit centred[DESKEW_GROUPS];
  int first[DESKEW_GROUPS];
  int last[DESKEW_GROUPS];
  int write_code[DESKEW_GROUPS];
  int read_code[DESKEW_GROUPS];
  logic [DESKEW_GROUPS-1:0] passing;
  logic [DESKEW_GROUPS-1:0] swept[2];
  int passes;
  bit done;
  if (sweep.step == 0) sweep.step = 1;
  if (sweep.coarse == 0) sweep.coarse = 1;
  passing = deskew_passing(eyes, start_write, start_read);
  result.windows = 1;
  for (int g = 0; g < DESKEW_GROUPS; g++) begin
    paired[g] = passing == '1;
    pair_write[g] = start_write[g];
    pair_read[g] = start_read[g];
  end

  // Coarse grid
  done = passing == '1;
  for (int w = sweep.low; w <= sweep.high && !done; w += sweep.coarse) begin
    for (int r = sweep.low; r <= sweep.high && !done; r += sweep.coarse) begin
      result.windows++;
      write_code = '{default: w};
      read_code = '{default: r};
      passing = deskew_passing(eyes, write_code, read_code);
      done = 1;
      for (int g = 0; g < DESKEW_GROUPS; g++) begin
        if (!paired[g] && passing[g]) begin
          paired[g] = 1;
          pair_write[g] = w;
          pair_read[g] = r;
        end
        if (!paired[g]) done = 0;
      end
    end
  end

  // Write sweep
  passes = deskew_write_dbi ? 2 : 1;
  swept = '{deskew_write_dbi ? 6'b011011 : 6'b111111, 6'b100100};
  foreach (first[g]) first[g] = -1;
  for (int pass = 0; pass < passes; pass++)
  for (int c = sweep.low; c <= sweep.high; c += sweep.step) begin
    result.windows++;
    for (int g = 0; g < DESKEW_GROUPS; g++) begin
      write_code[g] = paired[g] ? pair_write[g] : start_write[g];
      read_code[g]  = paired[g] ? pair_read[g] : start_read[g];
      if (swept[pass][g]) write_code[g] = c;
    end
    passing = deskew_passing(eyes, write_code, read_code);
    for (int g = 0; g < DESKEW_GROUPS; g++) begin
      if (!swept[pass][g] || !paired[g] || !passing[g]) continue;
      if (first[g] < 0) first[g] = c;
      last[g] = c;
    end
  end
  for (int g = 0; g < DESKEW_GROUPS; g++) begin
    centred[g] = first[g] >= 0;
    result.write_code[g] = centred[g] ? (first[g] + last[g]) >> 1 : start_write[g];
  end

  // Read sweep
  passes = deskew_read_dbi ? 2 : 1;
  swept = '{deskew_read_dbi ? 6'b011011 : 6'b111111, 6'b100100};
  foreach (first[g]) first[g] = -1;
  for (int pass = 0; pass < passes; pass++)
  for (int c = sweep.low; c <= sweep.high; c += sweep.step) begin
    result.windows++;
    for (int g = 0; g < DESKEW_GROUPS; g++) begin
      write_code[g] = result.write_code[g];
      read_code[g]  = centred[g] ? pair_read[g] : start_read[g];
      if (swept[pass][g]) read_code[g] = c;
    end
    passing = deskew_passing(eyes, write_code, read_code);
    for (int g = 0; g < DESKEW_GROUPS; g++) begin
      if (!swept[pass][g] || !centred[g] || !passing[g]) continue;
      if (first[g] < 0) first[g] = c;
      last[g] = c;
    end
  end
  result.failed = '0;
  for (int g = 0; g < DESKEW_GROUPS; g++) begin
    if (first[g] < 0) begin
      result.failed[g] = 1;
      result.write_code[g] = start_write[g];
      result.read_code[g] = start_read[g];
    end else begin
      result.read_code[g] = (first[g] + last[g]) >> 1;
    end
  end
  return result;
endfunction

function automatic group_eye_t make_eye(int write_low, int write_high, int read_low,
                                        int read_high);
  group_eye_t eye;
  eye.write_low = write_low;
  eye.write_high = write_high;
  eye.read_low = read_low;
  eye.read_high = read_high;
  return eye;
endfunction

// Deskew pattern A: every DQ byte 00, 0F, FF repeating over the UI, ECC pins
// (UI + pin) & 1, pattern B its inverse
function automatic void deskew_pattern(bit inverse, output logic [BURST_UI*DQ_BITS-1:0] data,
                                       output logic [BURST_UI-1:0][ECC_BITS-1:0] ecc);
  logic [7:0] byte_value[3] = '{8'h00, 8'h0f, 8'hff};
  for (int u = 0; u < BURST_UI; u++) begin
    for (int p = 0; p < DQ_BITS; p++) data[DQ_BITS*u+p] = byte_value[u%3][p%8] ^ inverse;
    for (int e = 0; e < ECC_BITS; e++) ecc[u][e] = ((u + DQ_BITS + e) & 1) ^ inverse;
  end
endfunction

// ---------------------------------------------------------------------------
// Set-up

function automatic void train_model_setup();
  foreach (channels[c]) begin
    channels[c].set_wdqs2ck_bit(3);
    channels[c].set_write_eye_stuck(1);
  end
endfunction

function automatic void set_port_eyes(int port, group_eye_t eyes[DESKEW_GROUPS]);
  for (int g = 0; g < DESKEW_GROUPS; g++) begin
    channels[port/2].set_write_eye(port % 2, g, eyes[g].write_low, eyes[g].write_high);
    channels[port/2].set_read_eye(port % 2, g, eyes[g].read_low, eyes[g].read_high);
  end
endfunction

task automatic set_wdqs_sweep(wdqs_sweep_t sweep);
  apb.write(REG_WDQS_SWEEP, {8'd0, 8'(sweep.step), 8'(sweep.high), 8'(sweep.low)});
  apb.write(REG_WDQS_FILTER, {16'd0, 8'(sweep.samples), 8'(sweep.settle)});
endtask

task automatic set_deskew_sweep(deskew_sweep_t sweep, int length, int gap);
  apb.write(REG_DESKEW_SWEEP, {8'(sweep.coarse), 8'(sweep.step), 8'(sweep.high), 8'(sweep.low)});
  apb.write(REG_DESKEW_LENGTH, 32'(length));
  apb.write(REG_DESKEW_GAP, 32'(gap));
endtask

task automatic enable_train_row(int port, int row, bit enable = 1);
  apb.write(reg_port(port, PORT_MAP_TRAIN), (enable ? MAP_TRAIN_EN : 0) | 32'(row));
  model.maps[port].train_row_en = enable;
  model.maps[port].train_row = ROW_BITS'(row);
  channels[port/2].set_train_row(port % 2, enable, row);
endtask

task automatic write_deskew_codes(int port, int write_code[DESKEW_GROUPS],
                                  int read_code[DESKEW_GROUPS]);
  bit [31:0] value[4];
  value = '{0, 0, 0, 0};
  for (int g = 0; g < DESKEW_GROUPS; g++) begin
    value[g/4][8*(g%4)+:8] = 8'(read_code[g]);
    value[2+g/4][8*(g%4)+:8] = 8'(write_code[g]);
  end
  apb.write(reg_port(port, PORT_PHY_RD_CODE), value[0]);
  apb.write(reg_port(port, PORT_PHY_RD_CODE + 4), value[1]);
  apb.write(reg_port(port, PORT_PHY_WR_CODE), value[2]);
  apb.write(reg_port(port, PORT_PHY_WR_CODE + 4), value[3]);
endtask

task automatic read_deskew_codes(int port, output int write_code[DESKEW_GROUPS],
                                 output int read_code[DESKEW_GROUPS]);
  bit [31:0] value[4];
  apb.read(reg_port(port, PORT_PHY_RD_CODE), value[0]);
  apb.read(reg_port(port, PORT_PHY_RD_CODE + 4), value[1]);
  apb.read(reg_port(port, PORT_PHY_WR_CODE), value[2]);
  apb.read(reg_port(port, PORT_PHY_WR_CODE + 4), value[3]);
  for (int g = 0; g < DESKEW_GROUPS; g++) begin
    read_code[g]  = int'(value[g/4][8*(g%4)+:8]);
    write_code[g] = int'(value[2+g/4][8*(g%4)+:8]);
  end
endtask

function automatic bit [31:0] all_channels_mask();
  return (32'(1) << NUM_CHANNELS) - 1;
endfunction

function automatic bit [31:0] all_ports_mask();
  return (32'(1) << NUM_PORTS) - 1;
endfunction

function automatic int worst_debt_now();
  int worst;
  worst = 0;
  foreach (channels[c])
  for (int pc = 0; pc < 2; pc++)
  for (int sid = 0; sid < (1 << SID_BITS); sid++)
  if (channels[c].refresh_debt(pc, sid) > worst) worst = channels[c].refresh_debt(pc, sid);
  return worst;
endfunction

// Polls TRAIN_STATUS until no alignment or sweep is busy. A request shows as
// busy after a few cycles, so an idle status in the first 300 cycles does
// not end the wait.
task automatic wait_train_idle(int max_cycles, string what);
  bit [31:0] value;
  bit [31:0] busy_mask;
  int waited;
  bit seen;
  busy_mask = all_channels_mask() | (all_ports_mask() << TRAIN_DESKEW_BUSY_SHIFT);
  waited = 0;
  seen = 0;
  forever begin
    apb.read(REG_TRAIN_STATUS, value);
    if (worst_debt_now() > train_worst_debt) train_worst_debt = worst_debt_now();
    if ((value & busy_mask) != 0) seen = 1;
    else if (seen || waited > 300) break;
    repeat (8) @(posedge clk);
    waited += 10;
    if (waited > max_cycles) begin
      tb_fail($sformatf("%s: TRAIN_STATUS %h after %0d cycles", what, value, waited));
      break;
    end
  end

  // Training outcomes
  if (value[TRAIN_WDQS_FAIL_SHIFT+:8] != '0) tb_cover_pkg::hit("train_wdqs_fail");
  if (value[TRAIN_DESKEW_FAIL_SHIFT+:8] != '0) tb_cover_pkg::hit("train_deskew_fail");
  if (value == '0) tb_cover_pkg::hit("train_done_clean");
endtask

// Waits until a channel model is in WDQS-to-CK mode with WDQS running
task automatic wait_wdqs_running(int channel, int max_cycles, string what);
  int waited;
  waited = 0;
  while (!(channels[channel].mr_value(8)[3] && channels[channel].wdqs_pulse_count(0) > 0) &&
         waited < max_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= max_cycles) tb_fail($sformatf("%s: channel %0d never ran WDQS", what, channel));
endtask

// Waits for a reserved-row ACT of a port on the command log
task automatic wait_window_open(int port, int row, int from_index, int max_cycles,
                                string what, output longint act_half);
  int waited;
  int channel;
  channel  = port / 2;
  act_half = -1;
  waited   = 0;
  while (act_half < 0 && waited < max_cycles) begin
    for (int k = from_index; k < decoders[channel].log.size(); k++) begin
      cmd_entry_t e;
      e = decoders[channel].log[k];
      if (e.kind == DEC_ACT && e.pc == port % 2 && e.bank == 0 && int'(e.row) == row) begin
        act_half = e.half;
        break;
      end
    end
    if (act_half < 0) begin
      @(posedge clk);
      waited++;
    end
  end
  if (act_half < 0) tb_fail($sformatf("%s: no deskew window on port %0d", what, port));
endtask

// ---------------------------------------------------------------------------
// Checks

task automatic check_wdqs_code(int port, int want, string what);
  bit [31:0] value;
  if (wdqs_tolerance > 0) begin
    apb.read(reg_port(port, PORT_PHY_WDQS), value);
    if (int'(value[7:0]) < want - wdqs_tolerance || int'(value[7:0]) > want + wdqs_tolerance)
      tb_fail($sformatf(
              "%s: PHY_WDQS.CODE of port %0d is %0d, more than %0d from %0d",
              what,
              port,
              value[7:0],
              wdqs_tolerance,
              want
              ));
    if (phy_delay[port].wdqs_code != value[7:0])
      tb_fail($sformatf(
              "%s: phy_delay WDQS code of port %0d is %0d, PHY_WDQS %0d",
              what,
              port,
              phy_delay[port].wdqs_code,
              value[7:0]
              ));
    return;
  end
  apb.check(reg_port(port, PORT_PHY_WDQS), 32'(want), 32'hFF, $sformatf(
            "%s: PHY_WDQS.CODE of port %0d", what, port));
  if (phy_delay[port].wdqs_code != 8'(want))
    tb_fail($sformatf(
            "%s: phy_delay WDQS code of port %0d is %0d, want %0d",
            what,
            port,
            phy_delay[port].wdqs_code,
            want
            ));
endtask

task automatic check_deskew_codes(int port, deskew_result_t want, string what);
  int write_code[DESKEW_GROUPS];
  int read_code[DESKEW_GROUPS];
  read_deskew_codes(port, write_code, read_code);
  for (int g = 0; g < DESKEW_GROUPS; g++) begin
    if (write_code[g] != want.write_code[g] || read_code[g] != want.read_code[g])
      tb_fail($sformatf(
              "%s: port %0d T%0d codes write %0d read %0d, want %0d and %0d",
              what,
              port,
              g,
              write_code[g],
              read_code[g],
              want.write_code[g],
              want.read_code[g]
              ));
    if (phy_delay[port].wr_code[g] != 8'(want.write_code[g]) ||
        phy_delay[port].rd_code[g] != 8'(want.read_code[g]))
      tb_fail($sformatf(
              "%s: phy_delay of port %0d T%0d drives write %0d read %0d",
              what,
              port,
              g,
              phy_delay[port].wr_code[g],
              phy_delay[port].rd_code[g]
              ));
  end
endtask

// TRAIN_FAIL count and LAST. A kind below zero accepts WRITE or READ, a
// group mask below zero is not compared.
task automatic check_train_event(int count_before, int events, int channel, int pc, int kind,
                                 int groups, string what);
  int count;
  bit [31:0] last;
  int last_kind;
  err_count(EVT_TRAIN_FAIL, count);
  if (count - count_before != events)
    tb_fail($sformatf(
            "%s: %0d TRAIN_FAIL events, want %0d", what, count - count_before, events));
  if (events == 0 || channel < 0) return;
  apb.read(reg_err_last(EVT_TRAIN_FAIL), last);
  last_kind = int'(last[2:1]);
  if (int'(last[30:28]) != channel || int'(last[0]) != pc)
    tb_fail($sformatf(
            "%s: TRAIN_FAIL LAST %h names channel %0d PC %0d, want channel %0d PC %0d",
            what,
            last,
            last[30:28],
            last[0],
            channel,
            pc
            ));
  if (kind >= 0 ? last_kind != kind : !(last_kind inside {TRAIN_KIND_WRITE, TRAIN_KIND_READ}))
    tb_fail($sformatf("%s: TRAIN_FAIL LAST %h has kind %0d, want %0d", what, last, last_kind, kind
            ));
  if (groups >= 0 && int'(last[13:8]) != groups)
    tb_fail($sformatf(
            "%s: TRAIN_FAIL LAST %h has groups %b, want %b", what, last, last[13:8], 6'(groups)));
endtask

// MR8 writes that set and clear WDQS2CK on one channel since a log index
function automatic void wdqs_mode_spans(int channel, int from_index, ref longint set_half[$],
                                        ref longint clear_half[$]);
  for (int k = from_index; k < decoders[channel].log.size(); k++) begin
    cmd_entry_t e;
    e = decoders[channel].log[k];
    if (e.kind != DEC_MRS || e.mr_addr != 8) continue;
    if (e.mr_op[3] && set_half.size() == clear_half.size()) set_half.push_back(e.half);
    else if (!e.mr_op[3] && set_half.size() > clear_half.size()) clear_half.push_back(e.half);
  end
endfunction

// Commands seen by our own decoder inside [from, to): only refresh, RFM and
// MRS may issue in WDQS-to-CK mode. Returns the REF and RFM count per PC.
function automatic void check_mode_commands(int channel, longint from_half, longint to_half,
                                            output int refreshes[2], output int other_mrs);
  refreshes = '{0, 0};
  other_mrs = 0;
  foreach (decoders[channel].log[k]) begin
    cmd_entry_t e;
    e = decoders[channel].log[k];
    if (e.half <= from_half || e.half >= to_half) continue;
    if (e.kind inside {DEC_REFPB, DEC_REFAB, DEC_RFMPB, DEC_RFMAB}) refreshes[e.pc]++;
    else if (e.kind == DEC_MRS) other_mrs++;
    else
      tb_fail($sformatf(
              "channel %0d: %s PC%0d at T%0d in WDQS-to-CK mode",
              channel,
              e.kind.name(),
              e.pc,
              e.half / 2
              ));
  end
endfunction

// Deskew windows of one PC from a log index. A column command counts as a
// training command when its bank has the reserved row open.
function automatic void find_windows(int channel, int pc, int row, int from_index,
                                     ref train_window_t windows[$]);
  int open_row[MAX_BANKS];
  longint last_normal;
  bit open_window;
  train_window_t w;
  longint refresh_halves[$];
  foreach (open_row[b]) open_row[b] = -1;
  last_normal = -1;
  open_window = 0;
  w = '{act_half: -1, close_half: -1, last_normal_before: -1, first_normal_after: -1, default: 0};
  for (int k = from_index; k < decoders[channel].log.size(); k++) begin
    cmd_entry_t e;
    bit reserved;
    e = decoders[channel].log[k];
    if (e.kind inside {DEC_MRS, DEC_PDE, DEC_SRE, DEC_PDX, DEC_SRX} || e.pc != pc) continue;
    if (e.kind inside {DEC_REFPB, DEC_REFAB, DEC_RFMPB, DEC_RFMAB}) refresh_halves.push_back(e.half);
    case (e.kind)
      DEC_ACT: begin
        open_row[e.bank] = int'(e.row);
        if (e.bank == 0 && int'(e.row) == row) begin
          w = '{
              act_half: e.half,
              close_half: -1,
              last_normal_before: last_normal,
              first_normal_after: -1,
              default: 0
          };
          open_window = 1;
        end else if (open_window) begin
          w.normal_acts++;
        end
      end
      DEC_PREPB, DEC_PREAB: begin
        if (open_window && (e.kind == DEC_PREAB || e.bank == 0)) begin
          w.close_half = e.half;
          windows.push_back(w);
          open_window = 0;
        end
        if (e.kind == DEC_PREAB) foreach (open_row[b]) open_row[b] = -1;
        else open_row[e.bank] = -1;
      end
      DEC_RD, DEC_WR: begin
        reserved = e.bank == 0 && open_row[0] == row;
        if (reserved && !open_window) begin
          tb_fail($sformatf("channel %0d PC%0d: %s to the reserved row outside a window", channel,
                            pc, e.kind.name()));
        end else if (reserved) begin
          if (e.col > 1) w.other_cols++;
          else if (e.kind == DEC_WR) w.write_cols[e.col] = 1;
          else w.read_cols[e.col] = 1;
          if (e.kind == DEC_WR) w.writes++;
          else w.reads++;
        end else begin
          if (open_window) w.normal_columns++;
          last_normal = e.half;
          for (int i = windows.size() - 1; i >= 0 && windows[i].first_normal_after < 0; i--)
          windows[i].first_normal_after = e.half;
        end
        if (e.auto_pre) begin
          if (reserved && open_window) begin
            w.close_half = e.half;
            windows.push_back(w);
            open_window = 0;
          end
          open_row[e.bank] = -1;
        end
      end
      default: ;
    endcase
  end
  if (open_window) windows.push_back(w);
  foreach (windows[i])
  foreach (refresh_halves[k])
  if (refresh_halves[k] > windows[i].last_normal_before &&
        (windows[i].first_normal_after < 0 || refresh_halves[k] < windows[i].first_normal_after))
    windows[i].span_refreshes++;
endfunction

function automatic bit in_window(train_window_t windows[$], cmd_entry_t e);
  foreach (windows[i])
  if (e.bank == 0 && e.half > windows[i].act_half &&
        (windows[i].close_half < 0 || e.half < windows[i].close_half))
    return 1;
  return 0;
endfunction

// Every window: two writes and two reads to columns 0 and 1, no normal
// command of the PC inside, at most DESKEW_LENGTH long and DESKEW_GAP apart
function automatic void check_windows(int port, train_window_t windows[$], int length, int gap,
                                      string what, output longint longest,
                                      output longint shortest_gap, output longint longest_span,
                                      input bit check_span = 0);
  longest = 0;
  shortest_gap = -1;
  longest_span = 0;
  foreach (windows[i]) begin
    train_window_t w;
    longint core;
    w = windows[i];
    if (w.close_half < 0) begin
      tb_fail($sformatf("%s: port %0d window at T%0d never closed", what, port, w.act_half / 2));
      continue;
    end
    core = (w.close_half - w.act_half) / HALVES_PER_CYCLE;
    if (core > longest) longest = core;
    if (core > length)
      tb_fail($sformatf(
              "%s: port %0d window at T%0d lasts %0d cycles, DESKEW_LENGTH %0d",
              what,
              port,
              w.act_half / 2,
              core,
              length
              ));
    if (w.writes > 2 || w.reads > 2 || w.other_cols != 0 ||
        (w.writes == 2 && w.write_cols != 2'b11) || (w.reads == 2 && w.read_cols != 2'b11))
      tb_fail($sformatf(
              "%s: port %0d window at T%0d has %0d writes (columns %b) and %0d reads (columns %b), %0d to other columns",
              what,
              port,
              w.act_half / 2,
              w.writes,
              w.write_cols,
              w.reads,
              w.read_cols,
              w.other_cols
              ));
    if (w.normal_columns != 0 || w.normal_acts != 0)
      tb_fail($sformatf(
              "%s: port %0d window at T%0d has %0d normal column commands and %0d normal ACT inside",
              what,
              port,
              w.act_half / 2,
              w.normal_columns,
              w.normal_acts
              ));
    // Under saturated traffic the pause in the PC's host column commands
    // around a window is its hold, unless a refresh took part of it
    if (w.last_normal_before >= 0 && w.first_normal_after >= 0 && w.span_refreshes == 0) begin
      longint span;
      span = (w.first_normal_after - w.last_normal_before) / HALVES_PER_CYCLE;
      if (span > longest_span) longest_span = span;
      if (check_span && span > length + WINDOW_RESTART_CYCLES)
        tb_fail($sformatf(
                "%s: port %0d host column commands pause for %0d cycles around the window at T%0d, DESKEW_LENGTH %0d",
                what,
                port,
                span,
                w.act_half / 2,
                length
                ));
    end
    if (i > 0 && windows[i-1].close_half >= 0) begin
      longint apart;
      apart = (w.act_half - windows[i-1].close_half) / HALVES_PER_CYCLE;
      if (shortest_gap < 0 || apart < shortest_gap) shortest_gap = apart;
      if (apart < gap - WINDOW_SLACK_CYCLES)
        tb_fail($sformatf(
                "%s: port %0d window at T%0d starts %0d cycles after the previous one, DESKEW_GAP %0d",
                what,
                port,
                w.act_half / 2,
                apart,
                gap
                ));
    end
  end
endfunction

// The last window wrote pattern A to column 0 and B to column 1
function automatic void check_pattern_stored(int port, int row, string what);
  logic [BURST_UI*DQ_BITS-1:0] data;
  logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
  logic [BURST_UI*DQ_BITS-1:0] want_data;
  logic [BURST_UI-1:0][ECC_BITS-1:0] want_ecc;
  for (int col = 0; col < 2; col++) begin
    channels[port/2].read_burst(port % 2, 0, row, col, data, ecc);
    deskew_pattern(col == 1, want_data, want_ecc);
    if (data !== want_data || ecc !== want_ecc)
      tb_fail($sformatf(
              "%s: port %0d reserved row column %0d holds %h / %h, want pattern %s",
              what,
              port,
              col,
              data,
              ecc,
              col == 1 ? "B" : "A"
              ));
  end
endfunction

// Writes and reads over the first lines of a port, submitted together so that
// the reads are still queued when a training request follows
function automatic void queue_lines(int port, int lines, ref axi_burst reads[$]);
  for (int n = 0; n < lines; n++)
  masters[port].submit(make_burst(port, 1, n % 4, AXI_ADDR_BITS'(n * LINE_BYTES), 0));
  for (int n = 0; n < lines; n++) begin
    axi_burst b;
    b = make_burst(port, 0, 4 + n % 4, AXI_ADDR_BITS'(n * LINE_BYTES), 0);
    masters[port].submit(b);
    reads.push_back(b);
  end
endfunction

// Reads of a port that completed after a given cycle
function automatic int reads_done_after(axi_burst reads[$], int port, longint after);
  int count;
  count = 0;
  foreach (reads[k]) if (reads[k].port == port && reads[k].t_done > after) count++;
  return count;
endfunction

// ---------------------------------------------------------------------------
// WDQS-to-CK alignment

// One alignment on every channel at once. Expected codes come from the edges;
// a PC with no edge keeps the code it had. With traffic, reads are queued
// just before the request and must finish after the mode.
task automatic wdqs_round(wdqs_sweep_t sweep, int edges[MAX_PORTS], bit traffic,
                          bit repeat_request, string what);
  int start[NUM_CHANNELS];
  int old_code[NUM_PORTS];
  int want[NUM_PORTS];
  int derr_before;
  int fail_before;
  int failures;
  bit [31:0] status;
  bit [31:0] fail_bits;
  axi_burst reads[$];

  for (int p = 0; p < NUM_PORTS; p++) begin
    bit [31:0] value;
    apb.read(reg_port(p, PORT_PHY_WDQS), value);
    old_code[p] = int'(value[7:0]);
    channels[p/2].set_wdqs_edge(p % 2, edges[p]);
    want[p] = wdqs_expected(edges[p], sweep);
  end
  foreach (channels[c]) begin
    channels[c].wdqs_count_clear();
    start[c] = decoders[c].log.size();
  end
  set_wdqs_sweep(sweep);
  err_count(EVT_DERR, derr_before);
  err_count(EVT_TRAIN_FAIL, fail_before);
  if (traffic) foreach (masters[p]) queue_lines(p, 24, reads);

  apb.write(REG_TRAIN_CTRL, all_channels_mask());
  if (repeat_request) begin
    foreach (channels[c]) wait_wdqs_running(c, 5000, what);
    apb.write(REG_TRAIN_CTRL, all_channels_mask());
  end
  wait_train_idle(200_000, what);
  wait_idle(50_000, what);

  // Codes and status
  failures  = 0;
  fail_bits = '0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (want[p] < 0) begin
      failures++;
      fail_bits[TRAIN_WDQS_FAIL_SHIFT+p] = 1;
      check_wdqs_code(p, old_code[p], what);
    end else begin
      check_wdqs_code(p, want[p], what);
    end
  end
  apb.read(REG_TRAIN_STATUS, status);
  if (status != fail_bits)
    tb_fail($sformatf("%s: TRAIN_STATUS %h, want %h", what, status, fail_bits));
  check_derr_quiet(derr_before, what);
  if (failures == 0) check_train_event(fail_before, 0, -1, 0, 0, -1, what);

  // The mode on the pins of every channel
  foreach (channels[c]) begin
    longint set_half[$];
    longint clear_half[$];
    int refreshes[2];
    int other_mrs;
    wdqs_mode_spans(c, start[c], set_half, clear_half);
    if (set_half.size() != 1 || clear_half.size() != 1) begin
      tb_fail($sformatf(
              "%s: channel %0d entered WDQS-to-CK mode %0d times and left it %0d times",
              what,
              c,
              set_half.size(),
              clear_half.size()
              ));
      continue;
    end
    if (channels[c].mr_value(8)[3]) tb_fail($sformatf("%s: channel %0d MR8 OP3 still set", what, c));
    check_mode_commands(c, set_half[0], clear_half[0], refreshes, other_mrs);
    for (int pc = 0; pc < 2; pc++) begin
      int p;
      p = 2 * c + pc;
      check_wdqs_pulses(c, pc, set_half[0], clear_half[0], what);
      if (traffic && reads_done_after(reads, p, set_half[0] / HALVES_PER_CYCLE) == 0)
        tb_fail($sformatf("%s: no read of port %0d was held across the mode", what, p));
    end
    $display("tb_hbmc: %s, channel %0d: mode T%0d to T%0d, %0d and %0d WDQS pulses, REF %0d/%0d",
             what, c, set_half[0] / 2, clear_half[0] / 2, channels[c].wdqs_pulse_count(0),
             channels[c].wdqs_pulse_count(1), refreshes[0], refreshes[1]);
  end
endtask

// WDQS runs in whole cycles, only inside the mode and only after tMOD, at
// least eight pulses, an even count
function automatic void check_wdqs_pulses(int channel, int pc, longint set_half,
                                          longint clear_half, string what);
  longint pulses;
  longint first;
  longint last;
  pulses = channels[channel].wdqs_pulse_count(pc);
  first  = channels[channel].wdqs_first_run(pc);
  last   = channels[channel].wdqs_last_run(pc);
  if (pulses < 8 || pulses % 2 != 0)
    tb_fail($sformatf("%s: channel %0d PC%0d gave %0d WDQS pulses", what, channel, pc, pulses));
  if (channels[channel].wdqs_split_count(pc) != 0)
    tb_fail($sformatf(
            "%s: channel %0d PC%0d ran WDQS in %0d partial cycles",
            what,
            channel,
            pc,
            channels[channel].wdqs_split_count(pc)
            ));
  if (channels[channel].wdqs_stray_count(pc) != 0)
    tb_fail($sformatf(
            "%s: channel %0d PC%0d ran WDQS for %0d CK outside WDQS-to-CK mode",
            what,
            channel,
            pc,
            channels[channel].wdqs_stray_count(pc)
            ));
  if (pulses > 0 && first < set_half + 2 * longint'(channel_timing[channel].mod))
    tb_fail($sformatf(
            "%s: channel %0d PC%0d WDQS starts at T%0d, within tMOD of the MR8 write at T%0d",
            what,
            channel,
            pc,
            first / 2,
            set_half / 2
            ));
  if (pulses > 0 && last >= clear_half)
    tb_fail($sformatf(
            "%s: channel %0d PC%0d WDQS still runs at T%0d, MR8 cleared at T%0d",
            what,
            channel,
            pc,
            last / 2,
            clear_half / 2
            ));
endfunction

task automatic check_derr_quiet(int derr_before, string what);
  int derr_after;
  err_count(EVT_DERR, derr_after);
  if (derr_after != derr_before)
    tb_fail($sformatf(
            "%s: %0d DERR events logged during WDQS-to-CK training", what, derr_after - derr_before
            ));
endtask

// Several edges and sweeps on every channel and PC, traffic queued around
// them, and a second request while the first runs
task automatic test_train_wdqs();
  wdqs_sweep_t sweep;
  int edges[MAX_PORTS];
  train_model_setup();
  reset_dut();
  init_zeroed(4096);

  // Step 1 over the whole range, a repeated request dropped
  sweep = '{low: 0, high: 255, step: 1, settle: 4, samples: 4};
  foreach (edges[p]) edges[p] = 20 + 29 * p;
  wdqs_round(sweep, edges, 1, 1, "step 1");

  // Step 3 from 5, edges on and off the grid
  sweep = '{low: 5, high: 200, step: 3, settle: 6, samples: 2};
  foreach (edges[p]) edges[p] = 7 + 23 * p + p % 3;
  wdqs_round(sweep, edges, 1, 0, "step 3");

  // Step 15 up to 255, where the next code would wrap; SAMPLES 0 is one cycle
  sweep = '{low: 0, high: 255, step: 15, settle: 8, samples: 0};
  foreach (edges[p]) edges[p] = (p % 4 == 0) ? 255 : (p % 4 == 1) ? 241 : (p % 4 == 2) ? 1 : 30 + p;
  wdqs_round(sweep, edges, 1, 0, "step 15");

  // Edge just above LOW, at HIGH and one STEP below HIGH
  sweep = '{low: 40, high: 90, step: 5, settle: 4, samples: 4};
  foreach (edges[p]) edges[p] = (p % 3 == 0) ? 41 : (p % 3 == 1) ? 90 : 86;
  wdqs_round(sweep, edges, 0, 0, "edges at the ends");

  // Traffic runs normally afterwards
  random_traffic(40, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000);
endtask

// A sweep over several tREFI in REFpb mode: refresh keeps every obligation
task automatic test_train_wdqs_long();
  wdqs_sweep_t sweep;
  int edges[MAX_PORTS];
  int refi_cycles;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  apb.write(REG_REFRESH, 32'h40 | REFRESH_PER_BANK);
  refi_cycles = standard_timing().refi / CK_PER_CYCLE;
  sweep = '{low: 0, high: 255, step: 1, settle: 40, samples: 40};
  foreach (edges[p]) edges[p] = 250 - p;
  train_worst_debt = 0;
  wdqs_round(sweep, edges, 1, 0, "long sweep");
  foreach (channels[c]) begin
    longint set_half[$];
    longint clear_half[$];
    int refreshes[2];
    int other_mrs;
    longint mode_cycles;
    wdqs_mode_spans(c, 0, set_half, clear_half);
    if (set_half.size() == 0 || clear_half.size() == 0) continue;
    mode_cycles = (clear_half[0] - set_half[0]) / HALVES_PER_CYCLE;
    check_mode_commands(c, set_half[0], clear_half[0], refreshes, other_mrs);
    if (mode_cycles < 3 * refi_cycles)
      tb_fail($sformatf("channel %0d mode lasted only %0d cycles", c, mode_cycles));
    for (int pc = 0; pc < 2; pc++)
    if (refreshes[pc] == 0)
      tb_fail($sformatf("channel %0d PC%0d: no refresh in %0d cycles of WDQS-to-CK mode", c, pc,
                        mode_cycles));
  end
  $display("tb_hbmc: largest refresh debt during the long sweep %0d", train_worst_debt);
  if (train_worst_debt > 8) tb_fail($sformatf("refresh debt reached %0d", train_worst_debt));
endtask

// Edges above HIGH, at or below LOW and past 255 keep the old code, set
// WDQS_FAIL, log TRAIN_FAIL and raise the interrupt; a later good alignment
// clears WDQS_FAIL
task automatic test_train_wdqs_fail();
  wdqs_sweep_t sweep;
  int edges[MAX_PORTS];
  int fail_before;
  int failing;
  bit [31:0] value;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  for (int p = 0; p < NUM_PORTS; p++) apb.write(reg_port(p, PORT_PHY_WDQS), 32'h40 + p);
  apb.write(REG_IRQ_ENABLE, 32'(1) << EVT_TRAIN_FAIL);

  // Only the last PC fails, its edge above HIGH: LAST names it
  sweep = '{low: 16, high: 200, step: 8, settle: 4, samples: 4};
  foreach (edges[p]) edges[p] = 100;
  edges[NUM_PORTS-1] = 201;
  err_count(EVT_TRAIN_FAIL, fail_before);
  wdqs_round(sweep, edges, 0, 0, "edge above HIGH");
  check_train_event(fail_before, 1, NUM_CHANNELS - 1, 1, TRAIN_KIND_WDQS, 0, "edge above HIGH");
  if (!irq) tb_fail("irq low after a failed alignment with TRAIN_FAIL enabled");
  apb.write(REG_IRQ_STATUS, 32'(1) << EVT_TRAIN_FAIL);
  repeat (2) @(posedge clk);
  if (irq) tb_fail("irq still high after TRAIN_FAIL status was cleared");

  // Edge past the last code with HIGH 255, edge at LOW, edge below LOW
  sweep = '{low: 0, high: 255, step: 15, settle: 4, samples: 4};
  failing = 0;
  foreach (edges[p]) begin
    case (p % 4)
      0: edges[p] = 256;
      1: edges[p] = 0;
      2: edges[p] = 90;
      default: edges[p] = 0;
    endcase
  end
  if (NUM_PORTS > 2) begin
    sweep.low = 10;
    edges[1] = 10;
    edges[3] = 4;
  end
  for (int p = 0; p < NUM_PORTS; p++) if (wdqs_expected(edges[p], sweep) < 0) failing++;
  err_count(EVT_TRAIN_FAIL, fail_before);
  wdqs_round(sweep, edges, 0, 0, "no edge");
  check_train_event(fail_before, failing, -1, 0, TRAIN_KIND_WDQS, -1, "no edge");
  apb.read(reg_err_last(EVT_TRAIN_FAIL), value);
  if (int'(value[2:1]) != TRAIN_KIND_WDQS)
    tb_fail($sformatf("TRAIN_FAIL LAST %h does not name an alignment", value));
  if (!irq) tb_fail("irq low after the second failed alignment");

  // A good alignment clears the failure bits
  sweep = '{low: 0, high: 255, step: 1, settle: 4, samples: 4};
  foreach (edges[p]) edges[p] = 77;
  wdqs_round(sweep, edges, 1, 0, "recovery");
endtask

// Alignment from any start code. The channel models repeat their phase
// detector every 80 codes, so half a CK is 40 codes, and WDQS_SWEEP.LOW is
// 100 on every PC. +START places each PC's edge around LOW:
//   early     LOW on the Early side of the edge
//   late      LOW just above the edge, on its Late side
//   opposite  LOW just below the Late-to-Early transition, half a CK above
//             the edge
//   edge      LOW exactly at the edge
//   noise     LOW on the Early side, DERR noisy within 3 codes of every
//             transition, each trained code within one STEP of our own
//   none      HIGH 130, so most PCs see only Late or only Early codes and
//             fail, except one PC of the large build with its edge inside
//   reset     as late, with a reset in the middle of the sweep first
// A sweep that meets a Late code first must step on until it sees Early,
// then stop at the first Late code after it.
localparam int WDQS_HALF_CK_CODES = 40;
localparam int WDQS_START_LOW = 100;

task automatic test_train_wdqs_start();
  string start;
  wdqs_sweep_t sweep;
  int edges[MAX_PORTS];
  int fail_before;
  int failing;
  int noise_width;
  axi_burst reads[$];
  if (!$value$plusargs("START=%s", start)) start = "early";
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  for (int p = 0; p < NUM_PORTS; p++) apb.write(reg_port(p, PORT_PHY_WDQS), 32'h40 + p);
  apb.write(REG_IRQ_ENABLE, 32'(1) << EVT_TRAIN_FAIL);
  noise_width = (start == "noise") ? 3 : 0;
  set_wdqs_phase(WDQS_HALF_CK_CODES, noise_width, 25);
  sweep = '{low: WDQS_START_LOW, high: 255, step: 3, settle: 8, samples: 4};

  foreach (edges[p]) begin
    case (start)
      "early": edges[p] = WDQS_START_LOW + 10 + 3 * p;
      "late", "reset": edges[p] = WDQS_START_LOW - 2 - p;
      "opposite": edges[p] = WDQS_START_LOW - WDQS_HALF_CK_CODES + 1 + p % 3;
      "edge": edges[p] = WDQS_START_LOW;
      "noise": edges[p] = WDQS_START_LOW + 20 + 2 * p;
      "none": edges[p] = (p == 2) ? WDQS_START_LOW + 15 :
          (p % 2 == 0) ? WDQS_START_LOW - 2 : WDQS_START_LOW + WDQS_HALF_CK_CODES;
      default: $fatal(1, "unknown +START=%s", start);
    endcase
  end
  if (start == "noise") begin
    sweep.samples = 8;
    wdqs_tolerance = sweep.step;
  end
  if (start == "none") sweep.high = WDQS_START_LOW + 30;

  for (int p = 0; p < NUM_PORTS; p++)
  $display("tb_hbmc: start %s, port %0d: edge %0d, LOW %0d, HIGH %0d, STEP %0d, our sweep stops at %0d",
           start, p, edges[p], sweep.low, sweep.high, sweep.step, wdqs_expected(edges[p], sweep));

  // Reset while the sweeps walk through the Late codes
  if (start == "reset") begin
    set_wdqs_sweep(sweep);
    for (int p = 0; p < NUM_PORTS; p++) channels[p/2].set_wdqs_edge(p % 2, edges[p]);
    foreach (masters[p]) queue_lines(p, 16, reads);
    apb.write(REG_TRAIN_CTRL, all_channels_mask());
    foreach (channels[c]) wait_wdqs_running(c, 5000, "reset in a sweep from the Late side");
    repeat ($urandom_range(120, 20)) @(posedge clk);
    train_reset_with_access("reset in a sweep from the Late side");
    apb.write(REG_IRQ_ENABLE, 32'(1) << EVT_TRAIN_FAIL);
  end

  failing = 0;
  for (int p = 0; p < NUM_PORTS; p++) if (wdqs_expected(edges[p], sweep) < 0) failing++;
  err_count(EVT_TRAIN_FAIL, fail_before);
  wdqs_round(sweep, edges, start != "none", 0, {"start ", start});
  check_train_event(fail_before, failing, -1, 0, TRAIN_KIND_WDQS, 0, {"start ", start});
  if (failing != 0) begin
    bit [31:0] last;
    apb.read(reg_err_last(EVT_TRAIN_FAIL), last);
    if (int'(last[2:1]) != TRAIN_KIND_WDQS || last[13:8] != 0)
      tb_fail($sformatf("start %s: TRAIN_FAIL LAST %h, want KIND 1 and GROUPS 0", start, last));
  end
  if (failing != 0 && !irq) tb_fail("irq low after a failed alignment with TRAIN_FAIL enabled");
  if (failing == 0 && irq) tb_fail("irq high after an alignment without failure");
  wdqs_tolerance = 0;

  // Every trained code lies within one STEP of an Early-to-Late edge, which
  // repeats every 2 x WDQS_HALF_CK_CODES
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit [31:0] value;
    int offset;
    apb.read(reg_port(p, PORT_PHY_WDQS), value);
    offset = ((int'(value[7:0]) - edges[p]) % (2 * WDQS_HALF_CK_CODES) + 2 * WDQS_HALF_CK_CODES) %
        (2 * WDQS_HALF_CK_CODES);
    if (offset > WDQS_HALF_CK_CODES) offset -= 2 * WDQS_HALF_CK_CODES;
    $display("tb_hbmc: start %s, port %0d: trained code %0d, %0d from an edge, our sweep %0d",
             start, p, value[7:0], offset, wdqs_expected(edges[p], sweep));
    if (wdqs_expected(edges[p], sweep) >= 0 && (offset < -sweep.step || offset > sweep.step))
      tb_fail($sformatf("start %s: port %0d trained to %0d, %0d codes from the nearest edge",
                        start, p, value[7:0], offset));
  end

  // Traffic runs normally afterwards, on memory the reference model still knows
  if (start != "reset") begin
    random_traffic(20, 0, 4096 * LINE_BYTES, 50, 8, 4);
    wait_idle(100_000);
  end
endtask

// ---------------------------------------------------------------------------
// Deskew

// One sweep on the ports of a mask, each with its own eyes. Expected codes,
// failed groups and the number of windows come from our own sweep.
task automatic deskew_round(bit [31:0] ports, deskew_sweep_t sweep,
                            group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS], int length, int gap,
                            bit count_windows, string what);
  int start[NUM_CHANNELS];
  deskew_result_t want[NUM_PORTS];
  int fail_before;
  int failing_ports;
  int last_failing;
  bit [31:0] status;
  bit [31:0] want_status;

  for (int p = 0; p < NUM_PORTS; p++) begin
    int write_code[DESKEW_GROUPS];
    int read_code[DESKEW_GROUPS];
    if (!ports[p]) continue;
    read_deskew_codes(p, write_code, read_code);
    set_port_eyes(p, eyes[p]);
    want[p] = deskew_expected(eyes[p], write_code, read_code, sweep);
  end
  foreach (channels[c]) start[c] = decoders[c].log.size();
  set_deskew_sweep(sweep, length, gap);
  err_count(EVT_TRAIN_FAIL, fail_before);
  apb.write(REG_TRAIN_CTRL, ports << TRAIN_DESKEW_REQ_SHIFT);
  wait_train_idle(2_000_000, what);

  failing_ports = 0;
  last_failing = -1;
  want_status = '0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    train_window_t windows[$];
    longint longest;
    longint shortest_gap;
    longint longest_span;
    if (!ports[p]) continue;
    check_deskew_codes(p, want[p], what);
    if (want[p].failed != 0) begin
      failing_ports++;
      last_failing = p;
      want_status[TRAIN_DESKEW_FAIL_SHIFT+p] = 1;
    end
    find_windows(p / 2, p % 2, TRAIN_ROW, start[p/2], windows);
    check_windows(p, windows, length, gap, what, longest, shortest_gap, longest_span);
    if (count_windows && windows.size() != want[p].windows)
      tb_fail($sformatf(
              "%s: port %0d used %0d windows, the sweep takes %0d",
              what,
              p,
              windows.size(),
              want[p].windows
              ));
    if (want[p].failed == 0) check_pattern_stored(p, TRAIN_ROW, what);
    $display("tb_hbmc: %s, port %0d: %0d windows, longest %0d cycles, shortest gap %0d, failed groups %b",
             what, p, windows.size(), longest, shortest_gap, want[p].failed);
  end
  apb.read(REG_TRAIN_STATUS, status);
  if ((status & ~(32'hFF << TRAIN_WDQS_FAIL_SHIFT)) != want_status)
    tb_fail($sformatf("%s: TRAIN_STATUS %h, want %h", what, status, want_status));
  if (failing_ports == 1)
    check_train_event(fail_before, 1, last_failing / 2, last_failing % 2, -1,
                      int'(want[last_failing].failed), what);
  else check_train_event(fail_before, failing_ports, -1, 0, -1, -1, what);
endtask

// The write response comes before the data reaches the device, so a test
// that moves the eyes after its writes first waits here for every PC to see
// its WR bursts since the log indices in start. A channel whose index is
// negative is not waited for. The data follows the last WR by WL and the PHY
// pipeline, which 64 cycles cover.
task automatic wait_write_bursts(int start[NUM_CHANNELS], int bursts, string what);
  int waited;
  bit short;
  waited = 0;
  do begin
    short = 0;
    foreach (channels[c])
    for (int pc = 0; pc < 2; pc++) begin
      int seen = 0;
      if (start[c] < 0) continue;
      for (int k = start[c]; k < decoders[c].log.size(); k++)
      if (decoders[c].log[k].kind == DEC_WR && decoders[c].log[k].pc == pc) seen++;
      if (seen < bursts) short = 1;
    end
    if (short) begin
      repeat (16) @(posedge clk);
      waited += 16;
    end
  end while (short && waited < 100_000);
  if (short) tb_fail($sformatf("%s: fewer than %0d WR bursts per PC after %0d cycles", what, bursts,
                               waited));
  repeat (64) @(posedge clk);
endtask

function automatic void same_eyes(ref group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS],
                                  input group_eye_t eye);
  foreach (eyes[p, g]) eyes[p][g] = eye;
endfunction

// +DBI gives MR0's DBI bits for a test (1 read, 2 write, 3 both), set on
// every channel by an update before training
task automatic deskew_dbi_setup(output bit [7:0] mr0);
  int dbi;
  dbi = 0;
  void'($value$plusargs("DBI=%d", dbi));
  mr0 = 8'(dbi) & (MR0_READ_DBI | MR0_WRITE_DBI);
  deskew_write_dbi = mr0[1];
  deskew_read_dbi = mr0[0];
  if (mr0 == 0) return;
  // An off-eye read must stay wrong after DBI decode
  if (mr0[0]) foreach (channels[c]) channels[c].set_read_eye_stuck(1);
  for (int c = 0; c < NUM_CHANNELS; c++) update_channel(c, standard_timing(), mr0);
  $display("tb_hbmc: MR0 %h on every channel: read DBI %0d, write DBI %0d", mr0, mr0[0], mr0[1]);
endtask

// Training must leave DBI on: no MRS clears a DBI bit of MR0 after a log index
function automatic void check_dbi_kept(int start[NUM_CHANNELS], bit [7:0] mr0, string what);
  foreach (channels[c]) begin
    if ((channels[c].mr_value(0) & mr0) != mr0)
      tb_fail($sformatf("%s: channel %0d MR0 is %h, DBI bits %h were set", what, c,
                        channels[c].mr_value(0), mr0));
    for (int k = start[c]; k < decoders[c].log.size(); k++)
    if (decoders[c].log[k].kind == DEC_MRS && decoders[c].log[k].mr_addr == 0 &&
          (8'(decoders[c].log[k].mr_op) & mr0) != mr0)
      tb_fail($sformatf("%s: channel %0d MRS MR0 %h at T%0d turns DBI off", what, c,
                        decoders[c].log[k].mr_op, decoders[c].log[k].half / 2));
  end
endfunction

// Write eye 10..30 and read eye 24..50 from codes 0: pair (16, 32), then
// write 20 and read 37, not the centre of the overlap
// With +DBI the same sweep runs with read DBI, write DBI or both on. Each
// direction with DBI on sweeps the range twice, so the 136 windows become
// 200 with one of them and 264 with both (specification, Training, Deskew
// sweep).
task automatic test_train_deskew_example();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  deskew_result_t check;
  int zero[DESKEW_GROUPS];
  int start[NUM_CHANNELS];
  bit [7:0] mr0;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  deskew_dbi_setup(mr0);
  foreach (channels[c]) start[c] = decoders[c].log.size();
  write_random_lines(4096);
  wait_write_bursts(start, 2 * 4096, "writes of random lines");
  foreach (channels[c]) start[c] = decoders[c].log.size();
  for (int p = 0; p < NUM_PORTS; p++) enable_train_row(p, TRAIN_ROW);
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  foreach (zero[g]) zero[g] = 0;
  check = deskew_expected(eyes[0], zero, zero, sweep);
  if (check.write_code[0] != 20 || check.read_code[0] != 37)
    tb_fail($sformatf("own sweep gives %0d and %0d for the example", check.write_code[0],
                      check.read_code[0]));
  deskew_round(all_ports_mask(), sweep, eyes, 256, 16, 1, "example eyes");

  // Data with the trained codes
  random_traffic(40, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000);
  if (mr0 != 0) check_dbi_kept(start, mr0, "example eyes");
endtask

// Read and write DBI on, and DBI0 of every PC, which follows the codes of
// T2, skewed apart from its group: its write eye is 20 to 45 and its read eye
// 40 to 70, against 10 to 30 and 24 to 50 on every group. T3 to T5 carry no
// skewed pin and must train to 20 and 37 as in the example. T2 must either
// fail and keep its codes, or train inside both its own eyes and the pin's.
// T0 and T1 share byte 0 with the pin, so each either fails or trains inside
// its own eyes. A group that failed keeps the codes 0 it started from, and
// DESKEW_FAIL of the port is set exactly when some group failed.
task automatic test_train_deskew_dbi_pin();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  group_eye_t eye;
  group_eye_t pin_eye;
  deskew_sweep_t sweep;
  int zero[DESKEW_GROUPS];
  int start[NUM_CHANNELS];
  int fail_before;
  int failed_ports;
  bit [31:0] status;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    update_channel(c, standard_timing(), MR0_READ_DBI | MR0_WRITE_DBI);
    channels[c].set_read_eye_stuck(1);
  end
  foreach (channels[c]) start[c] = decoders[c].log.size();
  eye = make_eye(10, 30, 24, 50);
  pin_eye = make_eye(20, 45, 40, 70);
  same_eyes(eyes, eye);
  foreach (zero[g]) zero[g] = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    enable_train_row(p, TRAIN_ROW);
    set_port_eyes(p, eyes[p]);
    write_deskew_codes(p, zero, zero);
    channels[p/2].set_dbi_eye(p % 2, 0, pin_eye.write_low, pin_eye.write_high,
                              pin_eye.read_low, pin_eye.read_high);
  end
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  set_deskew_sweep(sweep, 256, 16);
  err_count(EVT_TRAIN_FAIL, fail_before);
  apb.write(REG_TRAIN_CTRL, all_ports_mask() << TRAIN_DESKEW_REQ_SHIFT);
  wait_train_idle(2_000_000, "DBI pin skew");

  apb.read(REG_TRAIN_STATUS, status);
  failed_ports = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    int write_code[DESKEW_GROUPS];
    int read_code[DESKEW_GROUPS];
    bit any_failed;
    read_deskew_codes(p, write_code, read_code);
    any_failed = 0;
    for (int g = 0; g < DESKEW_GROUPS; g++) begin
      bit kept;
      kept = write_code[g] == 0 && read_code[g] == 0;
      $display("tb_hbmc: DBI pin skew, port %0d T%0d: write %0d read %0d%s", p, g, write_code[g],
               read_code[g], kept ? ", failed" : "");
      if (kept) begin
        any_failed = 1;
        if (g >= 3)
          tb_fail($sformatf("DBI pin skew: port %0d T%0d, which has no skewed pin, failed", p, g));
        continue;
      end
      if (g >= 3 && (write_code[g] != 20 || read_code[g] != 37))
        tb_fail($sformatf("DBI pin skew: port %0d T%0d trained to %0d and %0d, want 20 and 37", p,
                          g, write_code[g], read_code[g]));
      if (!eye_pass(eye, write_code[g], read_code[g]))
        tb_fail($sformatf("DBI pin skew: port %0d T%0d passed at %0d and %0d, outside its eyes", p,
                          g, write_code[g], read_code[g]));
      if (g == 2 && !eye_pass(pin_eye, write_code[g], read_code[g]))
        tb_fail($sformatf("DBI pin skew: port %0d T2 passed at %0d and %0d, outside the eyes of its DBI0 pin",
                          p, write_code[g], read_code[g]));
    end
    if (any_failed) failed_ports++;
    if (status[TRAIN_DESKEW_FAIL_SHIFT+p] != any_failed)
      tb_fail($sformatf("DBI pin skew: port %0d DESKEW_FAIL %0d, failed groups %0d", p,
                        status[TRAIN_DESKEW_FAIL_SHIFT+p], any_failed));
  end
  if (failed_ports != 0) begin
    int count;
    err_count(EVT_TRAIN_FAIL, count);
    if (count == fail_before) tb_fail("DBI pin skew: a group failed and no TRAIN_FAIL was logged");
  end
  check_dbi_kept(start, MR0_READ_DBI | MR0_WRITE_DBI, "DBI pin skew");
  foreach (channels[c]) channels[c].clear_dbi_eyes();
endtask

// Different eyes on every group and port, most of them off the start codes,
// then a second sweep up to 255 from the trained codes
task automatic test_train_deskew_groups();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  for (int p = 0; p < NUM_PORTS; p++) enable_train_row(p, TRAIN_ROW);

  sweep = '{low: 2, high: 61, step: 3, coarse: 12};
  foreach (eyes[p, g]) begin
    int write_low;
    int read_low;
    write_low = $urandom_range(30);
    read_low  = $urandom_range(30);
    eyes[p][g] = make_eye(write_low, write_low + $urandom_range(28, 12), read_low,
                          read_low + $urandom_range(28, 12));
  end
  eyes[0][0] = make_eye(0, 20, 0, 20);
  deskew_round(all_ports_mask(), sweep, eyes, 256, 8, 1, "grid 12");

  sweep = '{low: 0, high: 255, step: 15, coarse: 64};
  foreach (eyes[p, g]) begin
    int write_low;
    int read_low;
    write_low = $urandom_range(180, 60);
    read_low  = $urandom_range(180, 60);
    eyes[p][g] = make_eye(write_low, write_low + $urandom_range(75, 64), read_low,
                          read_low + $urandom_range(75, 64));
  end
  eyes[NUM_PORTS-1][5] = make_eye(190, 255, 190, 255);
  deskew_round(all_ports_mask(), sweep, eyes, 256, 8, 1, "up to 255");

  // Eyes of one and two codes, on the coarse grid
  sweep = '{low: 4, high: 40, step: 1, coarse: 8};
  foreach (eyes[p, g]) eyes[p][g] = make_eye(20, 20 + g % 2, 28 - g % 2, 28);
  deskew_round(all_ports_mask(), sweep, eyes, 256, 8, 1, "narrow eyes");
  same_eyes(eyes, make_eye(0, 255, 0, 255));
  for (int p = 0; p < NUM_PORTS; p++) set_port_eyes(p, eyes[p]);

  random_traffic(40, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000);
endtask

// A closed eye, a port without a reserved row, windows too short to finish,
// and a sweep with write DBI on
task automatic test_train_deskew_fail();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  int old_write[DESKEW_GROUPS];
  int old_read[DESKEW_GROUPS];
  int fail_before;
  int start;
  int acts;
  bit [31:0] status;
  deskew_result_t unchanged;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  apb.write(REG_IRQ_ENABLE, 32'(1) << EVT_TRAIN_FAIL);
  for (int p = 0; p < NUM_PORTS; p++) begin
    foreach (old_write[g]) begin
      old_write[g] = 3 + g;
      old_read[g]  = 9 + g;
    end
    write_deskew_codes(p, old_write, old_read);
    enable_train_row(p, TRAIN_ROW);
  end

  // Write eye of T3 closed on port 0: T3 keeps its codes, the others train
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  eyes[0][3] = make_eye(200, 100, 24, 50);
  sweep = '{low: 0, high: 63, step: 2, coarse: 16};
  deskew_round(32'h1, sweep, eyes, 256, 8, 1, "closed eye");
  if (!irq) tb_fail("irq low after a failed deskew sweep with TRAIN_FAIL enabled");
  apb.write(REG_IRQ_STATUS, 32'(1) << EVT_TRAIN_FAIL);

  // Read eye of T5 closed on the last port as well as T1 on port 0
  eyes[0][3] = make_eye(10, 30, 24, 50);
  eyes[0][1] = make_eye(10, 30, 60, 40);
  eyes[NUM_PORTS-1][5] = make_eye(10, 30, 70, 69);
  deskew_round(32'h1 | (32'h1 << (NUM_PORTS - 1)), sweep, eyes, 256, 8, 1, "closed read eyes");

  // No reserved row on port 1: TRAIN_FAIL with no groups, nothing on the pins
  enable_train_row(1, TRAIN_ROW, 0);
  read_deskew_codes(1, unchanged.write_code, unchanged.read_code);
  start = decoders[0].log.size();
  err_count(EVT_TRAIN_FAIL, fail_before);
  apb.write(REG_TRAIN_CTRL, 32'h2 << TRAIN_DESKEW_REQ_SHIFT);
  repeat (400) @(posedge clk);
  check_train_event(fail_before, 1, 0, 1, -1, 0, "no reserved row");
  check_deskew_codes(1, unchanged, "no reserved row");
  for (int k = start; k < decoders[0].log.size(); k++)
  if (decoders[0].log[k].pc == 1 && decoders[0].log[k].kind inside {DEC_RD, DEC_WR, DEC_ACT})
    tb_fail($sformatf("no reserved row: %s on PC1", decoders[0].log[k].kind.name()));
  enable_train_row(1, TRAIN_ROW);

  // Windows of 20 cycles cannot hold a write and a read: four aborted windows
  // fail every group of port 1 and keep its codes. A window may give up
  // before its ACT, so we count at most four.
  start = decoders[0].log.size();
  err_count(EVT_TRAIN_FAIL, fail_before);
  set_deskew_sweep(sweep, 20, 8);
  apb.write(REG_TRAIN_CTRL, 32'h2 << TRAIN_DESKEW_REQ_SHIFT);
  wait_train_idle(200_000, "aborted windows");
  check_deskew_codes(1, unchanged, "aborted windows");
  check_train_event(fail_before, 1, 0, 1, -1, 6'h3F, "aborted windows");
  apb.read(REG_TRAIN_STATUS, status);
  if (!status[TRAIN_DESKEW_FAIL_SHIFT+1])
    tb_fail($sformatf("aborted windows: TRAIN_STATUS %h lacks DESKEW_FAIL of port 1", status));
  acts = 0;
  for (int k = start; k < decoders[0].log.size(); k++)
  if (decoders[0].log[k].kind == DEC_ACT && decoders[0].log[k].pc == 1 &&
        decoders[0].log[k].bank == 0 && int'(decoders[0].log[k].row) == TRAIN_ROW)
    acts++;
  $display("tb_hbmc: aborted windows: %0d reserved-row ACT before the sweep failed", acts);
  if (acts > 4) tb_fail($sformatf("aborted windows: %0d windows before failing, want 4", acts));

  // With write DBI on, T1 of port 0 and T5 of the last port still fail on
  // their closed read eyes. T5 there has no pair, so it holds its start codes,
  // which lie off its write eye, while T3 and T4 are swept, and its DBI pins
  // fail them too (specification, Training, Deskew sweep). Every port sweeps,
  // so that TRAIN_STATUS holds no failure of an earlier round.
  foreach (channels[c]) update_channel(c, standard_timing(), 8'h02);
  deskew_write_dbi = 1;
  deskew_round((32'h1 << NUM_PORTS) - 1, sweep, eyes, 256, 8, 1, "write DBI on");
  deskew_write_dbi = 0;
  foreach (channels[c]) update_channel(c, standard_timing(), 8'h00);

  // Host traffic with open eyes, since the closed groups kept codes off them
  same_eyes(eyes, make_eye(0, 255, 0, 255));
  for (int p = 0; p < NUM_PORTS; p++) set_port_eyes(p, eyes[p]);
  random_traffic(20, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000);
endtask

// Keeps every port's queues full of random 64 B reads and writes for a while
// and returns lines per cycle of each port
task automatic run_saturated(int cycles, int span_lines, output real rate[NUM_PORTS]);
  int start[NUM_PORTS];
  foreach (masters[p]) start[p] = masters[p].beats_read + masters[p].writes_done;
  for (int t = 0; t < cycles; t += 20) begin
    foreach (masters[p])
    while (masters[p].in_flight() < 160)
    masters[p].submit(
        make_burst(
        p, $urandom_range(1), $urandom_range(7), AXI_ADDR_BITS'($urandom_range(span_lines - 1) * LINE_BYTES), 0
    ));
    repeat (20) @(posedge clk);
  end
  foreach (masters[p])
  rate[p] = real'(masters[p].beats_read + masters[p].writes_done - start[p]) / real'(cycles);
endtask

// Longest wait from the release of one window to the ACT of the next under
// saturated traffic, in cycles. The next hold starts within the larger of
// DESKEW_GAP and the queue's line bound beside the other queue plus the
// reopen of bank 0 and 3 cycles, or DESKEW_INTERVAL later at the end of a
// sweep. The ACT comes within DESKEW_LENGTH of the hold, and one REFab may
// hold the window's ACT back by the REFab latency.
function automatic int periodic_window_wait(timing_t t, int age_cap, int length, int gap,
                                            int interval);
  int turn;
  turn = beside_line_bound(t, age_cap) + bank0_reopen(t) + 3;
  return interval + larger(gap, turn) + length + ceil_div(refab_latency(t), 3);
endfunction

// Periodic windows under saturated random traffic: nothing lost, reads
// equal the reference, windows bounded and apart, every wait between two
// windows within periodic_window_wait, and at least as many windows during
// the traffic as that wait guarantees; the bandwidth cost is printed
task automatic test_train_deskew_periodic();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  group_eye_t eye;
  deskew_sweep_t sweep;
  deskew_result_t want;
  int zero[DESKEW_GROUPS];
  int start[NUM_CHANNELS];
  int fail_before;
  int length;
  int gap;
  int window_cycles;
  int age_cap;
  int interval;
  int window_wait;
  int during;
  int least;
  longint longest_wait;
  bit [31:0] value;
  longint request_cycle;
  longint traffic_end;
  real rate_off[NUM_PORTS];
  real rate_on[NUM_PORTS];
  real total_off;
  real total_on;
  int row;
  int mode_start[NUM_CHANNELS];
  bit [7:0] mr0;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  deskew_dbi_setup(mr0);
  foreach (channels[c]) mode_start[c] = decoders[c].log.size();
  eye = make_eye(0, 40, 0, 45);
  same_eyes(eyes, eye);

  // Row 3 lies inside the capacity, and inside the traffic of the small build
  row = 3;
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_port_eyes(p, eyes[p]);
    enable_train_row(p, row);
  end
  sweep  = '{low: 0, high: 60, step: 4, coarse: 16};
  length = 128;
  gap    = 64;
  window_cycles = 6000;
  set_deskew_sweep(sweep, length, gap);
  foreach (zero[g]) zero[g] = 0;
  want = deskew_expected(eyes[0], zero, zero, sweep);
  err_count(EVT_TRAIN_FAIL, fail_before);
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);

  // Without windows, then with a sweep on every port and periodic ones
  run_saturated(window_cycles, 2048, rate_off);
  foreach (channels[c]) start[c] = decoders[c].log.size();
  apb.read(REG_SCHED0, value);
  age_cap = int'(value[7:0]);
  interval = 1500;
  window_wait = periodic_window_wait(channel_timing[0], age_cap, length, gap, interval);
  apb.write(REG_DESKEW_INTERVAL, interval);
  request_cycle = cycle;
  apb.write(REG_TRAIN_CTRL, all_ports_mask() << TRAIN_DESKEW_REQ_SHIFT);
  foreach (masters[p]) begin
    masters[p].submit(make_burst(p, 1, 1, dram_addr(p, 0, row, 0), 0));
    masters[p].submit(make_burst(p, 0, 2, dram_addr(p, 0, row, 0), 1));
  end
  run_saturated(2 * window_cycles, 2048, rate_on);
  traffic_end = cycle;
  apb.write(REG_DESKEW_INTERVAL, 0);
  wait_idle(200_000, "saturated traffic");
  wait_train_idle(200_000, "last periodic sweep");

  total_off = 0;
  total_on  = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    train_window_t windows[$];
    longint longest;
    longint shortest_gap;
    longint longest_span;
    total_off += rate_off[p];
    total_on  += rate_on[p];
    check_deskew_codes(p, want, "periodic");
    find_windows(p / 2, p % 2, row, start[p/2], windows);
    check_windows(p, windows, length, gap, "periodic", longest, shortest_gap, longest_span, 1);
    // What a window writes with write DBI on is left to the sweep
    if (!mr0[1]) check_pattern_stored(p, row, "periodic");
    // A sweep here can outlast the traffic while the queue keeps bank 0
    // busy, so the windows are held to the waits that the specification
    // bounds rather than to a count of sweeps
    during = 0;
    longest_wait = 0;
    foreach (windows[i]) begin
      longint waited;
      if (windows[i].act_half < traffic_end * HALVES_PER_CYCLE) during++;
      if (i == 0 || windows[i-1].close_half < 0) continue;
      waited = (windows[i].act_half - windows[i-1].close_half) / HALVES_PER_CYCLE;
      if (waited > longest_wait) longest_wait = waited;
      if (waited > window_wait)
        tb_fail($sformatf(
                "periodic: port %0d window at T%0d comes %0d cycles after the release of the one before, limit %0d",
                p, windows[i].act_half / 2, waited, window_wait));
    end
    least = int'((traffic_end - request_cycle) / window_wait);
    if (least > want.windows) least = want.windows;
    $display("tb_hbmc: periodic, port %0d: %0d windows, %0d of them during the traffic (at least %0d, one sweep takes %0d), longest %0d cycles, shortest gap %0d, longest wait after a release %0d (limit %0d), longest hold of normal columns %0d, %0.3f lines per cycle without windows, %0.3f with",
             p, windows.size(), during, least, want.windows, longest, shortest_gap, longest_wait,
             window_wait, longest_span, rate_off[p], rate_on[p]);
    if (during < least)
      tb_fail($sformatf(
              "periodic: port %0d had %0d windows in %0d cycles of traffic, the waits guarantee %0d",
              p, during, traffic_end - request_cycle, least));
  end
  $display("tb_hbmc: deskew bandwidth cost %0.1f%% (%0.3f lines per cycle without windows, %0.3f with, sweep every %0d cycles)",
           100.0 * (total_off - total_on) / total_off, total_off, total_on, 1500);
  check_train_event(fail_before, 0, -1, 0, 0, -1, "periodic");
  if (mr0 != 0) check_dbi_kept(mode_start, mr0, "periodic");
endtask

// STEP and COARSE of 0 count as 1, and one code with no settling still
// runs WDQS for two whole cycles
task automatic test_train_zero_steps();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  wdqs_sweep_t sweep;
  deskew_sweep_t grid;
  int edges[MAX_PORTS];
  int start[NUM_CHANNELS];
  train_model_setup();
  reset_dut();
  init_zeroed(4096);

  sweep = '{low: 3, high: 60, step: 0, settle: 4, samples: 4};
  foreach (edges[p]) edges[p] = 10 + 5 * p;
  foreach (channels[c]) start[c] = decoders[c].log.size();
  wdqs_round(sweep, edges, 1, 0, "WDQS STEP 0");

  sweep = '{low: 50, high: 50, step: 1, settle: 0, samples: 0};
  foreach (edges[p]) edges[p] = 100;
  wdqs_round(sweep, edges, 0, 0, "one code");
  foreach (channels[c])
  for (int pc = 0; pc < 2; pc++)
  if (channels[c].wdqs_pulse_count(pc) < 12)
    tb_fail($sformatf("one code: channel %0d PC%0d ran %0d WDQS pulses, want at least 12", c, pc,
                      channels[c].wdqs_pulse_count(pc)));

  // The queued writes of the first alignment end before the eyes move
  wait_write_bursts(start, 2 * 24, "WDQS STEP 0");
  for (int p = 0; p < NUM_PORTS; p++) enable_train_row(p, TRAIN_ROW);
  same_eyes(eyes, make_eye(10, 30, 24, 36));
  grid = '{low: 8, high: 40, step: 0, coarse: 0};
  deskew_round(all_ports_mask(), grid, eyes, 256, 8, 1, "deskew STEP and COARSE 0");
endtask

// Write and read DPAR on. An off-eye read comes back with all 39 pins under
// DPAR inverted, so its parity fails, and no read event of a training read
// may be logged. An off-eye write is received low with even parity, so the
// device raises no DERR here and the DERR check is only a guard.
task automatic test_train_deskew_dpar();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  int events_before[EVT_CLASSES];
  int events_after[EVT_CLASSES];
  int odd_read_uis;
  bit counting;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  foreach (channels[c]) update_channel(c, standard_timing(), 8'h30);
  for (int p = 0; p < NUM_PORTS; p++) enable_train_row(p, TRAIN_ROW);
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  for (int k = 0; k < EVT_CLASSES; k++) err_count(k, events_before[k]);

  // Read UIs with odd parity on the pins, all from training reads
  odd_read_uis = 0;
  counting = 1;
  fork
    while (counting) begin
      @(posedge clk);
      foreach (phy_rd[p])
      for (int slot = 0; slot < UI_PER_CYCLE; slot++)
      if (counting && phy_rd[p].valid[slot] &&
          ^{phy_rd[p].dq[slot], phy_rd[p].dbi[slot], phy_rd[p].ecc[slot], phy_rd[p].dpar[slot]})
        odd_read_uis++;
    end
  join_none
  deskew_round(all_ports_mask(), sweep, eyes, 256, 16, 1, "DPAR on");
  counting = 0;
  for (int k = 0; k < EVT_CLASSES; k++) err_count(k, events_after[k]);
  $display("tb_hbmc: DPAR on: %0d read UIs with a DPAR error on the pins during the sweep",
           odd_read_uis);
  $display("tb_hbmc: DPAR on: events during the sweep: DERR %0d, DPAR %0d, DBI %0d, ECC_CORR %0d, ECC_UNCORR %0d",
           events_after[EVT_DERR] - events_before[EVT_DERR], events_after[EVT_DPAR] - events_before[EVT_DPAR],
           events_after[EVT_DBI] - events_before[EVT_DBI], events_after[EVT_ECC_CORR] - events_before[EVT_ECC_CORR],
           events_after[EVT_ECC_UNCORR] - events_before[EVT_ECC_UNCORR]);
  if (odd_read_uis == 0) tb_fail("DPAR on: no training read came back with a DPAR error");
  foreach (events_after[k])
    if (k inside {EVT_DERR, EVT_DPAR, EVT_DBI, EVT_ECC_CORR, EVT_ECC_UNCORR} &&
        events_after[k] != events_before[k])
      tb_fail($sformatf("DPAR on: %0d events of class %0d logged during deskew windows",
                        events_after[k] - events_before[k], k));

  // Host traffic is clean again with the trained codes
  for (int k = 0; k < EVT_CLASSES; k++) err_count(k, events_before[k]);
  random_traffic(40, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000);
  for (int k = 0; k < EVT_CLASSES; k++) begin
    err_count(k, events_after[k]);
    if (k != EVT_DECERR && events_after[k] != events_before[k])
      tb_fail($sformatf("DPAR on: %0d events of class %0d in host traffic after the sweep",
                        events_after[k] - events_before[k], k));
  end
endtask

// ---------------------------------------------------------------------------
// Races and resets

// An update requested while the same channel aligns waits for the
// alignment. The updates only write MR5, so the device timing stays the same
// for the traffic that was queued before them.
task automatic test_train_update_race();
  wdqs_sweep_t sweep;
  int channel;
  int start;
  int edges[MAX_PORTS];
  longint set_half[$];
  longint clear_half[$];
  axi_burst reads[$];
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t deskew;
  deskew_result_t want;
  int zero[DESKEW_GROUPS];
  train_window_t windows[$];
  int mrs_count;
  int write_start[NUM_CHANNELS];
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  mrs_count = 0;
  channel = NUM_CHANNELS - 1;
  sweep = '{low: 0, high: 255, step: 1, settle: 8, samples: 8};
  set_wdqs_sweep(sweep);
  foreach (edges[p]) edges[p] = 180 + p;
  channels[channel].set_wdqs_edge(0, edges[2*channel]);
  channels[channel].set_wdqs_edge(1, edges[2*channel+1]);
  start = decoders[channel].log.size();
  foreach (write_start[c]) write_start[c] = (c == channel) ? start : -1;
  queue_lines(2 * channel, 24, reads);
  queue_lines(2 * channel + 1, 24, reads);
  apb.write(REG_TRAIN_CTRL, 32'(1) << channel);
  wait_wdqs_running(channel, 5000, "update race");

  apb.write(reg_mr(channel, 5), 8'h01);
  update_channel(channel, standard_timing(), 8'h00);
  wait_train_idle(100_000, "update race");
  wait_idle(50_000, "update race");
  wait_write_bursts(write_start, 2 * 24, "update race");

  check_wdqs_code(2 * channel, wdqs_expected(edges[2*channel], sweep), "update race");
  check_wdqs_code(2 * channel + 1, wdqs_expected(edges[2*channel+1], sweep), "update race");
  if (channels[channel].mr_value(5) != 8'd1)
    tb_fail($sformatf("update race: MR5 %0d after the update", channels[channel].mr_value(5)));
  wdqs_mode_spans(channel, start, set_half, clear_half);
  if (set_half.size() != 1 || clear_half.size() != 1) begin
    tb_fail("update race: WDQS-to-CK mode not entered and left exactly once");
  end else begin
    for (int k = start; k < decoders[channel].log.size(); k++) begin
      cmd_entry_t e;
      e = decoders[channel].log[k];
      if (e.kind == DEC_MRS && e.mr_addr != 8 && e.half < clear_half[0])
        tb_fail($sformatf("update race: MR%0d written at T%0d, before the alignment ended at T%0d",
                          e.mr_addr, e.half / 2, clear_half[0] / 2));
    end
  end

  // Updates requested during a deskew sweep of the same channel wait for
  // the open window, and no window opens between an MRS and its commit
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  set_port_eyes(2 * channel, eyes[2*channel]);
  enable_train_row(2 * channel, TRAIN_ROW);
  deskew = '{low: 0, high: 63, step: 1, coarse: 16};
  foreach (zero[g]) zero[g] = 0;
  want = deskew_expected(eyes[2*channel], zero, zero, deskew);
  set_deskew_sweep(deskew, 256, 8);
  start = decoders[channel].log.size();
  apb.write(REG_TRAIN_CTRL, 32'(1) << (TRAIN_DESKEW_REQ_SHIFT + 2 * channel));
  for (int n = 1; n <= 3; n++) begin
    repeat ($urandom_range(900, 200)) @(posedge clk);
    apb.write(reg_mr(channel, 5), 8'(n + 1));
    update_channel(channel, standard_timing(), 8'h00);
  end
  wait_train_idle(2_000_000, "update during deskew");
  check_deskew_codes(2 * channel, want, "update during deskew");
  if (channels[channel].mr_value(5) != 8'd4)
    tb_fail($sformatf("update during deskew: MR5 %0d", channels[channel].mr_value(5)));
  find_windows(channel, 0, TRAIN_ROW, start, windows);
  for (int k = start; k < decoders[channel].log.size(); k++) begin
    if (decoders[channel].log[k].kind != DEC_MRS) continue;
    mrs_count++;
    foreach (windows[i])
    if (decoders[channel].log[k].half > windows[i].act_half &&
          decoders[channel].log[k].half < windows[i].close_half)
      tb_fail($sformatf("update during deskew: MRS at T%0d inside the window at T%0d",
                        decoders[channel].log[k].half / 2, windows[i].act_half / 2));
  end
  if (mrs_count < 3) tb_fail($sformatf("update during deskew: %0d MRS for three updates", mrs_count));

  random_traffic(40, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000);
endtask

// An ARFM change requested while a deskew window is open on the last
// channel, with nonzero RAA on channel 0
task automatic test_train_arfm_race();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  deskew_result_t want;
  int zero[DESKEW_GROUPS];
  int port;
  int start;
  longint act_half;
  longint request_cycle;
  train_window_t windows[$];
  foreach (channels[c]) begin
    channels[c].set_device_rfm(1, 1);
    for (int n = 0; n < 4; n++) channels[c].set_raa_level(n, 8, 24, 8);
  end
  train_model_setup();
  reset_dut();
  for (int n = 0; n < 4; n++) apb.write(REG_RAA_LEVEL0 + 16'(4 * n), 32'h0008_1808);
  apb.write(REG_REFRESH, refresh_value(0, 4, 1, 1, 1));
  init_zeroed(4096);
  port = NUM_PORTS - 1;
  for (int n = 0; n < 4; n++) do_burst(make_burst(0, 0, 1, dram_addr(0, 7, n, 0), 0));
  if (channels[0].raa_count(0, 7) == 0) tb_fail("arfm race: RAA of the hammered bank is zero");

  // Host traffic runs on the port, so its eyes hold the register codes 0
  same_eyes(eyes, make_eye(0, 30, 0, 50));
  set_port_eyes(port, eyes[port]);
  enable_train_row(port, TRAIN_ROW);
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  foreach (zero[g]) zero[g] = 0;
  want = deskew_expected(eyes[port], zero, zero, sweep);
  set_deskew_sweep(sweep, 256, 16);
  background_traffic(200);
  start = decoders[port/2].log.size();
  apb.write(REG_TRAIN_CTRL, 32'(1) << (TRAIN_DESKEW_REQ_SHIFT + port));

  // Catch a window in the write sweep and ask for level A while it is open
  repeat (3000) @(posedge clk);
  wait_window_open(port, TRAIN_ROW, decoders[port/2].log.size(), 20_000, "arfm race", act_half);
  request_cycle = cycle;
  apb.write(REG_ARFM, 32'h101);
  wait_busy_done(STATUS_ARFM_BUSY, 200_000, "ARFM change");
  wait_train_idle(2_000_000, "arfm race");
  wait_idle(100_000, "arfm race");

  check_deskew_codes(port, want, "arfm race");
  foreach (channels[c]) begin
    if (channels[c].mr_value(8)[5:4] != 2'd1 || channels[c].mr_value(8)[3])
      tb_fail($sformatf("arfm race: channel %0d MR8 %h", c, channels[c].mr_value(8)));
  end
  find_windows(port / 2, port % 2, TRAIN_ROW, start, windows);
  foreach (windows[i]) begin
    if (windows[i].act_half != act_half) continue;
    $display("tb_hbmc: arfm race: window T%0d to T%0d, ARFM requested in cycle %0d",
             windows[i].act_half / 2, windows[i].close_half / 2, request_cycle);
    if (windows[i].close_half < request_cycle * HALVES_PER_CYCLE)
      tb_fail("arfm race: the window had closed before the ARFM request");
    for (int k = start; k < decoders[port/2].log.size(); k++) begin
      cmd_entry_t e;
      e = decoders[port/2].log[k];
      if (e.kind == DEC_MRS && e.half > act_half && e.half < windows[i].close_half)
        tb_fail($sformatf("arfm race: MRS at T%0d inside the open window", e.half / 2));
    end
  end
endtask

// An alignment requested while both PCs of the channel sweep their deskew:
// no window is open in WDQS-to-CK mode, and both results are right
task automatic test_train_wdqs_deskew_race();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  deskew_result_t want;
  wdqs_sweep_t wdqs;
  int zero[DESKEW_GROUPS];
  int channel;
  int start;
  longint set_half[$];
  longint clear_half[$];
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  channel = NUM_CHANNELS - 1;
  same_eyes(eyes, make_eye(10, 30, 24, 50));
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  wdqs = '{low: 0, high: 255, step: 1, settle: 4, samples: 4};
  foreach (zero[g]) zero[g] = 0;
  want = deskew_expected(eyes[0], zero, zero, sweep);
  for (int pc = 0; pc < 2; pc++) begin
    set_port_eyes(2 * channel + pc, eyes[2*channel+pc]);
    enable_train_row(2 * channel + pc, TRAIN_ROW);
    channels[channel].set_wdqs_edge(pc, 150 + pc);
  end
  set_deskew_sweep(sweep, 256, 8);
  set_wdqs_sweep(wdqs);
  start = decoders[channel].log.size();
  apb.write(REG_TRAIN_CTRL, 32'h3 << (TRAIN_DESKEW_REQ_SHIFT + 2 * channel));
  repeat ($urandom_range(2500, 1000)) @(posedge clk);
  apb.write(REG_TRAIN_CTRL, 32'(1) << channel);
  wait_train_idle(2_000_000, "alignment during deskew");

  for (int pc = 0; pc < 2; pc++) begin
    train_window_t windows[$];
    check_wdqs_code(2 * channel + pc, wdqs_expected(150 + pc, wdqs), "alignment during deskew");
    check_deskew_codes(2 * channel + pc, want, "alignment during deskew");
    find_windows(channel, pc, TRAIN_ROW, start, windows);
    wdqs_mode_spans(channel, start, set_half, clear_half);
    if (set_half.size() != 1 || clear_half.size() != 1) begin
      tb_fail("alignment during deskew: WDQS-to-CK mode not entered and left exactly once");
      break;
    end
    foreach (windows[i])
    if (windows[i].close_half > set_half[0] && windows[i].act_half < clear_half[0])
      tb_fail($sformatf(
              "alignment during deskew: PC%0d window T%0d to T%0d overlaps the mode T%0d to T%0d",
              pc,
              windows[i].act_half / 2,
              windows[i].close_half / 2,
              set_half[0] / 2,
              clear_half[0] / 2
              ));
    set_half.delete();
    clear_half.delete();
  end
  random_traffic(20, 0, 4096 * LINE_BYTES, 50, 8, 4);
  wait_idle(100_000);
endtask

// Saturated traffic with periodic deskew on every port, and alignments,
// MRS-only updates and deskew requests thrown in at random, some of them in
// back-to-back register writes
task automatic test_train_mix();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  deskew_result_t want;
  wdqs_sweep_t wdqs;
  int zero[DESKEW_GROUPS];
  int start[NUM_CHANNELS];
  int mr5[NUM_CHANNELS];
  int fail_before;
  int row;
  int length;
  int gap;
  real rate[NUM_PORTS];
  bit [31:0] status;
  bit [31:0] last;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  row = 3;
  length = 128;
  gap = 32;
  same_eyes(eyes, make_eye(0, 40, 0, 45));
  sweep = '{low: 0, high: 60, step: 4, coarse: 16};
  wdqs = '{low: 60, high: 140, step: 2, settle: 4, samples: 4};
  foreach (zero[g]) zero[g] = 0;
  want = deskew_expected(eyes[0], zero, zero, sweep);
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_port_eyes(p, eyes[p]);
    enable_train_row(p, row);
    channels[p/2].set_wdqs_edge(p % 2, 100 + p);
  end
  foreach (mr5[c]) mr5[c] = 0;
  set_deskew_sweep(sweep, length, gap);
  set_wdqs_sweep(wdqs);
  foreach (channels[c]) start[c] = decoders[c].log.size();
  err_count(EVT_TRAIN_FAIL, fail_before);
  foreach (masters[p]) masters[p].set_backpressure(0, 100, 0, 0);
  apb.write(REG_DESKEW_INTERVAL, 800);
  apb.write(REG_TRAIN_CTRL, all_ports_mask() << TRAIN_DESKEW_REQ_SHIFT);

  for (int chunk = 0; chunk < 8; chunk++) begin
    int c;
    run_saturated($urandom_range(2400, 1200), 2048, rate);
    $display("tb_hbmc: mix: step %0d in cycle %0d", chunk, cycle);
    c = $urandom_range(NUM_CHANNELS - 1);
    case (chunk % 4)
      0: apb.write(REG_TRAIN_CTRL, all_channels_mask());
      1: begin
        mr5[c]++;
        apb.write(reg_mr(c, 5), 32'(mr5[c]));
        apb.write(REG_UPDATE, 32'(1) << c);
      end
      2: apb.write(REG_TRAIN_CTRL, 32'(1) << (TRAIN_DESKEW_REQ_SHIFT + $urandom_range(NUM_PORTS - 1)));
      default: begin
        mr5[c]++;
        apb.write(reg_mr(c, 5), 32'(mr5[c]));
        apb.write(REG_UPDATE, 32'(1) << c);
        apb.write(REG_TRAIN_CTRL, 32'(1) << c);
      end
    endcase
  end
  apb.write(REG_DESKEW_INTERVAL, 0);
  wait_idle(200_000, "saturated traffic");
  wait_train_idle(200_000, "mix");
  wait_status(all_channels_mask() << STATUS_UPDATE_BUSY_SHIFT, 0, 50_000, "updates");

  apb.read(REG_TRAIN_STATUS, status);
  apb.read(reg_err_last(EVT_TRAIN_FAIL), last);
  $display("tb_hbmc: mix: TRAIN_STATUS %h, TRAIN_FAIL LAST %h", status, last);
  check_train_event(fail_before, 0, -1, 0, 0, -1, "mix");
  foreach (channels[c]) begin
    longint set_half[$];
    longint clear_half[$];
    if (channels[c].mr_value(5) != 8'(mr5[c]))
      tb_fail($sformatf("mix: channel %0d MR5 %0d, want %0d", c, channels[c].mr_value(5), mr5[c]));
    wdqs_mode_spans(c, start[c], set_half, clear_half);
    for (int pc = 0; pc < 2; pc++) begin
      train_window_t windows[$];
      longint longest;
      longint shortest_gap;
      longint longest_span;
      int p;
      p = 2 * c + pc;
      check_wdqs_code(p, wdqs_expected(100 + p, wdqs), "mix");
      check_deskew_codes(p, want, "mix");
      find_windows(c, pc, row, start[c], windows);
      check_windows(p, windows, length, gap, "mix", longest, shortest_gap, longest_span);
      foreach (windows[i]) begin
        foreach (set_half[m])
        if (m < clear_half.size() && windows[i].close_half > set_half[m] &&
              windows[i].act_half < clear_half[m])
          tb_fail($sformatf("mix: port %0d window at T%0d inside WDQS-to-CK mode", p,
                            windows[i].act_half / 2));
        for (int k = start[c]; k < decoders[c].log.size(); k++)
        if (decoders[c].log[k].kind == DEC_MRS && decoders[c].log[k].half > windows[i].act_half &&
              decoders[c].log[k].half < windows[i].close_half)
          tb_fail($sformatf("mix: MRS at T%0d inside the port %0d window at T%0d",
                            decoders[c].log[k].half / 2, p, windows[i].act_half / 2));
      end
      $display("tb_hbmc: mix, port %0d: %0d windows, longest %0d cycles, shortest gap %0d, %0d alignments",
               p, windows.size(), longest, shortest_gap, set_half.size());
    end
  end
endtask

// Asserts reset between clock edges, then presents a write and a read on
// every port and reads TRAIN_STATUS in the first cycle after the release
task automatic train_reset_with_access(string what);
  axi_burst first[$];
  bit [31:0] value;
  bit error;
  int hold;
  #(CLOCK_PERIOD / 3);
  rst_n = 1'b0;
  hold  = $urandom_range(12, 3);
  for (int n = 0; n < hold; n++) begin
    @(posedge clk);
    if (phy_reset_n != '0) tb_fail($sformatf("%s: phy_reset_n high in reset", what));
    foreach (phy_delay[p])
    if (phy_delay[p] != '0)
      tb_fail($sformatf("%s: port %0d phy_delay %h in reset", what, p, phy_delay[p]));
  end
  drop_unsent_bursts();
  first = submit_first_bursts(32'h40, 1, 2);
  @(negedge clk);
  rst_n = 1'b1;
  apb.transfer(0, REG_TRAIN_STATUS, 0, 0, value, error);
  if (value != 0 || error)
    tb_fail($sformatf("%s: TRAIN_STATUS %h, PSLVERR %0d in the first cycle after reset", what,
                      value, error));
  foreach (decoders[c]) decoders[c].reset();
  for (int p = 0; p < NUM_PORTS; p++) model.maps[p].set_default();
  foreach (channels[c]) channels[c].wdqs_count_clear();
  apb.check(REG_WDQS_SWEEP, 32'h0001_FF00, '1, "WDQS_SWEEP after reset");
  for (int p = 0; p < NUM_PORTS; p++)
  for (int n = 0; n < 5; n++)
  apb.check(reg_port(p, PORT_PHY_WDQS + 4 * n), 0, '1, "PHY codes after reset");
  init_controller(0, 4096);
  foreach (first[k]) wait_burst(first[k]);
  foreach (first[k])
  if (first[k].is_write && first[k].bresp != AXI_RESP_OKAY)
    tb_fail($sformatf("%s: %s after reset: BRESP %0d", what, first[k].describe(), first[k].bresp));
  foreach (channels[c])
  if (channels[c].mr_value(8)[3]) tb_fail($sformatf("%s: channel %0d still in WDQS mode", what, c));
endtask

// Reset while every channel sweeps WDQS, then a full alignment
task automatic test_train_reset_wdqs();
  wdqs_sweep_t sweep;
  int edges[MAX_PORTS];
  axi_burst reads[$];
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  sweep = '{low: 0, high: 255, step: 1, settle: 8, samples: 8};
  set_wdqs_sweep(sweep);
  foreach (edges[p]) edges[p] = 200;
  for (int p = 0; p < NUM_PORTS; p++) channels[p/2].set_wdqs_edge(p % 2, edges[p]);
  foreach (masters[p]) queue_lines(p, 16, reads);
  apb.write(REG_TRAIN_CTRL, all_channels_mask());
  foreach (channels[c]) wait_wdqs_running(c, 5000, "reset in a sweep");
  repeat ($urandom_range(400, 100)) @(posedge clk);
  train_reset_with_access("reset in a sweep");

  foreach (edges[p]) edges[p] = 60 + 3 * p;
  wdqs_round(sweep, edges, 1, 0, "after reset");
endtask

// Reset while a deskew window is open, then a full sweep
task automatic test_train_reset_deskew();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  deskew_sweep_t sweep;
  longint act_half;
  train_model_setup();
  reset_dut();
  init_zeroed(4096);
  same_eyes(eyes, make_eye(0, 30, 0, 50));
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_port_eyes(p, eyes[p]);
    enable_train_row(p, TRAIN_ROW);
  end
  set_deskew_sweep(sweep, 256, 16);
  background_traffic(100);
  apb.write(REG_TRAIN_CTRL, all_ports_mask() << TRAIN_DESKEW_REQ_SHIFT);
  repeat ($urandom_range(1500, 300)) @(posedge clk);
  wait_window_open(NUM_PORTS - 1, TRAIN_ROW, decoders[NUM_CHANNELS-1].log.size(), 20_000,
                   "reset in a window", act_half);
  repeat (2) @(posedge clk);
  train_reset_with_access("reset in a window");

  for (int p = 0; p < NUM_PORTS; p++) enable_train_row(p, TRAIN_ROW);
  deskew_round(all_ports_mask(), sweep, eyes, 256, 16, 1, "after reset");
endtask

// Both at-init bits: the alignment, then the sweep, each channel on its own,
// with traffic queued before initialization. INIT_DONE and the first host
// command wait until both have finished.
task automatic test_train_at_init();
  group_eye_t eyes[MAX_PORTS][DESKEW_GROUPS];
  wdqs_sweep_t wdqs;
  deskew_sweep_t sweep;
  int zero[DESKEW_GROUPS];
  axi_burst reads[$];
  bit [31:0] status;
  train_model_setup();
  reset_dut();
  foreach (channels[c]) channels[c].set_random_init(0, 1);
  wdqs = '{low: 0, high: 255, step: 2, settle: 4, samples: 4};
  sweep = '{low: 0, high: 63, step: 1, coarse: 16};
  set_wdqs_sweep(wdqs);
  set_deskew_sweep(sweep, 256, 16);
  foreach (zero[g]) zero[g] = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int g = 0; g < DESKEW_GROUPS; g++)
    eyes[p][g] = make_eye(5 + g + p, 30 + 2 * g, 20 + p, 50 - g);
    set_port_eyes(p, eyes[p]);
    enable_train_row(p, TRAIN_ROW);
    channels[p/2].set_wdqs_edge(p % 2, 41 + 10 * p);
  end
  apb.write(REG_TRAIN_CTRL, TRAIN_WDQS_AT_INIT | TRAIN_DESKEW_AT_INIT);
  apb.check(REG_TRAIN_CTRL, TRAIN_WDQS_AT_INIT | TRAIN_DESKEW_AT_INIT, '1, "TRAIN_CTRL");
  for (int p = 0; p < NUM_PORTS; p++) model.set_filled(p);
  foreach (masters[p]) queue_lines(p, 16, reads);
  init_controller(0, 4096);
  apb.read(REG_TRAIN_STATUS, status);
  if ((status & (all_channels_mask() | (all_ports_mask() << TRAIN_DESKEW_BUSY_SHIFT))) != 0)
    tb_fail($sformatf("training at init: TRAIN_STATUS %h when INIT_DONE is seen", status));
  wait_train_idle(2_000_000, "training at init");
  wait_idle(100_000, "training at init");

  for (int p = 0; p < NUM_PORTS; p++) begin
    check_wdqs_code(p, wdqs_expected(41 + 10 * p, wdqs), "training at init");
    check_deskew_codes(p, deskew_expected(eyes[p], zero, zero, sweep), "training at init");
  end
  foreach (channels[c]) begin
    longint set_half[$];
    longint clear_half[$];
    int first_act;
    wdqs_mode_spans(c, 0, set_half, clear_half);
    if (set_half.size() != 1 || clear_half.size() != 1) begin
      tb_fail($sformatf("training at init: channel %0d aligned %0d times", c, set_half.size()));
      continue;
    end
    for (int pc = 0; pc < 2; pc++) check_wdqs_pulses(c, pc, set_half[0], clear_half[0], "at init");
    first_act = -1;
    foreach (decoders[c].log[k]) begin
      if (decoders[c].log[k].kind == DEC_ACT && decoders[c].log[k].bank == 0 &&
          int'(decoders[c].log[k].row) == TRAIN_ROW) begin
        first_act = k;
        break;
      end
    end
    if (first_act < 0) tb_fail($sformatf("training at init: no deskew window on channel %0d", c));
    else if (decoders[c].log[first_act].half < clear_half[0])
      tb_fail($sformatf("training at init: channel %0d deskew before the alignment ended", c));
    for (int pc = 0; pc < 2; pc++) begin
      train_window_t windows[$];
      longint first_host;
      find_windows(c, pc, TRAIN_ROW, 0, windows);
      first_host = -1;
      foreach (decoders[c].log[k]) begin
        if (decoders[c].log[k].pc == pc && decoders[c].log[k].kind inside {DEC_RD, DEC_WR} &&
            !in_window(windows, decoders[c].log[k])) begin
          first_host = decoders[c].log[k].half;
          break;
        end
      end
      if (windows.size() > 0 && first_host >= 0 && first_host < windows[$].close_half)
        tb_fail($sformatf(
                "training at init: channel %0d PC%0d host command at T%0d, before the sweep ended at T%0d",
                c,
                pc,
                first_host / 2,
                windows[$].close_half / 2
                ));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Registers and the reserved row

// Named because Verilator 5.052 cannot emit an anonymous struct local to a task
typedef struct {
  bit [15:0] offset;
  bit [31:0] reset;
  bit [31:0] mask;
  string name;
} train_reg_t;

task automatic test_train_regs();
  bit [31:0] value;
  bit slverr;
  int count;
  train_reg_t rw[$];
  train_model_setup();
  reset_dut();

  // Reset values and RW widths
  rw.push_back('{REG_WDQS_SWEEP, 32'h0001_FF00, 32'h00FF_FFFF, "WDQS_SWEEP"});
  rw.push_back('{REG_WDQS_FILTER, 32'h0000_0408, 32'h0000_FFFF, "WDQS_FILTER"});
  rw.push_back('{REG_DESKEW_SWEEP, 32'h1001_FF00, 32'hFFFF_FFFF, "DESKEW_SWEEP"});
  rw.push_back('{REG_DESKEW_INTERVAL, 32'h0, 32'h00FF_FFFF, "DESKEW_INTERVAL"});
  rw.push_back('{REG_DESKEW_LENGTH, 32'h100, 32'h0000_0FFF, "DESKEW_LENGTH"});
  rw.push_back('{REG_DESKEW_GAP, 32'h400, 32'h0000_FFFF, "DESKEW_GAP"});
  for (int p = 0; p < NUM_PORTS; p++) begin
    rw.push_back('{reg_port(p, PORT_MAP_TRAIN), 32'h0, 32'h8000_7FFF, "MAP_TRAIN"});
    rw.push_back('{reg_port(p, PORT_PHY_WDQS), 32'h0, 32'h0000_07FF, "PHY_WDQS"});
    rw.push_back('{reg_port(p, PORT_PHY_RD_CODE), 32'h0, 32'hFFFF_FFFF, "PHY_RD_CODE0"});
    rw.push_back('{reg_port(p, PORT_PHY_RD_CODE + 4), 32'h0, 32'h0000_FFFF, "PHY_RD_CODE1"});
    rw.push_back('{reg_port(p, PORT_PHY_WR_CODE), 32'h0, 32'hFFFF_FFFF, "PHY_WR_CODE0"});
    rw.push_back('{reg_port(p, PORT_PHY_WR_CODE + 4), 32'h0, 32'h0000_FFFF, "PHY_WR_CODE1"});
  end
  apb.check(REG_TRAIN_CTRL, 0, '1, "TRAIN_CTRL");
  apb.check(REG_TRAIN_STATUS, 0, '1, "TRAIN_STATUS");
  apb.check(reg_err_count(EVT_TRAIN_FAIL), 0, '1, "TRAIN_FAIL count");
  apb.check(reg_err_last(EVT_TRAIN_FAIL), 0, '1, "TRAIN_FAIL last");
  foreach (rw[k]) apb.check(rw[k].offset, rw[k].reset, '1, rw[k].name);
  foreach (rw[k]) begin
    apb.write(rw[k].offset, 32'hFFFF_FFFF);
    apb.check(rw[k].offset, rw[k].mask, '1, {rw[k].name, " after writing ones"});
    apb.write(rw[k].offset, 32'h0);
    apb.check(rw[k].offset, 32'h0, '1, {rw[k].name, " after writing zero"});
  end

  // The PHY codes drive phy_delay outside training
  for (int p = 0; p < NUM_PORTS; p++) begin
    apb.write(reg_port(p, PORT_PHY_WDQS), 32'h0000_0500 | 32'(p + 1));
    apb.write(reg_port(p, PORT_PHY_RD_CODE), 32'h1312_1110 + 32'(p));
    apb.write(reg_port(p, PORT_PHY_RD_CODE + 4), 32'h0000_1514);
    apb.write(reg_port(p, PORT_PHY_WR_CODE), 32'h2322_2120);
    apb.write(reg_port(p, PORT_PHY_WR_CODE + 4), 32'h0000_2524 + 32'(p));
  end
  repeat (2) @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (phy_delay[p].wdqs_code != 8'(p + 1) || phy_delay[p].wdqs_run != 3'b101)
      tb_fail($sformatf("port %0d phy_delay WDQS %0d run %b", p, phy_delay[p].wdqs_code,
                        phy_delay[p].wdqs_run));
    for (int g = 0; g < DESKEW_GROUPS; g++) begin
      if (phy_delay[p].rd_code[g] != 8'(8'h10 + g + (g == 0 ? p : 0)) ||
          phy_delay[p].wr_code[g] != 8'(8'h20 + g + (g == 4 ? p : 0)))
        tb_fail($sformatf("port %0d T%0d phy_delay codes %h %h", p, g, phy_delay[p].rd_code[g],
                          phy_delay[p].wr_code[g]));
    end
    apb.write(reg_port(p, PORT_PHY_WDQS), 0);
  end

  // TRAIN_CTRL keeps its RW bits, TRAIN_STATUS ignores writes
  apb.write(REG_TRAIN_CTRL, TRAIN_WDQS_AT_INIT | TRAIN_DESKEW_AT_INIT);
  apb.check(REG_TRAIN_CTRL, TRAIN_WDQS_AT_INIT | TRAIN_DESKEW_AT_INIT, '1, "TRAIN_CTRL RW bits");
  apb.write(REG_TRAIN_CTRL, 0);
  apb.write(REG_TRAIN_STATUS, 32'hFFFF_FFFF);
  apb.check(REG_TRAIN_STATUS, 0, '1, "TRAIN_STATUS after a write");

  // Byte strobes
  apb.transfer(1, REG_WDQS_SWEEP, 32'h00AB_40CD, 4'b0010, value, slverr);
  apb.check(REG_WDQS_SWEEP, 32'h0000_4000, '1, "WDQS_SWEEP after a byte-1 write");
  apb.transfer(1, REG_DESKEW_SWEEP, 32'h20AB_CDEF, 4'b1000, value, slverr);
  apb.check(REG_DESKEW_SWEEP, 32'h2000_0000, '1, "DESKEW_SWEEP after a byte-3 write");

  // Requests read back as 0; a short alignment runs and a deskew request
  // without a reserved row logs one TRAIN_FAIL
  init_zeroed(4096);
  foreach (channels[c]) begin
    channels[c].set_wdqs_edge(0, 2);
    channels[c].set_wdqs_edge(1, 3);
  end
  set_wdqs_sweep('{low: 0, high: 7, step: 1, settle: 4, samples: 4});
  apb.write(REG_TRAIN_CTRL, 32'hF | (32'hFF << TRAIN_DESKEW_REQ_SHIFT));
  apb.check(REG_TRAIN_CTRL, 0, '1, "TRAIN_CTRL after requests");
  wait_train_idle(50_000, "short alignment");
  for (int p = 0; p < NUM_PORTS; p++) check_wdqs_code(p, 2 + p % 2, "short alignment");
  err_count(EVT_TRAIN_FAIL, count);
  if (count != NUM_PORTS)
    tb_fail($sformatf("%0d TRAIN_FAIL events for %0d deskew requests without a reserved row",
                      count, NUM_PORTS));

  // The counter clear honours PSTRB
  apb.transfer(1, reg_err_count(EVT_TRAIN_FAIL), 32'h0, 4'b0010, value, slverr);
  apb.check(reg_err_count(EVT_TRAIN_FAIL), 32'(count), 32'hFFFF, "TRAIN_FAIL count, byte 1 cleared");
  apb.transfer(1, reg_err_count(EVT_TRAIN_FAIL), 32'h0, 4'b0001, value, slverr);
  apb.check(reg_err_count(EVT_TRAIN_FAIL), 0, 32'hFFFF, "TRAIN_FAIL count, byte 0 cleared");
endtask

// Host reads and writes to the reserved row answer DECERR and leave the DRAM
// alone; the rows beside it work
task automatic test_train_reserved_row();
  int decerr_before;
  int decerr_after;
  int row;
  logic [BURST_UI*DQ_BITS-1:0] data;
  logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
  reset_dut();
  init_zeroed(4096);
  row = 2;
  for (int p = 0; p < NUM_PORTS; p++) enable_train_row(p, row);
  err_count(EVT_DECERR, decerr_before);
  foreach (masters[p]) begin
    for (int bank = 0; bank < 16; bank += 5) begin
      masters[p].submit(make_burst(p, 1, 1, dram_addr(p, bank, row, bank % 16), 0));
      masters[p].submit(make_burst(p, 0, 2, dram_addr(p, bank, row, bank % 16), 0));
      masters[p].submit(make_burst(p, 1, 3, dram_addr(p, bank, row + 1, 3), 0));
      masters[p].submit(make_burst(p, 0, 3, dram_addr(p, bank, row + 1, 3), 0));
      masters[p].submit(make_burst(p, 0, 4, dram_addr(p, bank, row - 1, 5), 1));
    end
  end
  wait_idle(50_000);
  err_count(EVT_DECERR, decerr_after);
  if (decerr_after - decerr_before < 2 * NUM_PORTS)
    tb_fail($sformatf("%0d DECERR events for reserved-row accesses", decerr_after - decerr_before));
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int bank = 0; bank < 16; bank += 5) begin
      for (int half = 0; half < 2; half++) begin
        channels[p/2].read_burst(p % 2, bank, row, 2 * (bank % 16) + half, data, ecc);
        if (data != '0 || ecc != '0)
          tb_fail($sformatf("port %0d bank %0d reserved row written by a host write", p, bank));
      end
    end
  end

  // Released again, the row is ordinary memory
  for (int p = 0; p < NUM_PORTS; p++) enable_train_row(p, row, 0);
  foreach (masters[p]) begin
    masters[p].submit(make_burst(p, 1, 1, dram_addr(p, 0, row, 1), 0));
    masters[p].submit(make_burst(p, 0, 1, dram_addr(p, 0, row, 1), 0));
  end
  wait_idle(50_000);
endtask
