// HBM3 channel model: one channel of two pseudo channels behind the 1:3 PHY
// frame. We sample the frame at each clock edge, decode the row and column
// truth tables half by half, check every command against our own bank and
// timing bookkeeping, and keep the data, refresh and RAA state of the device.
// Read data, AERR and DERR come back two cycles after the frame that caused
// them, the same delay the PHY adds to read data.
//
// Decisions where the documents leave room (tables cited are those of the HBM3
// operations chapter):
// - RNOP is R[2:0] = HHH with R3 either level. Outside power-down and
//   self-refresh HHH is always RNOP. Inside them HHHH on a rising edge is
//   PDX or SRX (the row truth table) and HHHL stays a NOP.
// - Commands still execute after a CA parity error (the MRS section says so
//   for MRS). AERR is high for the CK of the failed half. Parity is checked
//   from the CK after an MRS that sets MR0 OP6 and until tMOD after one that
//   clears it, never on PDX or SRX or inside power-down or self-refresh.
// - A write with a DPAR error is still written. DERR is high for the CK that
//   held the failed UI, except in WDQS-to-CK mode where it carries the phase
//   detector (high = Early, when the WDQS code is below the injected edge)
//   for every CK with WDQS running. After set_wdqs_period the detector repeats
//   every CK: codes from the edge up to half a CK above it read Late, the
//   next half CK reads Early, and so on in both directions. Noise flips each
//   DERR bit within a given distance of any transition with a given chance.
// - WDQS2CK is MR8 OP3, as the HBM3 operations chapter puts it;
//   set_wdqs2ck_bit moves it.
// - RFMpb follows REFpb for tRRD and tRREFD, because RFM is scheduled with the
//   same spacing as REF. An RFM the device ignores (Table 37) is counted as a
//   violation and changes nothing. MMT is checked only where RFM is recognized,
//   unless set_raa_limit_always asks for it everywhere. The controller keeps
//   RAAMMT as its own limit whenever RAA counting is on, and tests of that
//   limit on a device that ignores RFM use it.
// - A deskew group whose code lies off its eye has its pins inverted, or,
//   after set_write_eye_stuck, an off-eye write stores them low, so that a
//   write and a read both off their eyes do not pass. After
//   set_read_eye_stuck an off-eye read is received low, because with read
//   DBI on a byte whose pins are all inverted still decodes right. Groups follow Tables 38
//   and 39, with ECC in T0, DPAR in T1, DBI in T2 and T5 and, on reads, SEV
//   in T3. A DBI pin given its own eye (set_dbi_eye) follows that eye at its
//   group's codes instead of the group's eye.
// - A host write with any UI sent on a write code off the eye of its group,
//   or with write DBI on off the eye of a DBI pin that has its own, is a
//   violation, flagged once per burst. Writes to the reserved training row are
//   left out, because a deskew sweep sends them on codes that may lie off the
//   eye, and the testbench must name that row before the sweep. A test that
//   moves an eye on purpose under host writes asks for them to be counted
//   instead (expect_write_off_eye).
// - WDQS pulses are counted per PC, two per CK with wdqs_run high in
//   WDQS-to-CK mode. Run bits outside the mode and cycles whose run bits
//   differ are counted apart.
// - RESET_n low clears every bank, timer, MR, ledger and DBI state but keeps
//   the stored data. Refresh obligations start one tREFI after RESET_n rises
//   and stop during self-refresh. A self-refresh of at least tRAASRF clears
//   RAA.
// - A new tREFI keeps the time since the last charge, as the interface
//   document gives it for a commit, and a time that already holds the new
//   tREFI is charged once at the change. The testbench passes the timing
//   when it reads UPDATE_BUSY low, a few cycles after the commit. A shorter
//   tREFI is then charged up to that late, and the old tREFI can still make
//   one charge in those cycles.
// - A rolling tREFI holds the refreshes paid at halves in (now - tREFI, now],
//   with the tREFI in force at each moment, as the specification gives it. A
//   payment leaves once it is one tREFI old, and a rise does not bring it
//   back. The ledger takes a change when the testbench hands it over, so a
//   rise handed over after the commit drops the payments that leave in
//   between, which the specification would keep.
// - MRS and SRE need every bank of both PCs idle, with tRP, tRFCab and tRFCpb
//   over. PDE needs no idle bank. WDQS-to-CK mode takes REF, RFM, NOPs and MRS.
// - Bank groups are counted per SID. Reads to another SID need tCCDR as well
//   as tCCDS, and writes to another SID need tCCDS.
// - A row command on the second rising edge of an ACT whose R0 and R1 are
//   high reads as the ACT's row address, as it would in the device.
// - The device timing comes from the testbench. MRS sets only the MR-held
//   values: RL (MR2), WL (MR1), the auto-precharge WR, RAS and RTP (MR3, MR4,
//   MR6), MR0 and MR8.
// - Every violation is counted and reported with $error. The write DBIac rule
//   is checked against the last UI driven on the write lanes.
// - The ECC pins of a write burst are checked as driven, before any eye skew,
//   against our own RS(34,32) encoder of the DQ message after DBI decode, or
//   against zero with host ECC off. The controller's ECC_EN is not on the
//   pins, so the check runs only once the testbench passes the mode, and
//   writes to the reserved training row are left out while host ECC is on.
// - An update changes the mode at its commit, which the testbench sees only
//   as UPDATE_BUSY low in a later register read. Writes commanded between
//   the request and that read may carry the old or the requested mode, but
//   once a burst shows a later requested mode no burst may go back.
// - Times in messages and in the log are halves from the first clock edge.
//
// Testbench interface (call through the instance):
//   set_config / get_config         whole model_cfg_t (timing, device RFM and ARFM
//                                   bits, RAA thresholds per level, tRAASRF, init)
//   set_timing(timing_t)            device timing, default the standard set
//   set_device_rfm(rfm, arfm)       DEVICE_ID RFM and ARFM bits
//   set_raa_level(level, imt, mmt, dec), set_raasrf(ck)
//   set_raa_limit_always(on)        check RAAMMT also where RFM is not recognized
//   set_refresh_device(refresh_cfg_t)   the same, from the refresh registers
//   set_storage_init(random, seed)  never-written bursts read random or zero
//   set_train_row(pc, enable, row)  reserved training row, which names a wake
//                                   and whose writes skip the eye check
//   set_host_ecc(mode)              ECC pins checked as code, as zero, or not
//   request_host_ecc(mode)          an update took this mode with its request
//   commit_host_ecc()               the last requested mode is in force
//   ecc_checks(code, zero)          write bursts checked so far in each mode
//   set_wdqs2ck_bit(bit), set_wdqs_edge(pc, code)
//   set_wdqs_period(pc, half_ck)    codes per half CK, 0 for a single edge
//   set_wdqs_noise(pc, width, percent)
//   set_dbi_eye(pc, lane, write_low, write_high, read_low, read_high),
//   clear_dbi_eyes()
//   set_read_eye(pc, group, low, high), set_write_eye(pc, group, low, high)
//   set_write_eye_stuck(bit)        off-eye writes store the group's pins low
//                                   instead of inverted
//   set_read_eye_stuck(bit)         off-eye reads are received low instead of
//                                   inverted
//   expect_write_off_eye(bit), write_off_eye_count()
//                                   host write bursts off their eye counted,
//                                   not flagged
//   wdqs_count_clear(), wdqs_pulse_count(pc), wdqs_stray_count(pc),
//   wdqs_split_count(pc), wdqs_first_run(pc), wdqs_last_run(pc)
//   inject_read_pin(pc, pin, mode, bursts)  pin 0..31 DQ, 32..33 ECC
//   inject_sev(pc, code, bursts), inject_read_dpar(pc, bursts),
//   inject_read_dbi(pc, lane, bursts), clear_injections(pc)
//                                   bursts < 0 means every read burst
//   inject_aerr(per_ck)             AERR bits ORed into the next cycle's output
//   expect_violation(kind, on)      report that kind as info, not as an error
//   violation_count(kind), violation_total(), last_violation()
//   log_size(), log_entry(index), log_clear(), set_log_limit(entries)
//                                   the log keeps the newest entries, 100000 by default
//   refresh_debt(pc, sid), refresh_round_mask(pc, sid), refresh_round_open(pc),
//   refresh_window(pc, sid),
//   refresh_next_due()              half of the next tREFI accrual, -1 in
//                                   self-refresh and before the count starts
//   start_refresh_count()           refresh is enabled after initialization;
//                                   with REFI_FROM_ENABLE the tREFI count
//                                   waits for it after every device reset
//   raa_count(pc, bank), arfm_level(), mr_value(address), now_half(),
//   bank_open(pc, bank), power_state()
//   backdoor_write(pc, bank, row, col, burst), backdoor_read(...), backdoor_written(...)
module hbm3_channel_model
  import chw_pkg::*;
  import hbm3_model_pkg::*;
  import hbm3_storage_pkg::*;
  import hbm3_refresh_pkg::*;
  import hbm3_timing_pkg::*;
  import hbm3_data_pkg::*;
#(
    parameter int SID_BITS = 2,
    parameter int CHANNEL  = 0,
    parameter bit REFI_FROM_ENABLE = 1'b0
) (
    input logic clk,
    input phy_cmd_t phy_cmd,
    input phy_wr_t phy_wr[2],
    input logic [11:0] phy_rd_en[2],
    output phy_rd_t phy_rd[2],
    output logic [2:0] phy_aerr,
    output logic [2:0] phy_derr[2],
    input phy_delay_t phy_delay[2],
    input logic phy_reset_n
);

  localparam int NUM_SIDS = 1 << SID_BITS;
  localparam int NUM_BANKS = BANKS_PER_SID << SID_BITS;

  // Model state
  hbm3_report report = new($sformatf("hbm3 ch%0d", CHANNEL));
  hbm3_storage storage = new();
  hbm3_refresh_ledger ledger = new(report, NUM_SIDS);
  hbm3_timing_checker timing = new(report, NUM_BANKS);
  hbm3_data_bus data_bus = new(report, storage);
  model_cfg_t cfg = default_cfg();
  cmd_log_t command_log[$];
  int log_limit = 100_000;
  int wdqs_edge[MAX_PCS] = '{128, 128};
  int wdqs_half_ck[MAX_PCS] = '{0, 0};
  int wdqs_noise_width[MAX_PCS] = '{0, 0};
  int wdqs_noise_percent[MAX_PCS] = '{0, 0};
  longint wdqs_pulses[MAX_PCS] = '{0, 0};
  longint wdqs_stray_ck[MAX_PCS] = '{0, 0};
  longint wdqs_split_cycles[MAX_PCS] = '{0, 0};
  longint wdqs_first_half[MAX_PCS] = '{NEVER, NEVER};
  longint wdqs_last_half[MAX_PCS] = '{NEVER, NEVER};

  logic [7:0] mr[MR_COUNT];
  longint frame;
  longint parity_on_from;
  longint parity_off_until;

  // Decoder state
  int act_stage;
  int act_pc;
  int act_bank;
  logic [6:0] act_row_high;
  bit power_entry_pending;
  logic [ROW_PINS-1:0] power_entry_pins;
  longint power_entry_half;
  bit rise_valid;
  cmd_e rise_cmd;
  int rise_pc;
  int rise_bank;
  bit rise_busy;
  bit need_cnop;
  int need_cnop_pc;
  bit mrs_this_ck;
  bit skip_parity[2];

  // Host write bursts off their write eye, the last one per PC
  hbm3_burst off_eye_burst[MAX_PCS];
  bit off_eye_expected = 1'b0;
  int off_eye_bursts = 0;

  // Outputs of the frame just decoded, driven one clock later
  phy_rd_t read_next[2];
  logic [2:0] aerr_next;
  logic [2:0] aerr_inject;
  logic [2:0] derr_next[2];

  // ---------------------------------------------------------------------------
  // MR-held values

  function automatic int read_latency();
    return int'(mr[2]);
  endfunction

  function automatic int write_latency();
    return int'(mr[1][4:0]);
  endfunction

  function automatic bit wdqs_training();
    return mr[8][cfg.wdqs2ck_bit];
  endfunction

  function automatic int arfm_level();
    return int'(mr[8][5:4]);
  endfunction

  // Table 37
  function automatic bit rfm_recognized();
    if (arfm_level() == 0) return cfg.dev_rfm;
    return cfg.dev_arfm;
  endfunction

  function automatic void reset_mode_registers();
    foreach (mr[i]) mr[i] = '0;
    mr[1] = 8'd8;
    mr[2] = 8'd16;
    mr[3] = 8'd23;
    mr[4] = 8'd48;
    mr[6] = 8'd8;
    parity_on_from = 0;
    parity_off_until = NEVER;
  endfunction

  function automatic bit parity_active(longint half);
    return (mr[0][6] && half >= parity_on_from) || half < parity_off_until;
  endfunction

  // ---------------------------------------------------------------------------
  // Cover points

  // An MRS counts as under traffic within 200 cycles of a column command
  localparam longint TRAFFIC_HALVES = 200 * HALVES_PER_CYCLE;

  longint cover_last_column = NEVER;
  cmd_e cover_exit;
  bit cover_exit_pending;

  // Reserved training row of each PC, as the testbench programs it
  bit train_row_valid[MAX_PCS] = '{1'b0, 1'b0};
  int train_row[MAX_PCS] = '{0, 0};

  function automatic bit training_row(int pc, int bank, int row);
    return train_row_valid[pc] && bank == 0 && row == train_row[pc];
  endfunction

  // An alignment starts with the MR8 write that sets WDQS2CK and a deskew
  // window with the ACT of bank 0 on the reserved row
  function automatic string wake_class(cmd_e cmd, int pc, int bank, int row, int mr_addr,
                                       int mr_op);
    case (cmd)
      CMD_MRS: return (mr_addr == 8 && mr_op[cfg.wdqs2ck_bit]) ? "training" : "mrs";
      CMD_REFAB, CMD_REFPB, CMD_RFMAB, CMD_RFMPB: return "refresh";
      CMD_PDE, CMD_SRE: return "entry";
      CMD_ACT:
      return training_row(pc, bank, row) ? "training" : "traffic";
      default: return "traffic";
    endcase
  endfunction

  function automatic void cover_command(cmd_e cmd, int pc, int bank, int row, int mr_addr,
                                        int mr_op, longint half);
    longint start = (cmd == CMD_ACT) ? half - 2 : half;
    int slot = int'(start % HALVES_PER_CYCLE);

    // The next command after PDX or SRX names the wake. Precharges are passed
    // over, because an update or an alignment closes the banks first.
    if (cover_exit_pending && !(cmd inside {CMD_PDX, CMD_SRX, CMD_PREPB, CMD_PREAB})) begin
      tb_cover_pkg::hit(
          $sformatf("wake_%s_%s", cover_exit.name(), wake_class(cmd, pc, bank, row, mr_addr, mr_op)
          ));
      cover_exit_pending = 1'b0;
    end

    case (cmd)
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        tb_cover_pkg::hit($sformatf("column_slot%0d_pc%0d", slot / 2, pc));
        cover_last_column = half;
      end
      CMD_MRS: begin
        tb_cover_pkg::hit($sformatf("mrs_mr%0d", mr_addr));
        if (half - cover_last_column <= TRAFFIC_HALVES)
          tb_cover_pkg::hit($sformatf("mrs_mr%0d_under_traffic", mr_addr));
      end
      default: begin
        tb_cover_pkg::hit($sformatf("row_half%0d", slot));
        tb_cover_pkg::hit($sformatf("row_%s", cmd.name()));
        if (cmd == CMD_ACT && slot == HALVES_PER_CYCLE - 2) tb_cover_pkg::hit("act_spill");
        if (cmd inside {CMD_PDX, CMD_SRX}) begin
          cover_exit = cmd;
          cover_exit_pending = 1'b1;
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Command log

  function automatic void log_command(cmd_e cmd, int pc, int bank, int row, int col, int mr_addr,
                                      int mr_op, longint half);
    cmd_log_t entry;
    entry.cmd = cmd;
    entry.pc = pc;
    entry.bank = bank;
    entry.row = row;
    entry.col = col;
    entry.mr_addr = mr_addr;
    entry.mr_op = mr_op;
    entry.half = half;
    cover_command(cmd, pc, bank, row, mr_addr, mr_op, half);
    command_log.push_back(entry);
    if (command_log.size() > log_limit) void'(command_log.pop_front());
  endfunction

  function automatic void check_training(string what, longint half);
    if (wdqs_training())
      report.flag(V_TRAIN_MODE, half, $sformatf("%s in WDQS-to-CK training mode", what));
  endfunction

  // ---------------------------------------------------------------------------
  // Row commands

  function automatic void run_precharge(bit all_banks, int pc, int bank, longint half);
    string what = all_banks ? $sformatf(
        "PREab PC%0d", pc
    ) : $sformatf(
        "PREpb PC%0d bank %0d", pc, bank
    );
    check_training(what, half);
    log_command(all_banks ? CMD_PREAB : CMD_PREPB, pc, bank, 0, 0, 0, 0, half);
    if (all_banks) timing.precharge_all(pc, half);
    else timing.precharge_bank(pc, bank, half, 1'b1);
  endfunction

  function automatic void run_activate(logic [ROW_PINS-1:0] pins, longint half);
    int row = int'({act_row_high, pins[9:2]});
    raa_level_t level = cfg.level[arfm_level()];
    check_training("ACT", half);
    log_command(CMD_ACT, act_pc, act_bank, row, 0, 0, 0, half);
    timing.act(act_pc, act_bank, row, half);
    ledger.activate(act_pc, act_bank, half, rfm_recognized() || cfg.raa_limit_always, level.mmt);
    if (rfm_recognized() && ledger.raa[act_pc][act_bank] >= level.mmt)
      tb_cover_pkg::hit("raa_at_mmt");
    if (!rfm_recognized() && ledger.raa[act_pc][act_bank] >= level.imt)
      tb_cover_pkg::hit("rfm_blocked_by_table37");
  endfunction

  function automatic void run_refresh(bit rfm, bit per_bank, int pc, int bank, longint half);
    raa_level_t level = cfg.level[arfm_level()];
    cmd_e cmd = rfm ? (per_bank ? CMD_RFMPB : CMD_RFMAB) : (per_bank ? CMD_REFPB : CMD_REFAB);
    log_command(cmd, pc, bank, 0, 0, 0, 0, half);
    if (rfm && !rfm_recognized()) begin
      report.flag(V_RFM_IGNORED, half, $sformatf(
                  "%s at ARFM level %0d, which the device treats as RNOP", cmd.name(), arfm_level()
                  ));
      return;
    end
    need_cnop = 1'b1;
    need_cnop_pc = pc;
    if (!per_bank && !rfm && ledger.round_open(pc)) tb_cover_pkg::hit("refab_inside_round");
    if (per_bank) begin
      timing.refresh_bank(pc, bank, rfm, half, ledger.round_done_half[pc]);
      if (rfm) ledger.rfm_bank(pc, bank, level.imt);
      else ledger.refresh_bank(pc, bank, half, level.dec);
    end else begin
      timing.refresh_all(pc, rfm, half, ledger.round_done_half[pc]);
      if (rfm) ledger.rfm_all(pc, level.imt);
      else ledger.refresh_all(pc, half, level.dec);
    end
  endfunction

  // Falling-edge PRE beside the rising-edge command of the same CK (Table 32)
  function automatic bit pairing_allowed(bit all_banks, int pc, int bank);
    if (!rise_valid) return 1'b1;
    if (rise_cmd inside {CMD_PDE, CMD_SRE, CMD_PDX, CMD_SRX}) return 1'b0;
    if (pc != rise_pc) return 1'b1;
    if (all_banks) return 1'b0;
    if (rise_cmd inside {CMD_ACT, CMD_PREPB, CMD_REFPB, CMD_RFMPB}) return bank != rise_bank;
    return 1'b0;
  endfunction

  function automatic void power_exit(longint half);
    bit from_self_refresh = timing.power_exit(half);
    rise_valid = 1'b1;
    rise_cmd   = from_self_refresh ? CMD_SRX : CMD_PDX;
    log_command(rise_cmd, 0, 0, 0, 0, 0, 0, half);
    if (!from_self_refresh) return;
    ledger.thaw(half);
    if (half - timing.sr_entry_half >= 2 * longint'(cfg.raasrf_ck)) ledger.clear_raa();
    if (mr[0][0]) tb_cover_pkg::hit("dbi_reset_srx");
    for (int pc = 0; pc < MAX_PCS; pc++) data_bus.reset_read_state(pc);
  endfunction

  function automatic void decode_rise(logic [ROW_PINS-1:0] pins, longint half);
    int pc = int'(pins[3]);
    int sid = (SID_BITS > 0) ? int'(pins[5:4]) % NUM_SIDS : 0;
    int bank = sid * BANKS_PER_SID + int'(pins[9:6]);

    rise_valid  = 1'b0;
    rise_busy   = 1'b0;
    need_cnop   = 1'b0;
    mrs_this_ck = 1'b0;

    // Power-down and self-refresh take only NOPs and the exit
    if (timing.power != PWR_ACTIVE) begin
      skip_parity[0] = 1'b1;
      if (pins[2:0] != 3'b111)
        report.flag(V_POWER_STATE, half, $sformatf("row pins %b in %s", pins, timing.power.name()));
      else if (pins[3]) power_exit(half);
      return;
    end

    // Second rising edge of an ACT
    if (act_stage == 2) begin
      act_stage = 0;
      if (pins[0] && pins[1]) begin
        rise_valid = 1'b1;
        rise_busy = 1'b1;
        rise_cmd = CMD_ACT;
        rise_pc = act_pc;
        rise_bank = act_bank;
        run_activate(pins, half);
        return;
      end
      report.flag(V_ACT_BROKEN, half, $sformatf("ACT second rising edge has R0 R1 = %b", pins[1:0]
                  ));
    end

    rise_busy = (pins[2:0] != 3'b111);
    rise_pc   = pc;
    rise_bank = bank;
    case ({
      pins[0], pins[1], pins[2]
    })
      3'b111: ;
      3'b011: begin
        act_stage = 1;
        act_pc = pc;
        act_bank = bank;
      end
      3'b100: begin
        rise_valid = 1'b1;
        rise_cmd   = CMD_PREPB;
        run_precharge(1'b0, pc, bank, half);
      end
      3'b101: begin
        rise_valid = 1'b1;
        rise_cmd   = CMD_PREAB;
        run_precharge(1'b1, pc, bank, half);
      end
      3'b000, 3'b001: begin
        rise_valid = 1'b1;
        rise_cmd   = pins[2] ? CMD_RFMPB : CMD_REFPB;
        run_refresh(pins[2], 1'b1, pc, bank, half);
      end
      3'b110: begin
        rise_valid = 1'b1;
        rise_cmd   = pins[8] ? CMD_RFMAB : CMD_REFAB;
        run_refresh(pins[8], 1'b0, pc, bank, half);
      end
      default: begin
        rise_valid = 1'b1;
        rise_cmd   = pins[3] ? CMD_PDE : CMD_SRE;
        check_training(rise_cmd.name(), half);
        power_entry_pending = 1'b1;
        power_entry_pins = pins;
        power_entry_half = half;
        need_cnop = 1'b1;
        need_cnop_pc = -1;
      end
    endcase
  endfunction

  function automatic void decode_fall(logic [ROW_PINS-1:0] pins, longint half);
    int pc = int'(pins[3]);
    int sid = (SID_BITS > 0) ? int'(pins[5:4]) % NUM_SIDS : 0;
    int bank = sid * BANKS_PER_SID + int'(pins[9:6]);
    bit all_banks;

    // PDE and SRE hold the same pins for both edges of their CK
    if (power_entry_pending) begin
      power_entry_pending = 1'b0;
      if (pins != power_entry_pins) begin
        report.flag(V_FALLING_EDGE, half, $sformatf(
                    "%s not repeated on the falling edge (%b)", rise_cmd.name(), pins));
        return;
      end
      log_command(rise_cmd, 0, 0, 0, 0, 0, 0, power_entry_half);
      if (rise_cmd == CMD_PDE) begin
        timing.power_down_entry(power_entry_half);
      end else begin
        timing.self_refresh_entry(power_entry_half);
        ledger.freeze(power_entry_half);
      end
      return;
    end

    if (timing.power != PWR_ACTIVE) begin
      skip_parity[1] = 1'b1;
      if (pins[2:0] != 3'b111)
        report.flag(V_POWER_STATE, half, $sformatf("row pins %b in %s", pins, timing.power.name()));
      return;
    end

    // Falling edge inside an ACT
    if (act_stage == 1) begin
      if (pins[0] && pins[1]) begin
        act_row_high = pins[8:2];
        act_stage = 2;
        return;
      end
      act_stage = 0;
      report.flag(V_ACT_BROKEN, half, $sformatf("ACT falling edge has R0 R1 = %b", pins[1:0]));
    end

    if (pins[2:0] == 3'b111) return;
    if (!(pins[0] && !pins[1])) begin
      report.flag(V_FALLING_EDGE, half, $sformatf(
                  "rising-edge-only command on a falling edge (R2..R0 = %b)", pins[2:0]));
      return;
    end

    all_banks = pins[2];
    if (mrs_this_ck) report.flag(V_RNOP_BESIDE_MRS, half, "PRE on the falling edge of an MRS");
    if (!pairing_allowed(all_banks, pc, bank))
      report.flag(V_PAIRING, half, $sformatf(
                  "%s PC%0d bank %0d on the falling edge after %s PC%0d bank %0d",
                  all_banks ? "PREab" : "PREpb",
                  pc,
                  bank,
                  rise_cmd.name(),
                  rise_pc,
                  rise_bank
                  ));
    else if (rise_valid)
      tb_cover_pkg::hit($sformatf(
                        "pair_%s+%s_%s_pc",
                        rise_cmd.name(),
                        all_banks ? "PREAB" : "PREPB",
                        (pc == rise_pc) ? "same" : "other"
                        ));
    run_precharge(all_banks, pc, bank, half);
  endfunction

  // ---------------------------------------------------------------------------
  // Column commands and mode registers

  function automatic void write_mode_register(int address, logic [7:0] op, longint half);
    logic [7:0] previous = mr[address];
    mr[address] = op;
    if (address == 0) begin
      if (op[6] && !previous[6]) parity_on_from = half + 2;
      if (!op[6] && previous[6]) parity_off_until = half + 2 * longint'(timing.t.mod);
    end
    if (address == 8) begin
      tb_cover_pkg::hit($sformatf("arfm_level%0d", op[5:4]));
      if (op[5:4] != previous[5:4]) tb_cover_pkg::hit("arfm_change");
      if (op[5:4] != previous[5:4] && !ledger.raa_all_zero())
        report.flag(V_ARFM_RAA, half, $sformatf(
                    "ARFM level %0d -> %0d with RAA not zero", previous[5:4], op[5:4]));
      if (op[5:4] != 0 && !cfg.dev_arfm)
        report.flag(V_ARFM_ILLEGAL, half, $sformatf(
                    "ARFM level %0d on a device without ARFM", op[5:4]));
    end
    if (mr[0][0]) tb_cover_pkg::hit("dbi_reset_mrs");
    for (int pc = 0; pc < MAX_PCS; pc++) data_bus.reset_read_state(pc);
  endfunction

  function automatic void decode_column(logic [COL_PINS-1:0] rise, logic [COL_PINS-1:0] fall,
                                        longint half);
    logic [2:0] kind = {rise[0], rise[1], rise[2]};
    int pc = int'(rise[4]);
    int sid = (SID_BITS > 0) ? int'(rise[6:5]) % NUM_SIDS : 0;
    int bank = sid * BANKS_PER_SID + int'({fall[2:0], rise[7]});
    int col = int'(fall[7:3]);
    longint ck_index = half >>> 1;
    bit write = !rise[2];
    bit auto_pre = rise[3];
    int row;
    int address;
    logic [7:0] op;
    cmd_e cmd;

    // Column pins are don't care in power-down and self-refresh
    if (timing.power != PWR_ACTIVE) return;
    if (kind == 3'b111) return;

    if (need_cnop && (need_cnop_pc < 0 || kind == 3'b000 || pc == need_cnop_pc))
      report.flag(V_CNOP_BESIDE, half, $sformatf(
                  "column command beside %s needs CNOP for its PC", rise_cmd.name()));

    case (kind)
      3'b101, 3'b100: begin
        cmd = write ? (auto_pre ? CMD_WRA : CMD_WR) : (auto_pre ? CMD_RDA : CMD_RD);
        row = timing.open_row[pc][bank];
        check_training(cmd.name(), half);
        log_command(cmd, pc, bank, row, col, 0, 0, half);
        timing.column(pc, bank, write, auto_pre, half, write_latency(), int'(mr[6][3:0]),
                      int'(mr[3]), int'(mr[4]));
        if (write)
          data_bus.schedule_write(pc, bank, row, col, UI_PER_CK * (ck_index + write_latency()),
                                  half, mr[0][1], mr[0][5], training_row(pc, bank, row));
        else
          data_bus.schedule_read(pc, bank, row, col, UI_PER_CK * (ck_index + read_latency()), half,
                                 mr[0][0], mr[0][4]);
      end
      3'b000: begin
        address = int'({rise[3], fall[2:0], rise[7]});
        op = {rise[6:4], fall[7:3]};
        mrs_this_ck = 1'b1;
        if (rise_busy) report.flag(V_RNOP_BESIDE_MRS, half, "row command in the CK of an MRS");
        log_command(CMD_MRS, 0, 0, 0, 0, address, int'(op), half);
        timing.mrs(half);
        write_mode_register(address, op, half);
      end
      default: report.flag(V_DECODE, half, $sformatf("reserved column encoding %b/%b", rise, fall));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Frame processing

  // Even parity over R, ARFU, the C edge of the half and APAR
  function automatic void check_parity(int slot, longint half, bit skip);
    logic failed = ^{phy_cmd.row[slot], phy_cmd.arfu[slot], phy_cmd.col[slot/2][slot%2],
                     phy_cmd.apar[slot]};
    if (!failed) return;
    if (!skip && parity_active(half)) begin
      report.flag(V_CA_PARITY, half, "APAR does not give even parity");
      aerr_next[slot/2] = 1'b1;
    end else begin
      report.flag(V_APAR_UNCHECKED, half, "APAR wrong while CA parity is not checked");
    end
  endfunction

  function automatic void decode_frame();
    longint base = HALVES_PER_CYCLE * frame;
    ledger.advance(base);
    if ($isunknown(phy_cmd)) begin
      report.flag(V_DECODE, base, "unknown value on the command pins");
      return;
    end
    for (int ck = 0; ck < CK_PER_CYCLE; ck++) begin
      skip_parity = '{1'b0, 1'b0};
      decode_rise(phy_cmd.row[2*ck], base + 2 * ck);
      decode_column(phy_cmd.col[ck][0], phy_cmd.col[ck][1], base + 2 * ck);
      decode_fall(phy_cmd.row[2*ck+1], base + 2 * ck + 1);
      check_parity(2 * ck, base + 2 * ck, skip_parity[0]);
      check_parity(2 * ck + 1, base + 2 * ck + 1, skip_parity[1]);
    end
  endfunction

  // Host write UI against the write eyes at the codes it is sent on
  function automatic void check_write_eye(int pc, longint ui, bit valid);
    hbm3_burst burst;
    phy_delay_t delay;
    string where;
    if (!valid || !data_bus.write_ui[pc].exists(ui)) return;
    delay = phy_delay[pc];
    where = "";
    burst = data_bus.write_ui[pc][ui];
    if (burst.training || burst == off_eye_burst[pc]) return;

    for (int group = 0; group < DESKEW_GROUPS; group++) begin
      int code = int'(delay.wr_code[group]);
      int low = data_bus.write_eye_low[pc][group];
      int high = data_bus.write_eye_high[pc][group];
      if (data_bus.off_eye(code, low, high))
        where = {where, $sformatf(" T%0d code %0d eye %0d..%0d", group, code, low, high)};
      if (!burst.dbi_enable) continue;
      for (int lane = 0; lane < DBI_BITS; lane++) begin
        if (!GROUP_DBI[group][lane] || !data_bus.dbi_eye_set[pc][lane]) continue;
        low  = data_bus.dbi_write_eye_low[pc][lane];
        high = data_bus.dbi_write_eye_high[pc][lane];
        if (data_bus.off_eye(code, low, high))
          where = {where, $sformatf(" DBI%0d code %0d eye %0d..%0d", lane, code, low, high)};
      end
    end
    if (where == "") return;

    off_eye_burst[pc] = burst;
    off_eye_bursts++;
    if (off_eye_expected) return;
    report.flag(V_WR_OFF_EYE, burst.command_half, $sformatf(
                "host write of PC%0d bank %0d row %0d col %0d, UI %0d off its write eye:%s",
                pc,
                burst.bank,
                burst.row,
                burst.col,
                ui - burst.start_ui,
                where
                ));
  endfunction

  // A PC with no valid write UI, no read enable and no burst due in this
  // cycle has nothing to check or drive, so its UI are skipped
  function automatic bit lanes_idle(int pc);
    longint first_ui = UI_PER_CYCLE * frame;
    longint due;
    if ($countones(phy_wr[pc].valid) != 0 || $countones(phy_rd_en[pc]) != 0) return 1'b0;
    if (data_bus.write_ui[pc].first(due) && due < first_ui + UI_PER_CYCLE) return 1'b0;
    if (data_bus.read_ui[pc].first(due) && due < first_ui + UI_PER_CYCLE) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void data_frame();
    ui_pins_t driven;
    ui_pins_t captured;
    longint ui;
    bit dpar_error;
    for (int pc = 0; pc < MAX_PCS; pc++) begin
      if (!lanes_idle(pc)) begin
        for (int slot = 0; slot < UI_PER_CYCLE; slot++) begin
          ui = UI_PER_CYCLE * frame + slot;
          driven.dq = phy_wr[pc].dq[slot];
          driven.dbi = phy_wr[pc].dbi[slot];
          driven.ecc = phy_wr[pc].ecc[slot];
          driven.sev = '0;
          driven.dpar = phy_wr[pc].dpar[slot];
          check_write_eye(pc, ui, phy_wr[pc].valid[slot] === 1'b1);
          dpar_error = data_bus.write_ui_step(pc, ui, phy_wr[pc].valid[slot] === 1'b1, driven,
                                              phy_delay[pc], mr[0][5]);
          if (dpar_error && !wdqs_training()) begin
            derr_next[pc][slot/UI_PER_CK] = 1'b1;
            tb_cover_pkg::hit("dpar_write_error");
          end

          captured = data_bus.read_ui_step(pc, ui, phy_rd_en[pc][slot] === 1'b1, phy_delay[pc]);
          read_next[pc].valid[slot] = (phy_rd_en[pc][slot] === 1'b1);
          read_next[pc].dq[slot] = captured.dq;
          read_next[pc].dbi[slot] = captured.dbi;
          read_next[pc].ecc[slot] = captured.ecc;
          read_next[pc].sev[slot] = captured.sev;
          read_next[pc].dpar[slot] = captured.dpar;
        end
      end

      // Phase detector while WDQS runs in WDQS-to-CK mode
      if (wdqs_training())
        for (int ck = 0; ck < CK_PER_CYCLE; ck++)
        derr_next[pc][ck] = phy_delay[pc].wdqs_run[ck] &&
            wdqs_early(pc, int'(phy_delay[pc].wdqs_code));
      count_wdqs(pc);
    end
  endfunction

  // Phase detector of one CK, with the noise near a transition
  function automatic bit wdqs_early(int pc, int code);
    int half = wdqs_half_ck[pc];
    int offset = code - wdqs_edge[pc];
    int distance;
    bit early;
    if (half <= 0) begin
      early = offset < 0;
      distance = (offset < 0) ? -offset - 1 : offset;
    end else begin
      int phase = ((offset % (2 * half)) + 2 * half) % (2 * half);
      int inside_band = phase % half;
      early = phase >= half;
      distance = (inside_band < half - inside_band - 1) ? inside_band : half - inside_band - 1;
    end
    if (distance < wdqs_noise_width[pc] && $urandom_range(99) < wdqs_noise_percent[pc])
      early = !early;
    return early;
  endfunction

  function automatic void count_wdqs(int pc);
    logic [CK_PER_CYCLE-1:0] run = phy_delay[pc].wdqs_run;
    longint half;
    if (run !== '0 && run !== '1) wdqs_split_cycles[pc]++;
    for (int ck = 0; ck < CK_PER_CYCLE; ck++) begin
      if (run[ck] !== 1'b1) continue;
      if (!wdqs_training()) begin
        wdqs_stray_ck[pc]++;
        continue;
      end
      half = HALVES_PER_CYCLE * frame + 2 * ck;
      wdqs_pulses[pc] += 2;
      if (wdqs_first_half[pc] == NEVER) wdqs_first_half[pc] = half;
      wdqs_last_half[pc] = half;
    end
  endfunction

  function automatic void reset_device();
    timing.reset();
    data_bus.reset();
    ledger.reset(HALVES_PER_CYCLE * (frame + 1), int'(cfg.timing.refi), REFI_FROM_ENABLE);
    reset_mode_registers();
    act_stage = 0;
    power_entry_pending = 1'b0;
    rise_valid = 1'b0;
    rise_busy = 1'b0;
    need_cnop = 1'b0;
    mrs_this_ck = 1'b0;
  endfunction

  initial begin
    frame = 0;
    storage.random_init = cfg.random_init;
    storage.seed = cfg.seed;
    reset_device();
    for (int pc = 0; pc < MAX_PCS; pc++) begin
      phy_rd[pc] = '0;
      phy_derr[pc] = '0;
      read_next[pc] = '0;
      derr_next[pc] = '0;
    end
    phy_aerr = '0;
    aerr_next = '0;
    aerr_inject = '0;
  end

  always @(posedge clk) begin
    phy_rd   <= read_next;
    phy_aerr <= aerr_next | aerr_inject;
    phy_derr <= derr_next;
    aerr_next   = '0;
    aerr_inject = '0;
    for (int pc = 0; pc < MAX_PCS; pc++) begin
      read_next[pc] = '0;
      derr_next[pc] = '0;
    end
    if (phy_reset_n !== 1'b1) begin
      if (mr[0][1:0] != 2'b00) tb_cover_pkg::hit("dbi_reset_reset_n");
      reset_device();
    end else begin
      decode_frame();
      data_frame();
    end
    frame++;
  end

  final begin
    viol_e kind_value;
    int ecc_bursts;
    tb_cover_pkg::print();
    ecc_bursts = data_bus.ecc_code_checks + data_bus.ecc_zero_checks + data_bus.ecc_training_skips;
    if (ecc_bursts != 0) begin
      $write("%s: ECC pins of %0d write bursts checked against the code, ", report.name,
             data_bus.ecc_code_checks);
      $display("%0d against zero, %0d training writes left out", data_bus.ecc_zero_checks,
               data_bus.ecc_training_skips);
      if (data_bus.ecc_window_checks != 0)
        $display("%s: %0d of them commanded during an update, %0d mode changes seen there",
                 report.name, data_bus.ecc_window_checks, data_bus.ecc_window_changes);
    end
    if (report.total != 0) begin
      $display("%s: %0d violations", report.name, report.total);
      for (int kind = 0; kind < V_NUM_KINDS; kind++) begin
        kind_value = viol_e'(kind);
        if (report.count[kind] != 0) $display("  %s %0d", kind_value.name(), report.count[kind]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Testbench interface

  function automatic void set_config(model_cfg_t config_value);
    cfg = config_value;
    timing.t = cfg.timing;
    ledger.set_refi(HALVES_PER_CYCLE * frame, int'(cfg.timing.refi));
    storage.random_init = cfg.random_init;
    storage.seed = cfg.seed;
  endfunction

  function automatic model_cfg_t get_config();
    return cfg;
  endfunction

  function automatic void set_timing(timing_t value);
    cfg.timing = value;
    set_config(cfg);
  endfunction

  function automatic void set_device_rfm(bit rfm, bit arfm);
    cfg.dev_rfm  = rfm;
    cfg.dev_arfm = arfm;
  endfunction

  function automatic void set_raa_level(int level, int imt, int mmt, int dec);
    cfg.level[level].imt = imt;
    cfg.level[level].mmt = mmt;
    cfg.level[level].dec = dec;
  endfunction

  // Device bits, thresholds and tRAASRF as the controller's refresh registers hold them
  function automatic void set_refresh_device(refresh_cfg_t value);
    cfg.dev_rfm  = value.dev_rfm;
    cfg.dev_arfm = value.dev_arfm;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      cfg.level[level].imt = int'(value.level[level].imt);
      cfg.level[level].mmt = int'(value.level[level].mmt);
      cfg.level[level].dec = int'(value.level[level].dec);
    end
    cfg.raasrf_ck = 1024 * int'(value.raasrf);
  endfunction

  function automatic void set_raasrf(int ck_count);
    cfg.raasrf_ck = ck_count;
  endfunction

  function automatic void set_raa_limit_always(bit on);
    cfg.raa_limit_always = on;
  endfunction

  function automatic void set_storage_init(bit random_init, int seed);
    cfg.random_init = random_init;
    cfg.seed = seed;
    set_config(cfg);
  endfunction

  function automatic void set_train_row(int pc, bit enable, int row);
    train_row_valid[pc] = enable;
    train_row[pc] = row;
  endfunction

  function automatic void set_host_ecc(host_ecc_e mode);
    data_bus.set_host_ecc(mode);
  endfunction

  function automatic void request_host_ecc(host_ecc_e mode);
    data_bus.request_host_ecc(mode);
  endfunction

  function automatic void commit_host_ecc();
    data_bus.commit_host_ecc();
  endfunction

  function automatic void ecc_checks(output int code, output int zero);
    code = data_bus.ecc_code_checks;
    zero = data_bus.ecc_zero_checks;
  endfunction

  function automatic void set_wdqs2ck_bit(int op_bit);
    cfg.wdqs2ck_bit = op_bit;
  endfunction

  function automatic void set_wdqs_edge(int pc, int code);
    wdqs_edge[pc] = code;
  endfunction

  function automatic void set_wdqs_period(int pc, int half_ck);
    wdqs_half_ck[pc] = half_ck;
  endfunction

  function automatic void set_wdqs_noise(int pc, int width, int percent);
    wdqs_noise_width[pc]   = width;
    wdqs_noise_percent[pc] = percent;
  endfunction

  function automatic void set_dbi_eye(int pc, int lane, int write_low, int write_high, int read_low,
                                      int read_high);
    data_bus.dbi_eye_set[pc][lane] = 1'b1;
    data_bus.dbi_write_eye_low[pc][lane] = write_low;
    data_bus.dbi_write_eye_high[pc][lane] = write_high;
    data_bus.dbi_read_eye_low[pc][lane] = read_low;
    data_bus.dbi_read_eye_high[pc][lane] = read_high;
  endfunction

  function automatic void clear_dbi_eyes();
    for (int pc = 0; pc < MAX_PCS; pc++) data_bus.dbi_eye_set[pc] = '0;
  endfunction

  function automatic void set_read_eye(int pc, int group, int low, int high);
    data_bus.read_eye_low[pc][group]  = low;
    data_bus.read_eye_high[pc][group] = high;
  endfunction

  function automatic void set_write_eye(int pc, int group, int low, int high);
    data_bus.write_eye_low[pc][group]  = low;
    data_bus.write_eye_high[pc][group] = high;
  endfunction

  function automatic void set_write_eye_stuck(bit stuck);
    data_bus.write_eye_stuck = stuck;
  endfunction

  function automatic void set_read_eye_stuck(bit stuck);
    data_bus.read_eye_stuck = stuck;
  endfunction

  function automatic void expect_write_off_eye(bit expected);
    off_eye_expected = expected;
  endfunction

  function automatic int write_off_eye_count();
    return off_eye_bursts;
  endfunction

  function automatic void wdqs_count_clear();
    for (int pc = 0; pc < MAX_PCS; pc++) begin
      wdqs_pulses[pc] = 0;
      wdqs_stray_ck[pc] = 0;
      wdqs_split_cycles[pc] = 0;
      wdqs_first_half[pc] = NEVER;
      wdqs_last_half[pc] = NEVER;
    end
  endfunction

  function automatic longint wdqs_pulse_count(int pc);
    return wdqs_pulses[pc];
  endfunction

  function automatic longint wdqs_stray_count(int pc);
    return wdqs_stray_ck[pc];
  endfunction

  function automatic longint wdqs_split_count(int pc);
    return wdqs_split_cycles[pc];
  endfunction

  // Halves of the first and last CK with WDQS running in the mode, NEVER if none
  function automatic longint wdqs_first_run(int pc);
    return wdqs_first_half[pc];
  endfunction

  function automatic longint wdqs_last_run(int pc);
    return wdqs_last_half[pc];
  endfunction

  function automatic void inject_read_pin(int pc, int pin, pin_fault_e mode, int bursts);
    pin_fault_t fault;
    fault.pin = pin;
    fault.mode = mode;
    fault.bursts = bursts;
    data_bus.pin_faults[pc].push_back(fault);
  endfunction

  function automatic void inject_sev(int pc, logic [SEV_BITS-1:0] code, int bursts);
    data_bus.sev_code[pc]   = code;
    data_bus.sev_bursts[pc] = bursts;
  endfunction

  function automatic void inject_aerr(logic [2:0] per_ck);
    aerr_inject = per_ck;
  endfunction

  function automatic void inject_read_dpar(int pc, int bursts);
    data_bus.dpar_bursts[pc] = bursts;
  endfunction

  function automatic void inject_read_dbi(int pc, int lane, int bursts);
    data_bus.dbi_lane[pc]   = lane;
    data_bus.dbi_bursts[pc] = bursts;
  endfunction

  function automatic void clear_injections(int pc);
    data_bus.clear_injections(pc);
  endfunction

  function automatic void expect_violation(viol_e kind, bit expected = 1'b1);
    report.expected[kind] = expected;
  endfunction

  function automatic int violation_count(viol_e kind);
    return report.count[kind];
  endfunction

  function automatic int violation_total();
    return report.total;
  endfunction

  function automatic string last_violation();
    return report.last_message;
  endfunction

  function automatic int log_size();
    return command_log.size();
  endfunction

  function automatic cmd_log_t log_entry(int index);
    return command_log[index];
  endfunction

  function automatic void set_log_limit(int entries);
    log_limit = entries;
  endfunction

  function automatic void log_clear();
    command_log.delete();
  endfunction

  function automatic int refresh_debt(int pc, int sid);
    return ledger.debt[pc][sid];
  endfunction

  function automatic bit refresh_round_open(int pc);
    return ledger.round_open(pc);
  endfunction

  function automatic logic [BANKS_PER_SID-1:0] refresh_round_mask(int pc, int sid);
    return ledger.round_mask[pc][sid];
  endfunction

  function automatic int refresh_window(int pc, int sid);
    return ledger.window_count(pc, sid, HALVES_PER_CYCLE * frame);
  endfunction

  function automatic void start_refresh_count();
    ledger.start(HALVES_PER_CYCLE * frame);
  endfunction

  function automatic longint refresh_next_due();
    return ledger.frozen ? -1 : ledger.next_accrual;
  endfunction

  function automatic int raa_count(int pc, int bank);
    return ledger.raa[pc][bank];
  endfunction

  function automatic logic [7:0] mr_value(int address);
    return mr[address];
  endfunction

  function automatic longint now_half();
    return HALVES_PER_CYCLE * frame;
  endfunction

  function automatic bit bank_open(int pc, int bank);
    return timing.open[pc][bank];
  endfunction

  function automatic pwr_e power_state();
    return timing.power;
  endfunction

  function automatic void backdoor_write(int pc, int bank, int row, int col, burst_t value);
    storage.write(pc, bank, row, col, value);
  endfunction

  function automatic burst_t backdoor_read(int pc, int bank, int row, int col);
    return storage.read(pc, bank, row, col);
  endfunction

  function automatic bit backdoor_written(int pc, int bank, int row, int col);
    return storage.written(pc, bank, row, col);
  endfunction

endmodule
