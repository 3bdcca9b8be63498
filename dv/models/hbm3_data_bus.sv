// Data lanes of both PCs: write capture, read drive, deskew eyes and read faults
package hbm3_data_pkg;

  import chw_pkg::*;
  import hbm3_model_pkg::*;
  import hbm3_storage_pkg::*;
  import rs_check_pkg::*;

  // Deskew groups T0 to T5 of one PC (HBM3 operations chapter, Tables 38 and
  // 39, DWORD0 numbering). The redundant pins and RDQS are not modelled, and
  // SEV sits in T3 on reads only.
  localparam logic [DESKEW_GROUPS-1:0][DQ_BITS-1:0] GROUP_DQ = {
    32'hE0E0_0000, 32'h1818_0000, 32'h0707_0000, 32'h0000_E0E0, 32'h0000_1818, 32'h0000_0707
  };
  localparam logic [DESKEW_GROUPS-1:0][ECC_BITS-1:0] GROUP_ECC = {
    2'b00, 2'b00, 2'b00, 2'b00, 2'b00, 2'b11
  };
  localparam logic [DESKEW_GROUPS-1:0][DBI_BITS-1:0] GROUP_DBI = {
    4'b1100, 4'b0000, 4'b0000, 4'b0011, 4'b0000, 4'b0000
  };
  localparam logic [DESKEW_GROUPS-1:0] GROUP_DPAR = 6'b000010;
  localparam logic [DESKEW_GROUPS-1:0] GROUP_SEV = 6'b001000;

  typedef enum int {
    DIR_NONE,
    DIR_READ,
    DIR_WRITE
  } direction_e;

  // Pins of one UI on one PC
  typedef struct packed {
    logic [DQ_BITS-1:0] dq;
    logic [DBI_BITS-1:0] dbi;
    logic [ECC_BITS-1:0] ecc;
    logic [SEV_BITS-1:0] sev;
    logic dpar;
  } ui_pins_t;

  typedef struct {
    int pin;
    pin_fault_e mode;
    int bursts;
  } pin_fault_t;

  class hbm3_burst;
    int pc;
    int bank;
    int row;
    int col;
    longint start_ui;
    longint command_half;
    bit dbi_enable;
    bit dpar_enable;
    bit training;
    bit ecc_window;
    burst_t value;
    logic [BURST_BITS-1:0] driven_data;
    logic [BURST_UI-1:0][ECC_BITS-1:0] driven_ecc;
    bit missing_flagged;
    bit rule_flagged;
    bit dpar_flagged;
    pin_fault_t faults[$];
    logic [SEV_BITS-1:0] sev;
    bit flip_dpar;
    int flip_dbi_lane;
  endclass

  class hbm3_data_bus;
    hbm3_report report;
    hbm3_storage storage;
    host_ecc_e host_ecc;
    int ecc_code_checks;
    int ecc_zero_checks;
    int ecc_training_skips;

    // Modes that an update may bring, in request order after the mode in
    // force. A write commanded before the commit is seen may carry any of
    // them from the last one it showed on.
    bit ecc_window_open;
    host_ecc_e ecc_modes[$];
    int ecc_position;
    int ecc_window_checks;
    int ecc_window_changes;

    hbm3_burst write_ui[MAX_PCS][longint];
    hbm3_burst read_ui[MAX_PCS][longint];

    // DBIac state per direction: the last UI driven
    logic [DQ_BITS-1:0] read_previous[MAX_PCS];
    logic [DBI_BITS-1:0] read_previous_dbi[MAX_PCS];
    logic [DQ_BITS-1:0] write_previous[MAX_PCS];
    logic [DBI_BITS-1:0] write_previous_dbi[MAX_PCS];
    direction_e last_direction[MAX_PCS];

    // Eyes, inclusive code ranges per PC and group
    int read_eye_low[MAX_PCS][DESKEW_GROUPS];
    int read_eye_high[MAX_PCS][DESKEW_GROUPS];
    int write_eye_low[MAX_PCS][DESKEW_GROUPS];
    int write_eye_high[MAX_PCS][DESKEW_GROUPS];
    // Off-eye writes store the group's pins low instead of inverted, so a
    // write and a read both off their eyes do not cancel
    bit write_eye_stuck;
    // Off-eye reads are received low instead of inverted. With read DBI on,
    // a byte whose DQ and DBI pins are all inverted decodes to the right
    // data, so inversion would let an off-eye read pass.
    bit read_eye_stuck;
    // A DBI pin with an eye of its own, at the codes of its group
    logic [DBI_BITS-1:0] dbi_eye_set[MAX_PCS];
    int dbi_write_eye_low[MAX_PCS][DBI_BITS];
    int dbi_write_eye_high[MAX_PCS][DBI_BITS];
    int dbi_read_eye_low[MAX_PCS][DBI_BITS];
    int dbi_read_eye_high[MAX_PCS][DBI_BITS];

    // Read injections, each for a number of bursts (negative: every burst)
    pin_fault_t pin_faults[MAX_PCS][$];
    logic [SEV_BITS-1:0] sev_code[MAX_PCS];
    int sev_bursts[MAX_PCS];
    int dpar_bursts[MAX_PCS];
    int dbi_lane[MAX_PCS];
    int dbi_bursts[MAX_PCS];

    function new(hbm3_report sink, hbm3_storage memory);
      report = sink;
      storage = memory;
      host_ecc = HOST_ECC_UNCHECKED;
      ecc_code_checks = 0;
      ecc_zero_checks = 0;
      ecc_training_skips = 0;
      ecc_window_open = 1'b0;
      ecc_modes = '{HOST_ECC_UNCHECKED};
      ecc_position = 0;
      ecc_window_checks = 0;
      ecc_window_changes = 0;
      write_eye_stuck = 1'b0;
      read_eye_stuck = 1'b0;
      for (int pc = 0; pc < MAX_PCS; pc++) begin
        dbi_eye_set[pc] = '0;
        for (int group = 0; group < DESKEW_GROUPS; group++) begin
          read_eye_low[pc][group]   = 0;
          read_eye_high[pc][group]  = 255;
          write_eye_low[pc][group]  = 0;
          write_eye_high[pc][group] = 255;
        end
        clear_injections(pc);
      end
      reset();
    endfunction

    // RESET_n clears bursts in flight and both DBIac states
    function void reset();
      for (int pc = 0; pc < MAX_PCS; pc++) begin
        write_ui[pc].delete();
        read_ui[pc].delete();
        reset_read_state(pc);
        write_previous[pc] = '0;
        write_previous_dbi[pc] = '0;
        last_direction[pc] = DIR_NONE;
      end
    endfunction

    function void reset_read_state(int pc);
      read_previous[pc] = '0;
      read_previous_dbi[pc] = '0;
    endfunction

    function void clear_injections(int pc);
      pin_faults[pc].delete();
      sev_code[pc] = '0;
      sev_bursts[pc] = 0;
      dpar_bursts[pc] = 0;
      dbi_lane[pc] = 0;
      dbi_bursts[pc] = 0;
    endfunction

    // Claim the eight UI of a burst on its PC
    function bit claim(int pc, longint start_ui, hbm3_burst burst, bit write);
      bit collided = 1'b0;
      for (longint ui = start_ui; ui < start_ui + BURST_UI; ui++) begin
        if (write_ui[pc].exists(ui) || read_ui[pc].exists(ui)) collided = 1'b1;
        if (write) write_ui[pc][ui] = burst;
        else read_ui[pc][ui] = burst;
      end
      if (collided)
        report.flag(V_BUS_COLLISION, burst.command_half, $sformatf(
                    "%s burst of PC%0d at UI %0d overlaps another burst",
                    write ? "write" : "read",
                    pc,
                    start_ui
                    ));
      return collided;
    endfunction

    function hbm3_burst new_burst(int pc, int bank, int row, int col, longint start_ui, longint half,
                                 bit dbi_enable, bit dpar_enable);
      hbm3_burst burst = new();
      burst.pc = pc;
      burst.bank = bank;
      burst.row = row;
      burst.col = col;
      burst.start_ui = start_ui;
      burst.command_half = half;
      burst.dbi_enable = dbi_enable;
      burst.dpar_enable = dpar_enable;
      return burst;
    endfunction

    function void schedule_write(int pc, int bank, int row, int col, longint start_ui, longint half,
                                 bit dbi_enable, bit dpar_enable, bit training);
      hbm3_burst burst = new_burst(pc, bank, row, col, start_ui, half, dbi_enable, dpar_enable);
      burst.training = training;
      burst.ecc_window = ecc_window_open;
      burst.value = '0;
      burst.driven_data = '0;
      burst.driven_ecc = '0;
      void'(claim(pc, start_ui, burst, 1'b1));
    endfunction

    // The device reads the array when the command arrives
    function void schedule_read(int pc, int bank, int row, int col, longint start_ui, longint half,
                                bit dbi_enable, bit dpar_enable);
      hbm3_burst burst = new_burst(pc, bank, row, col, start_ui, half, dbi_enable, dpar_enable);
      burst.value = storage.read(pc, bank, row, col);
      void'(claim(pc, start_ui, burst, 1'b0));
    endfunction

    function bit off_eye(int code, int low, int high);
      return code < low || code > high;
    endfunction

    // Pins of every group whose code lies off its eye are inverted, or
    // received low in the stuck mode of their direction
    function ui_pins_t skew(ui_pins_t pins, int pc, phy_delay_t delay, bit write);
      bit stuck = write ? write_eye_stuck : read_eye_stuck;
      for (int group = 0; group < DESKEW_GROUPS; group++) begin
        logic [DBI_BITS-1:0] dbi_pins = GROUP_DBI[group] & ~dbi_eye_set[pc];
        bit bad = write ? off_eye(
            delay.wr_code[group], write_eye_low[pc][group], write_eye_high[pc][group]
        ) : off_eye(
            delay.rd_code[group], read_eye_low[pc][group], read_eye_high[pc][group]
        );
        // DBI pins with eyes of their own
        if (dbi_eye_set[pc] != '0) begin
          for (int lane = 0; lane < DBI_BITS; lane++) begin
            bit lane_bad;
            if (!GROUP_DBI[group][lane] || !dbi_eye_set[pc][lane]) continue;
            lane_bad = write ? off_eye(delay.wr_code[group], dbi_write_eye_low[pc][lane],
                                       dbi_write_eye_high[pc][lane]) : off_eye(
                delay.rd_code[group], dbi_read_eye_low[pc][lane], dbi_read_eye_high[pc][lane]);
            if (lane_bad && stuck) pins.dbi[lane] = 1'b0;
            else if (lane_bad) pins.dbi[lane] = ~pins.dbi[lane];
          end
        end
        if (!bad) continue;
        if (stuck) begin
          pins.dq &= ~GROUP_DQ[group];
          pins.ecc &= ~GROUP_ECC[group];
          pins.dbi &= ~dbi_pins;
          pins.dpar &= ~GROUP_DPAR[group];
          if (!write && GROUP_SEV[group]) pins.sev = '0;
          continue;
        end
        pins.dq ^= GROUP_DQ[group];
        pins.ecc ^= GROUP_ECC[group];
        pins.dbi ^= dbi_pins;
        pins.dpar ^= GROUP_DPAR[group];
        if (!write && GROUP_SEV[group]) pins.sev = ~pins.sev;
      end
      return pins;
    endfunction

    // One write UI; returns the DPAR error seen at the pins (for DERR)
    function bit write_ui_step(int pc, longint ui, logic valid, ui_pins_t driven, phy_delay_t delay,
                               bit dpar_check);
      ui_pins_t received = '0;
      bit dpar_error = 1'b0;
      hbm3_burst burst;
      int index;
      logic [DBI_BITS-1:0] expected_dbi;
      logic [DQ_BITS-1:0] raw;

      // The eyes act on valid UI only
      if (valid) received = skew(driven, pc, delay, 1'b1);
      if (valid && dpar_check)
        dpar_error = ^{received.dq, received.dbi, received.ecc, received.dpar};

      if (!write_ui[pc].exists(ui)) begin
        if (valid)
          report.flag(V_WR_STRAY, 6 * (ui / UI_PER_CYCLE), $sformatf(
                      "write data valid on PC%0d at UI %0d with no write burst due", pc, ui));
        return dpar_error;
      end

      burst = write_ui[pc][ui];
      index = int'(ui - burst.start_ui);
      write_ui[pc].delete(ui);
      last_direction[pc] = DIR_WRITE;
      if (!valid) begin
        if (!burst.missing_flagged)
          report.flag(V_WR_MISSING, burst.command_half, $sformatf(
                      "write burst of PC%0d at UI %0d: UI %0d not valid", pc, burst.start_ui, index
                      ));
        burst.missing_flagged = 1'b1;
      end else begin
        // Rules on the pins as the controller drove them
        if (burst.dpar_enable && ^{driven.dq, driven.dbi, driven.ecc, driven.dpar} &&
            !burst.dpar_flagged) begin
          report.flag(
              V_WR_DPAR, burst.command_half, $sformatf(
              "write burst of PC%0d at UI %0d: DPAR odd in UI %0d", pc, burst.start_ui, index));
          burst.dpar_flagged = 1'b1;
        end
        if (burst.dbi_enable) begin
          raw = driven.dq;
          for (int lane = 0; lane < DBI_BITS; lane++) begin
            if (driven.dbi[lane]) raw[8*lane+:8] = ~raw[8*lane+:8];
            expected_dbi[lane] = dbi_invert(raw[8*lane+:8], write_previous[pc][8*lane+:8],
                                            write_previous_dbi[pc][lane]);
          end
          if (expected_dbi != driven.dbi && !burst.rule_flagged) begin
            report.flag(V_WR_DBI_RULE, burst.command_half, $sformatf(
                        "write burst of PC%0d UI %0d: DBI %b where DBIac gives %b",
                        pc,
                        index,
                        driven.dbi,
                        expected_dbi
                        ));
            burst.rule_flagged = 1'b1;
          end
        end
        write_previous[pc] = driven.dq;
        write_previous_dbi[pc] = burst.dbi_enable ? driven.dbi : '0;
        raw = driven.dq;
        if (burst.dbi_enable)
          for (int lane = 0; lane < DBI_BITS; lane++)
          if (driven.dbi[lane]) raw[8*lane+:8] = ~raw[8*lane+:8];
        burst.driven_data[DQ_BITS*index+:DQ_BITS] = raw;
        burst.driven_ecc[index] = driven.ecc;

        // Store what the device sampled
        raw = received.dq;
        if (burst.dbi_enable)
          for (int lane = 0; lane < DBI_BITS; lane++)
          if (received.dbi[lane]) raw[8*lane+:8] = ~raw[8*lane+:8];
        burst.value.data[DQ_BITS*index+:DQ_BITS] = raw;
        burst.value.ecc[index] = received.ecc;
        burst.value.dbi[index] = received.dbi;
        burst.value.dpar[index] = received.dpar;
      end
      if (index == BURST_UI - 1) begin
        if (!burst.missing_flagged) check_write_ecc(burst);
        storage.write(pc, burst.bank, burst.row, burst.col, burst.value);
      end
      return dpar_error;
    endfunction

    // Symbols of ECC1 and ECC0, bit u of each from UI u
    function logic [8*ECC_BITS-1:0] ecc_symbols(logic [BURST_UI-1:0][ECC_BITS-1:0] pins);
      logic [ECC_BITS-1:0][7:0] symbol;
      for (int u = 0; u < BURST_UI; u++)
      for (int pin = 0; pin < ECC_BITS; pin++) symbol[pin][u] = pins[u][pin];
      return symbol;
    endfunction

    // Host ECC set at initialization, in force at once
    function void set_host_ecc(host_ecc_e mode);
      host_ecc = mode;
      ecc_window_open = 1'b0;
      ecc_modes = '{mode};
      ecc_position = 0;
    endfunction

    // An update took this mode with its request
    function void request_host_ecc(host_ecc_e mode);
      if (!ecc_window_open) begin
        ecc_modes = '{host_ecc};
        ecc_position = 0;
        ecc_window_open = 1'b1;
      end
      ecc_modes.push_back(mode);
    endfunction

    // The last requested mode is in force
    function void commit_host_ecc();
      if (!ecc_window_open) return;
      host_ecc = ecc_modes[$];
      ecc_window_open = 1'b0;
    endfunction

    function bit ecc_matches(host_ecc_e mode, hbm3_burst burst,
                             logic [BURST_UI-1:0][ECC_BITS-1:0] code);
      case (mode)
        HOST_ECC_ON: return burst.training || burst.driven_ecc === code;
        HOST_ECC_OFF: return burst.driven_ecc === '0;
        default: return 1'b1;
      endcase
    endfunction

    function void count_ecc_check(host_ecc_e mode, hbm3_burst burst);
      case (mode)
        HOST_ECC_ON:
        if (burst.training) ecc_training_skips++;
        else ecc_code_checks++;
        HOST_ECC_OFF: ecc_zero_checks++;
        default: ;
      endcase
    endfunction

    function string ecc_mode_name(host_ecc_e mode);
      return mode == HOST_ECC_ON ? "the code" : mode == HOST_ECC_OFF ? "host ECC off" : "no check";
    endfunction

    // ECC pins of a whole write burst as the controller drove them. With host
    // ECC on they must hold the code's check symbols of the DQ message after
    // DBI decode, and with it off they must be low. Writes to the reserved
    // training row carry the deskew pattern on the ECC pins instead, so they
    // are checked only with host ECC off. A burst commanded while an update
    // is open may show the mode in force or a requested one, but the modes
    // must follow in request order, because each commit changes the mode of
    // the whole channel once.
    function void check_write_ecc(hbm3_burst burst);
      logic [BURST_UI-1:0][ECC_BITS-1:0] code;
      string allowed;
      code = rs_check::encode(burst.driven_data);
      if (!burst.ecc_window) begin
        if (host_ecc == HOST_ECC_UNCHECKED) return;
        if (ecc_matches(host_ecc, burst, code)) begin
          count_ecc_check(host_ecc, burst);
          return;
        end
        allowed = $sformatf("%s gives %h", ecc_mode_name(host_ecc),
                            ecc_symbols(host_ecc == HOST_ECC_ON ? code : '0));
      end else begin
        ecc_window_checks++;
        for (int k = ecc_position; k < ecc_modes.size(); k++) begin
          if (!ecc_matches(ecc_modes[k], burst, code)) continue;
          if (k != ecc_position) begin
            ecc_window_changes++;
            allowed = ecc_mode_name(ecc_modes[k]);
            $display("%s: T%0d.%0d write bursts of the channel show %s from here on", report.name,
                     burst.command_half / 2, 5 * (burst.command_half % 2), allowed);
            ecc_position = k;
          end
          count_ecc_check(ecc_modes[k], burst);
          return;
        end
        allowed = ecc_mode_name(ecc_modes[ecc_position]);
        allowed = $sformatf("an update in progress allows %s or a later requested mode (code %h)",
                            allowed, ecc_symbols(code));
      end
      report.flag(V_WR_ECC, burst.command_half, $sformatf(
                  "write burst of PC%0d at UI %0d: ECC1/ECC0 symbols %h where %s",
                  burst.pc,
                  burst.start_ui,
                  ecc_symbols(burst.driven_ecc),
                  allowed
                  ));
    endfunction

    // Injections are taken by a burst at its first UI
    function void take_injections(hbm3_burst burst);
      int pc = burst.pc;
      for (int i = 0; i < pin_faults[pc].size(); i++) begin
        if (pin_faults[pc][i].bursts == 0) continue;
        burst.faults.push_back(pin_faults[pc][i]);
        if (pin_faults[pc][i].bursts > 0) pin_faults[pc][i].bursts--;
      end
      burst.sev = '0;
      if (sev_bursts[pc] != 0) begin
        burst.sev = sev_code[pc];
        if (sev_bursts[pc] > 0) sev_bursts[pc]--;
      end
      burst.flip_dpar = (dpar_bursts[pc] != 0);
      if (dpar_bursts[pc] > 0) dpar_bursts[pc]--;
      burst.flip_dbi_lane = (dbi_bursts[pc] != 0) ? dbi_lane[pc] : -1;
      if (dbi_bursts[pc] > 0) dbi_bursts[pc]--;
    endfunction

    // Reads as the host ECC sees them: clean, one failed pin, or more
    function void cover_read(hbm3_burst burst);
      int pins[int];
      foreach (burst.faults[i]) pins[burst.faults[i].pin] = 1;
      if (pins.num() == 0) tb_cover_pkg::hit("ecc_clean");
      else if (pins.num() == 1) tb_cover_pkg::hit($sformatf("ecc_pin%0d", burst.faults[0].pin));
      else tb_cover_pkg::hit("ecc_uncorrectable");
      if (burst.flip_dpar) tb_cover_pkg::hit("dpar_read_error");
      if (burst.flip_dbi_lane >= 0) tb_cover_pkg::hit("dbi_read_error");
    endfunction

    function ui_pins_t apply_pin_fault(ui_pins_t pins, pin_fault_t fault);
      logic value;
      if (fault.pin < DQ_BITS) value = pins.dq[fault.pin];
      else value = pins.ecc[fault.pin-DQ_BITS];
      case (fault.mode)
        PIN_STUCK_0: value = 1'b0;
        PIN_STUCK_1: value = 1'b1;
        default: value = ~value;
      endcase
      if (fault.pin < DQ_BITS) pins.dq[fault.pin] = value;
      else pins.ecc[fault.pin-DQ_BITS] = value;
      return pins;
    endfunction

    // One read UI as the PHY captures it
    function ui_pins_t read_ui_step(int pc, longint ui, logic enable, phy_delay_t delay);
      ui_pins_t pins = '0;
      hbm3_burst burst;
      int index;
      logic [DQ_BITS-1:0] raw;

      if (!read_ui[pc].exists(ui)) begin
        if (enable)
          report.flag(V_RD_STRAY, 6 * (ui / UI_PER_CYCLE), $sformatf(
                      "read enable on PC%0d at UI %0d with no read data due", pc, ui));
        return pins;
      end

      burst = read_ui[pc][ui];
      index = int'(ui - burst.start_ui);
      read_ui[pc].delete(ui);
      if (index == 0) begin
        if (last_direction[pc] == DIR_WRITE) begin
          if (burst.dbi_enable) tb_cover_pkg::hit("dbi_reset_write_to_read");
          reset_read_state(pc);
        end
        take_injections(burst);
        cover_read(burst);
      end
      last_direction[pc] = DIR_READ;

      // DBIac against the last UI driven
      raw = burst.value.data[DQ_BITS*index+:DQ_BITS];
      pins.dq = raw;
      if (burst.dbi_enable) begin
        for (int lane = 0; lane < DBI_BITS; lane++) begin
          pins.dbi[lane] =
              dbi_invert(raw[8*lane+:8], read_previous[pc][8*lane+:8], read_previous_dbi[pc][lane]);
          if (pins.dbi[lane]) pins.dq[8*lane+:8] = ~raw[8*lane+:8];
        end
      end
      read_previous[pc] = pins.dq;
      read_previous_dbi[pc] = pins.dbi;
      pins.ecc = burst.value.ecc[index];
      pins.sev = burst.sev;
      pins.dpar = burst.dpar_enable ? ^{pins.dq, pins.dbi, pins.ecc} : 1'b0;

      // Faults between the device and the PHY
      foreach (burst.faults[i]) pins = apply_pin_fault(pins, burst.faults[i]);
      if (burst.flip_dpar && index == 0) pins.dpar = ~pins.dpar;
      if (burst.flip_dbi_lane >= 0 && index == 0) pins.dbi[burst.flip_dbi_lane] ^= 1'b1;
      pins = skew(pins, pc, delay, 1'b0);

      if (!enable && !burst.missing_flagged) begin
        report.flag(
            V_RD_UNCAPTURED, burst.command_half, $sformatf(
            "read burst of PC%0d at UI %0d: UI %0d has no read enable", pc, burst.start_ui, index));
        burst.missing_flagged = 1'b1;
      end
      return pins;
    endfunction
  endclass

endpackage
