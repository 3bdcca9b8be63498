// Unit testbench for chw_pwr. A stand-in for the slot packer grants the PREab
// and power candidates, keeps the open banks and tracks the device state from
// the grants. Directed scenarios put a wake into the cycle of an entry grant,
// measure the minimum stays, the exit time and the tRAASRF boundary, and reset
// the unit in each state; the random scenario mixes everything under checks
// written from the power-state rules of the specification.
module tb_pwr;

  import chw_pkg::*;

  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int XP_CK = 8;
  localparam int XS_CK = 40;
  localparam int HALF_MARGIN_CK = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  pwr_cfg_t cfg_pwr;
  timing_t cfg_timing;
  refresh_cfg_t cfg_refresh;
  chan_mode_e cfg_mode;
  logic csr_pwr_sr_enter;
  logic csr_pwr_sr_exit;
  logic recfg_pwr_init_done;
  logic axi_pwr_wake;
  logic axi_pwr_busy;
  logic txq_pwr_idle;
  logic dp_pwr_idle;
  logic refresh_pwr_pending;
  logic recfg_pwr_pending;
  logic train_pwr_pending;
  logic [MAX_BANKS-1:0] pack_bank_open[2];
  logic pwr_txq_hold;
  row_cand_t pwr_pack_row_cand[2];
  logic pack_pwr_row_grant[2];
  row_cand_t pwr_pack_cand;
  logic pwr_pack_exit;
  logic pack_pwr_grant;
  logic pwr_refresh_self_refresh;
  logic pwr_refresh_power_down;
  logic pwr_refresh_raa_clear;
  pwr_state_e pwr_train_state;
  logic pwr_train_entry;
  pwr_status_t pwr_csr_status;

  chw_pwr u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_pwr                 (cfg_pwr),
      .cfg_timing              (cfg_timing),
      .cfg_refresh             (cfg_refresh),
      .cfg_mode                (cfg_mode),
      .csr_pwr_sr_enter        (csr_pwr_sr_enter),
      .csr_pwr_sr_exit         (csr_pwr_sr_exit),
      .recfg_pwr_init_done     (recfg_pwr_init_done),
      .axi_pwr_wake            (axi_pwr_wake),
      .axi_pwr_busy            (axi_pwr_busy),
      .txq_pwr_idle            (txq_pwr_idle),
      .dp_pwr_idle             (dp_pwr_idle),
      .refresh_pwr_pending     (refresh_pwr_pending),
      .recfg_pwr_pending       (recfg_pwr_pending),
      .train_pwr_pending       (train_pwr_pending),
      .pack_bank_open          (pack_bank_open),
      .pwr_txq_hold            (pwr_txq_hold),
      .pwr_pack_row_cand       (pwr_pack_row_cand),
      .pack_pwr_row_grant      (pack_pwr_row_grant),
      .pwr_pack_cand           (pwr_pack_cand),
      .pwr_pack_exit           (pwr_pack_exit),
      .pack_pwr_grant          (pack_pwr_grant),
      .pwr_refresh_self_refresh(pwr_refresh_self_refresh),
      .pwr_refresh_power_down  (pwr_refresh_power_down),
      .pwr_refresh_raa_clear   (pwr_refresh_raa_clear),
      .pwr_train_state         (pwr_train_state),
      .pwr_train_entry         (pwr_train_entry),
      .pwr_csr_status          (pwr_csr_status)
  );

  // ---------------------------------------------------------------------------
  // Slot packer stand-in

  typedef enum int {
    DEV_ACTIVE,
    DEV_POWER_DOWN,
    DEV_SELF_REFRESH
  } dev_state_e;

  string scenario;
  int errors = 0;
  longint cycle = 0;
  bit allow_pwr = 1'b1;  // grant a legal power candidate in this cycle
  bit allow_preab = 1'b1;
  int grant_percent = 100;
  bit grant_roll = 1'b1;
  dev_state_e dev_state = DEV_ACTIVE;
  bit open_banks_when_free = 1'b0;

  // Measurements, in cycles
  longint last_entry_grant = -1;
  longint last_exit_grant = -1;
  row_cmd_e last_entry_cmd;
  longint hold_rise = -1;
  longint hold_fall = -1;
  longint raa_clear_seen = -1;
  int sr_level_cycles = 0;
  int entries_pd = 0;
  int entries_sr = 0;
  int exits = 0;
  int raa_clears = 0;
  int cancels = 0;
  int pd_pulses = 0;
  int sr_pulses = 0;

  always_comb begin
    pack_pwr_grant = 1'b0;
    if (pwr_pack_cand.valid && allow_pwr && grant_roll && rst_n) begin
      if (pwr_pack_cand.req.cmd inside {ROW_PDE, ROW_SRE}) begin
        pack_pwr_grant = (pack_bank_open[0] == '0) && (pack_bank_open[1] == '0) &&
            !pwr_pack_row_cand[0].valid && !pwr_pack_row_cand[1].valid;
      end else begin
        pack_pwr_grant = 1'b1;
      end
    end
    for (int pc = 0; pc < 2; pc++) begin
      pack_pwr_row_grant[pc] = pwr_pack_row_cand[pc].valid && allow_preab && grant_roll && rst_n &&
          dev_state == DEV_ACTIVE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_bank_open[0] <= '0;
      pack_bank_open[1] <= '0;
    end else begin
      for (int pc = 0; pc < 2; pc++) begin
        if (pack_pwr_row_grant[pc]) pack_bank_open[pc] <= '0;
        else if (open_banks_when_free && !pwr_txq_hold && $urandom_range(99) < 20)
          pack_bank_open[pc][$urandom_range(MAX_BANKS-1)] <= 1'b1;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Grant roll for the random scenario, fixed before the grants are computed
  always @(negedge clk) grant_roll = ($urandom_range(99) < grant_percent);

  // ---------------------------------------------------------------------------
  // Monitor and rule checks

  bit raw_idle;
  longint last_busy = 0;  // last cycle in which the inputs were not idle
  longint last_busy_before = 0;  // the same, one cycle earlier

  assign raw_idle = !axi_pwr_wake && !axi_pwr_busy && txq_pwr_idle && dp_pwr_idle &&
      !refresh_pwr_pending && !recfg_pwr_pending && !train_pwr_pending &&
      (cfg_mode == MODE_NORMAL) && recfg_pwr_init_done && !csr_pwr_sr_exit;

  function automatic longint exit_release(longint grant_cycle, int exit_ck);
    // First cycle k with 3 (k - grant) >= tXP or tXS plus two CK
    longint k = grant_cycle + 1;
    while (3 * (k - grant_cycle) < exit_ck + HALF_MARGIN_CK) k++;
    return k;
  endfunction

  // Grant to grant, so that PDX or SRX follows its entry on the pins by at
  // least the minimum in whole cycles from any half-slot
  function automatic int min_stay(row_cmd_e entry);
    int minimum = (entry == ROW_PDE) ? int'(cfg_pwr.pd_min) : int'(cfg_pwr.sr_min);
    return (minimum < 1) ? 2 : minimum + 1;
  endfunction

  function automatic bit raa_long_enough(longint stay_cycles);
    return 3 * stay_cycles >= 1024 * longint'(cfg_refresh.raasrf) + HALF_MARGIN_CK;
  endfunction

  // Wakes that apply to each state, as the inputs show them
  bit raw_pd_wake;
  bit raw_sr_wake;
  longint pd_wake_first = -1;
  longint sr_wake_first = -1;

  assign raw_sr_wake = axi_pwr_wake || axi_pwr_busy || !txq_pwr_idle || !dp_pwr_idle ||
      recfg_pwr_pending || (cfg_mode != MODE_NORMAL) || !recfg_pwr_init_done || csr_pwr_sr_exit;
  assign raw_pd_wake = axi_pwr_wake || axi_pwr_busy || !txq_pwr_idle || !dp_pwr_idle ||
      recfg_pwr_pending || (cfg_mode != MODE_NORMAL) || !recfg_pwr_init_done ||
      refresh_pwr_pending || train_pwr_pending || (csr_pwr_sr_enter && !csr_pwr_sr_exit);

  function automatic longint later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  bit expect_raa_clear = 1'b0;
  int pending_exit_ck = 0;
  bit hold_q = 1'b0;
  bit pd_recovering = 1'b0;  // after PDX until the hold is released

  always @(posedge clk) begin
    if (!rst_n) begin
      dev_state <= DEV_ACTIVE;
      hold_q <= 1'b0;
      pd_recovering <= 1'b0;
      expect_raa_clear <= 1'b0;
    end else begin
      if (!pwr_txq_hold) pd_recovering <= 1'b0;
      if (!raw_idle) last_busy <= cycle;
      last_busy_before <= last_busy;
      hold_q <= pwr_txq_hold;
      if (pwr_txq_hold && !hold_q) hold_rise <= cycle;
      if (!pwr_txq_hold && hold_q) begin
        hold_fall <= cycle;
        if (last_exit_grant >= 0 && dev_state == DEV_ACTIVE && last_exit_grant < cycle &&
            cycle < exit_release(
                last_exit_grant, pending_exit_ck
            )) begin
          $error("cycle %0d: hold released before the exit time", cycle);
          errors++;
        end
      end
      if (pwr_refresh_self_refresh) sr_level_cycles++;

      // An exit candidate by two cycles after a wake, or at the end of the
      // minimum stay, from the cycle before the entry grant on
      if (dev_state == DEV_ACTIVE && !(pack_pwr_grant && pwr_pack_cand.req.cmd == ROW_PDE)) begin
        pd_wake_first <= raw_pd_wake ? cycle : -1;
      end else if (pd_wake_first < 0 && raw_pd_wake) begin
        pd_wake_first <= cycle;
      end
      if (dev_state == DEV_ACTIVE && !(pack_pwr_grant && pwr_pack_cand.req.cmd == ROW_SRE)) begin
        sr_wake_first <= raw_sr_wake ? cycle : -1;
      end else if (sr_wake_first < 0 && raw_sr_wake) begin
        sr_wake_first <= cycle;
      end
      if (dev_state == DEV_POWER_DOWN && pd_wake_first >= 0 && !pwr_pack_exit && cycle >= later(
              pd_wake_first + 2, last_entry_grant + min_stay(ROW_PDE)
          )) begin
        $error("cycle %0d: no PDX after a wake in cycle %0d", cycle, pd_wake_first);
        errors++;
      end
      if (dev_state == DEV_SELF_REFRESH && sr_wake_first >= 0 && !pwr_pack_exit && cycle >= later(
              sr_wake_first + 2, last_entry_grant + min_stay(ROW_SRE)
          )) begin
        $error("cycle %0d: no SRX after a wake in cycle %0d", cycle, sr_wake_first);
        errors++;
      end
      if (pwr_csr_status.pd_entry) pd_pulses++;
      if (pwr_csr_status.sr_entry) sr_pulses++;

      // RAA clear exactly one cycle after a long enough SRX
      if (pwr_refresh_raa_clear != expect_raa_clear) begin
        $error("cycle %0d: RAA clear %0b, expected %0b", cycle, pwr_refresh_raa_clear,
               expect_raa_clear);
        errors++;
      end
      if (pwr_refresh_raa_clear) begin
        raa_clears++;
        raa_clear_seen <= cycle;
      end
      expect_raa_clear <= 1'b0;

      // Candidates legal for the device state
      if (pwr_pack_cand.valid) begin
        unique case (pwr_pack_cand.req.cmd)
          ROW_PDE, ROW_SRE:
          if (dev_state != DEV_ACTIVE) begin
            $error("cycle %0d: entry candidate in %s", cycle, dev_state.name());
            errors++;
          end
          ROW_PDX:
          if (dev_state != DEV_POWER_DOWN) begin
            $error("cycle %0d: PDX candidate in %s", cycle, dev_state.name());
            errors++;
          end
          ROW_SRX:
          if (dev_state != DEV_SELF_REFRESH) begin
            $error("cycle %0d: SRX candidate in %s", cycle, dev_state.name());
            errors++;
          end
          default: begin
            $error("cycle %0d: power candidate %s", cycle, pwr_pack_cand.req.cmd.name());
            errors++;
          end
        endcase
      end
      if (dev_state != DEV_ACTIVE && !pwr_txq_hold) begin
        $error("cycle %0d: queues not held in %s", cycle, dev_state.name());
        errors++;
      end
      if (pwr_refresh_self_refresh != (dev_state == DEV_SELF_REFRESH)) begin
        $error("cycle %0d: self-refresh level %0b in %s", cycle, pwr_refresh_self_refresh,
               dev_state.name());
        errors++;
      end
      if (pwr_refresh_power_down != ((dev_state == DEV_POWER_DOWN) ||
                                     (pd_recovering && pwr_txq_hold))) begin
        $error("cycle %0d: power-down level %0b in %s", cycle, pwr_refresh_power_down,
               dev_state.name());
        errors++;
      end

      // Grants
      if (pack_pwr_grant) begin
        if (pwr_pack_cand.req.cmd inside {ROW_PDE, ROW_SRE}) begin
          // Every input idle from the cycle before the hold decision up to
          // two cycles before the grant
          if (last_busy_before >= hold_rise - 2) begin
            $error("cycle %0d: entry with the inputs busy in cycle %0d (hold from %0d)", cycle,
                   last_busy_before, hold_rise);
            errors++;
          end
          last_entry_grant <= cycle;
          last_entry_cmd   <= pwr_pack_cand.req.cmd;
          if (pwr_pack_cand.req.cmd == ROW_PDE) begin
            dev_state <= DEV_POWER_DOWN;
            entries_pd++;
          end else begin
            dev_state <= DEV_SELF_REFRESH;
            entries_sr++;
          end
        end else begin
          if (cycle - last_entry_grant < min_stay(last_entry_cmd)) begin
            $error("cycle %0d: exit after %0d cycles, minimum %0d", cycle,
                   cycle - last_entry_grant, min_stay(last_entry_cmd));
            errors++;
          end
          if (pwr_pack_cand.req.cmd == ROW_SRX) begin
            expect_raa_clear <= raa_long_enough(cycle - last_entry_grant);
            pending_exit_ck  <= int'(cfg_timing.xs);
          end else begin
            pending_exit_ck <= int'(cfg_timing.xp);
            pd_recovering   <= 1'b1;
          end
          last_exit_grant <= cycle;
          dev_state <= DEV_ACTIVE;
          exits++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers

  task automatic set_idle();
    axi_pwr_wake = 1'b0;
    axi_pwr_busy = 1'b0;
    txq_pwr_idle = 1'b1;
    dp_pwr_idle = 1'b1;
    refresh_pwr_pending = 1'b0;
    recfg_pwr_pending = 1'b0;
    train_pwr_pending = 1'b0;
    cfg_mode = MODE_NORMAL;
    recfg_pwr_init_done = 1'b1;
    csr_pwr_sr_enter = 1'b0;
    csr_pwr_sr_exit = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait at negedges until the power candidate carries the command
  task automatic wait_cand(row_cmd_e cmd, int limit, string what);
    int waited = 0;
    while (!(pwr_pack_cand.valid && pwr_pack_cand.req.cmd == cmd)) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $error("%s: no %s candidate within %0d cycles", what, cmd.name(), limit);
        errors++;
        return;
      end
    end
  endtask

  task automatic wait_state(dev_state_e state, int limit, string what);
    int waited = 0;
    while (dev_state != state) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $error("%s: device not in %s within %0d cycles", what, state.name(), limit);
        errors++;
        return;
      end
    end
  endtask

  task automatic wait_hold_released(int limit, string what);
    int waited = 0;
    while (pwr_txq_hold) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $error("%s: hold not released within %0d cycles", what, limit);
        errors++;
        return;
      end
    end
    // Let the monitor record the release
    @(negedge clk);
  endtask

  task automatic pulse_sr_enter();
    csr_pwr_sr_enter = 1'b1;
    @(negedge clk);
    csr_pwr_sr_enter = 1'b0;
  endtask

  task automatic pulse_sr_exit();
    csr_pwr_sr_exit = 1'b1;
    @(negedge clk);
    csr_pwr_sr_exit = 1'b0;
  endtask

  // Bring the channel into power-down or self-refresh and back to active
  task automatic leave_power_state(string what);
    if (dev_state == DEV_POWER_DOWN) begin
      axi_pwr_wake = 1'b1;
      wait_state(DEV_ACTIVE, 400, what);
      axi_pwr_wake = 1'b0;
    end else if (dev_state == DEV_SELF_REFRESH) begin
      pulse_sr_exit();
      wait_state(DEV_ACTIVE, 70000, what);
    end
    wait_hold_released(100, what);
  endtask

  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (pwr_txq_hold || pwr_pack_cand.valid || pwr_pack_row_cand[0].valid ||
          pwr_pack_row_cand[1].valid || pwr_refresh_self_refresh || pwr_refresh_raa_clear ||
          pwr_csr_status != '0 || pwr_pack_exit || pwr_train_state != PSTATE_ACTIVE) begin
        $error("outputs not at their reset values during reset");
        errors++;
      end
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed scenarios

  // Hold rises PD_IDLE + 3 cycles after the first idle cycle, SR_IDLE * 1024 + 3
  // for self-refresh, and two cycles after an SR_ENTER pulse on an idle channel
  task automatic run_entry_timing();
    longint first_idle;
    // A refresh candidate inside the idle time does not restart it
    cfg_pwr.pd_idle = 16'd37;
    axi_pwr_busy = 1'b1;
    wait_cycles(5);
    axi_pwr_busy = 1'b0;
    first_idle   = cycle;
    wait_cycles(12);
    refresh_pwr_pending = 1'b1;
    wait_cycles(6);
    refresh_pwr_pending = 1'b0;
    wait_state(DEV_POWER_DOWN, 200, "pd entry");
    if (hold_rise != first_idle + 37 + 3) begin
      $error("power-down hold at %0d, expected %0d", hold_rise, first_idle + 40);
      errors++;
    end
    if (last_entry_cmd != ROW_PDE) begin
      $error("power-down entry sent %s", last_entry_cmd.name());
      errors++;
    end
    leave_power_state("pd exit");

    // Refresh once per 500 cycles, and once while the idle time runs out,
    // which holds the entry back until the candidate is gone
    cfg_pwr.pd_idle = 16'd0;
    cfg_pwr.sr_idle = 16'd2;
    axi_pwr_busy = 1'b1;
    wait_cycles(3);
    axi_pwr_busy = 1'b0;
    first_idle   = cycle;
    for (int n = 0; n < 4; n++) begin
      wait_cycles(495);
      refresh_pwr_pending = 1'b1;
      wait_cycles(5);
      refresh_pwr_pending = 1'b0;
    end
    wait_cycles(40);
    refresh_pwr_pending = 1'b1;
    wait_cycles(20);
    refresh_pwr_pending = 1'b0;
    if (pwr_txq_hold) begin
      $error("self-refresh entry started with a refresh candidate pending");
      errors++;
    end
    wait_state(DEV_SELF_REFRESH, 3000, "sr entry with refresh");
    if (hold_rise != first_idle + 2060 + 2) begin
      $error("self-refresh hold at %0d, expected %0d", hold_rise, first_idle + 2062);
      errors++;
    end
    leave_power_state("sr exit with refresh");

    // The same without refresh, for the exact count
    axi_pwr_busy = 1'b1;
    wait_cycles(3);
    axi_pwr_busy = 1'b0;
    first_idle   = cycle;
    wait_state(DEV_SELF_REFRESH, 3000, "sr entry");
    if (hold_rise != first_idle + 2048 + 3) begin
      $error("self-refresh hold at %0d, expected %0d", hold_rise, first_idle + 2051);
      errors++;
    end
    leave_power_state("sr exit");

    // Time in power-down counts toward the self-refresh idle time
    cfg_pwr.pd_idle = 16'd10;
    cfg_pwr.sr_idle = 16'd1;
    axi_pwr_busy = 1'b1;
    wait_cycles(3);
    axi_pwr_busy = 1'b0;
    first_idle   = cycle;
    wait_state(DEV_POWER_DOWN, 200, "pd before sr");
    wait_state(DEV_SELF_REFRESH, 2000, "sr from pd");
    if (last_entry_grant > first_idle + 1024 + 40) begin
      $error("self-refresh from power-down at %0d, idle since %0d", last_entry_grant, first_idle);
      errors++;
    end
    cfg_pwr.pd_idle = 16'd0;
    cfg_pwr.sr_idle = 16'd0;
    leave_power_state("sr exit after pd");

    // Register request
    wait_cycles(20);
    first_idle = cycle;
    pulse_sr_enter();
    wait_state(DEV_SELF_REFRESH, 100, "sr request");
    if (hold_rise != first_idle + 2) begin
      $error("self-refresh request hold at %0d, expected %0d", hold_rise, first_idle + 2);
      errors++;
    end
    leave_power_state("sr request exit");
  endtask

  // Enter with the given request and grant the entry in the cycle the wake
  // rises. The exit must follow once the minimum stay is over, or never for a
  // wake that does not apply to the state.
  typedef enum int {
    WAKE_AXI,
    WAKE_BUSY,
    WAKE_REFRESH,
    WAKE_RECFG,
    WAKE_TRAIN,
    WAKE_SR_EXIT,
    WAKE_SR_ENTER
  } wake_e;

  task automatic set_wake(wake_e wake, bit level);
    unique case (wake)
      WAKE_AXI: axi_pwr_wake = level;
      WAKE_BUSY: txq_pwr_idle = !level;
      WAKE_REFRESH: refresh_pwr_pending = level;
      WAKE_RECFG: recfg_pwr_pending = level;
      WAKE_TRAIN: train_pwr_pending = level;
      WAKE_SR_EXIT: csr_pwr_sr_exit = level;
      WAKE_SR_ENTER: csr_pwr_sr_enter = level;
      default: ;
    endcase
  endtask

  task automatic run_same_cycle_one(bit to_self_refresh, wake_e wake);
    string what;
    bit wakes;
    row_cmd_e entry;
    longint grant_cycle;
    what  = $sformatf("%s wake %s", to_self_refresh ? "SRE" : "PDE", wake.name());
    entry = to_self_refresh ? ROW_SRE : ROW_PDE;
    if (to_self_refresh) wakes = wake inside {WAKE_AXI, WAKE_BUSY, WAKE_RECFG, WAKE_SR_EXIT};
    else
      wakes = wake inside {WAKE_AXI, WAKE_BUSY, WAKE_REFRESH, WAKE_RECFG, WAKE_TRAIN,
                              WAKE_SR_ENTER};

    allow_pwr = 1'b0;
    if (to_self_refresh) pulse_sr_enter();
    else cfg_pwr.pd_idle = 16'd4;
    wait_cand(entry, 200, what);

    // Grant in this cycle, with the wake arriving in the same cycle
    allow_pwr = 1'b1;
    set_wake(wake, 1'b1);
    grant_cycle = cycle;
    @(negedge clk);
    if (wake inside {WAKE_SR_EXIT, WAKE_SR_ENTER}) set_wake(wake, 1'b0);
    cfg_pwr.pd_idle = 16'd0;
    if (last_entry_grant != grant_cycle) begin
      $error("%s: entry not granted in cycle %0d", what, grant_cycle);
      errors++;
      set_idle();
      return;
    end

    if (wakes) begin
      wait_state(DEV_ACTIVE, 200, what);
      if (last_exit_grant != grant_cycle + min_stay(entry)) begin
        $error("%s: exit at %0d, expected %0d", what, last_exit_grant, grant_cycle + min_stay(entry
               ));
        errors++;
      end
      if (wake == WAKE_SR_ENTER) begin
        set_wake(wake, 1'b0);
        wait_state(DEV_SELF_REFRESH, 100, {what, " then SRE"});
        leave_power_state(what);
      end
    end else begin
      wait_cycles(300);
      if (dev_state == DEV_ACTIVE) begin
        $error("%s: woke self-refresh", what);
        errors++;
      end
    end
    set_wake(wake, 1'b0);
    leave_power_state(what);
    wait_cycles(10);
  endtask

  task automatic run_same_cycle();
    cfg_pwr.pd_min = 8'd5;
    cfg_pwr.sr_min = 16'd9;
    for (int target = 0; target < 2; target++) begin
      for (int wake = WAKE_AXI; wake <= WAKE_SR_ENTER; wake++) begin
        run_same_cycle_one(target[0], wake_e'(wake));
      end
    end
  endtask

  // A wake two cycles before a grant would come withdraws the candidates and
  // releases the hold, for each wake and for an entry held in each step
  task automatic run_cancel();
    for (int step = 0; step < 2; step++) begin
      for (int wake = WAKE_AXI; wake <= WAKE_SR_EXIT; wake++) begin
        wake_e  kind = wake_e'(wake);
        string  what;
        longint wake_cycle;
        what = $sformatf("cancel %s in %s", kind.name(), step == 0 ? "PREab" : "PDE");
        open_banks_when_free = (step == 0);
        wait_cycles(4);
        allow_preab = (step != 0);
        allow_pwr = 1'b0;
        cfg_pwr.pd_idle = 16'd5;
        if (step == 0) begin
          while (!pwr_pack_row_cand[0].valid && !pwr_pack_row_cand[1].valid) @(negedge clk);
        end else begin
          wait_cand(ROW_PDE, 200, what);
        end
        set_wake(kind, 1'b1);
        wake_cycle = cycle;
        @(negedge clk);
        set_wake(kind, 1'b0);
        cfg_pwr.pd_idle = 16'd0;
        @(negedge clk);
        if (cycle != wake_cycle + 2 || pwr_txq_hold || pwr_pack_cand.valid ||
            pwr_pack_row_cand[0].valid || pwr_pack_row_cand[1].valid) begin
          $error("%s: hold %0b, candidates %0b %0b %0b two cycles after the wake", what,
                 pwr_txq_hold, pwr_pack_cand.valid, pwr_pack_row_cand[0].valid,
                 pwr_pack_row_cand[1].valid);
          errors++;
        end
        allow_pwr   = 1'b1;
        allow_preab = 1'b1;
        wait_cycles(10);
        if (dev_state != DEV_ACTIVE) begin
          $error("%s: entered after the wake", what);
          errors++;
          leave_power_state(what);
        end
      end
    end
    open_banks_when_free = 1'b0;
  endtask

  // Exit grant exactly max(minimum, 2) cycles after the entry with the wake
  // present from the start, and the hold released at the exit time
  task automatic run_min_stay();
    int pd_values[6] = '{0, 1, 2, 3, 17, 255};
    int sr_values[5] = '{0, 2, 3, 100, 1000};
    longint entry_cycle;
    foreach (pd_values[i]) begin
      cfg_pwr.pd_min  = 8'(pd_values[i]);
      cfg_pwr.pd_idle = 16'd3;
      wait_cand(ROW_PDE, 200, "pd min");
      axi_pwr_wake = 1'b1;
      entry_cycle  = cycle;
      @(negedge clk);
      cfg_pwr.pd_idle = 16'd0;
      wait_state(DEV_ACTIVE, 400, "pd min exit");
      if (last_entry_grant != entry_cycle || last_exit_grant != entry_cycle + min_stay(
              ROW_PDE
          )) begin
        $error("PD_MIN %0d: entry %0d exit %0d, expected %0d and %0d", pd_values[i],
               last_entry_grant, last_exit_grant, entry_cycle, entry_cycle + min_stay(ROW_PDE));
        errors++;
      end
      wait_hold_released(100, "pd min hold");
      if (hold_fall != exit_release(last_exit_grant, XP_CK)) begin
        $error("PD_MIN %0d: hold released at %0d, expected %0d", pd_values[i], hold_fall,
               exit_release(last_exit_grant, XP_CK));
        errors++;
      end
      axi_pwr_wake = 1'b0;
      wait_cycles(5);
    end
    foreach (sr_values[i]) begin
      cfg_pwr.sr_min = 16'(sr_values[i]);
      pulse_sr_enter();
      wait_cand(ROW_SRE, 200, "sr min");
      axi_pwr_wake = 1'b1;
      entry_cycle  = cycle;
      wait_state(DEV_SELF_REFRESH, 10, "sr min entry");
      wait_state(DEV_ACTIVE, 2000, "sr min exit");
      if (last_entry_grant != entry_cycle || last_exit_grant != entry_cycle + min_stay(
              ROW_SRE
          )) begin
        $error("SR_MIN %0d: entry %0d exit %0d, expected %0d and %0d", sr_values[i],
               last_entry_grant, last_exit_grant, entry_cycle, entry_cycle + min_stay(ROW_SRE));
        errors++;
      end
      wait_hold_released(100, "sr min hold");
      if (hold_fall != exit_release(last_exit_grant, XS_CK)) begin
        $error("SR_MIN %0d: hold released at %0d, expected %0d", sr_values[i], hold_fall,
               exit_release(last_exit_grant, XS_CK));
        errors++;
      end
      axi_pwr_wake = 1'b0;
      wait_cycles(5);
    end
  endtask

  // A stay of exactly the tRAASRF bound clears RAA, one cycle less does not
  task automatic run_raa_boundary();
    int raasrf_values[4] = '{0, 1, 2, 5};
    foreach (raasrf_values[i]) begin
      longint bound;
      cfg_refresh.raasrf = 12'(raasrf_values[i]);
      // Shortest stay in cycles with 3 * stay >= 1024 * tRAASRF + 2
      bound = (1024 * longint'(raasrf_values[i]) + HALF_MARGIN_CK + 2) / 3;
      if (bound < 2) bound = 2;
      for (int less = 0; less < 2; less++) begin
        longint stay;
        int clears_before;
        int level_before;
        stay = bound - less;
        if (stay < 2) continue;
        cfg_pwr.sr_min = 16'(stay - 1);
        clears_before  = raa_clears;
        level_before   = sr_level_cycles;
        pulse_sr_enter();
        wait_cand(ROW_SRE, 200, "raa entry");
        axi_pwr_wake = 1'b1;
        wait_state(DEV_SELF_REFRESH, 10, "raa entry");
        wait_state(DEV_ACTIVE, 20000, "raa exit");
        wait_cycles(2);
        if (last_exit_grant - last_entry_grant != stay) begin
          $error("tRAASRF %0d: stay %0d, expected %0d", raasrf_values[i],
                 last_exit_grant - last_entry_grant, stay);
          errors++;
        end
        if ((raa_clears - clears_before) != ((less == 0) ? 1 : 0)) begin
          $error("tRAASRF %0d, stay %0d: %0d RAA clears, bound %0d", raasrf_values[i], stay,
                 raa_clears - clears_before, bound);
          errors++;
        end
        if (raa_clears != clears_before && raa_clear_seen != last_exit_grant + 1) begin
          $error("tRAASRF %0d: RAA clear at %0d, SRX at %0d", raasrf_values[i], raa_clear_seen,
                 last_exit_grant);
          errors++;
        end
        if (sr_level_cycles - level_before != stay) begin
          $error("tRAASRF %0d: self-refresh level high %0d cycles, stay %0d", raasrf_values[i],
                 sr_level_cycles - level_before, stay);
          errors++;
        end
        axi_pwr_wake = 1'b0;
        wait_hold_released(100, "raa hold");
        wait_cycles(5);
      end
    end
  endtask

  // Reset in every state, then a full power-down and self-refresh round trip
  typedef enum int {
    AT_CLOSE,
    AT_ENTER,
    AT_POWER_DOWN,
    AT_PDX_PENDING,
    AT_PD_RECOVER,
    AT_SELF_REFRESH,
    AT_SR_RECOVER
  } reset_point_e;

  task automatic round_trip(string what);
    cfg_pwr.pd_idle = 16'd6;
    wait_state(DEV_POWER_DOWN, 300, {what, " pd"});
    cfg_pwr.pd_idle = 16'd0;
    leave_power_state({what, " pd"});
    pulse_sr_enter();
    wait_state(DEV_SELF_REFRESH, 300, {what, " sr"});
    leave_power_state({what, " sr"});
  endtask

  task automatic run_reset_states();
    cfg_pwr.pd_min = 8'd20;
    cfg_pwr.sr_min = 16'd20;
    open_banks_when_free = 1'b1;
    for (int point = AT_CLOSE; point <= AT_SR_RECOVER; point++) begin
      reset_point_e at = reset_point_e'(point);
      string what = at.name();
      unique case (at)
        AT_CLOSE: begin
          allow_preab = 1'b0;
          cfg_pwr.pd_idle = 16'd6;
          while (!pwr_pack_row_cand[0].valid && !pwr_pack_row_cand[1].valid) @(negedge clk);
        end
        AT_ENTER: begin
          allow_pwr = 1'b0;
          cfg_pwr.pd_idle = 16'd6;
          wait_cand(ROW_PDE, 300, what);
        end
        AT_POWER_DOWN: begin
          cfg_pwr.pd_idle = 16'd6;
          wait_state(DEV_POWER_DOWN, 300, what);
        end
        AT_PDX_PENDING: begin
          cfg_pwr.pd_idle = 16'd6;
          wait_state(DEV_POWER_DOWN, 300, what);
          allow_pwr = 1'b0;
          axi_pwr_wake = 1'b1;
          wait_cand(ROW_PDX, 100, what);
        end
        AT_PD_RECOVER: begin
          cfg_pwr.pd_idle = 16'd6;
          wait_state(DEV_POWER_DOWN, 300, what);
          axi_pwr_wake = 1'b1;
          wait_state(DEV_ACTIVE, 100, what);
        end
        AT_SELF_REFRESH: begin
          pulse_sr_enter();
          wait_state(DEV_SELF_REFRESH, 300, what);
          wait_cycles(5);
        end
        AT_SR_RECOVER: begin
          pulse_sr_enter();
          wait_state(DEV_SELF_REFRESH, 300, what);
          pulse_sr_exit();
          wait_state(DEV_ACTIVE, 100, what);
        end
        default: ;
      endcase
      wait_cycles(2);
      if (!pwr_txq_hold) begin
        $error("%s: not reached with the hold raised", what);
        errors++;
      end
      reset_unit(4);
      allow_pwr   = 1'b1;
      allow_preab = 1'b1;
      set_idle();
      cfg_pwr.pd_idle = 16'd0;
      // An access in the first cycle after reset is not held
      axi_pwr_wake = 1'b1;
      @(negedge clk);
      if (pwr_txq_hold) begin
        $error("%s: hold in the first cycle after reset", what);
        errors++;
      end
      axi_pwr_wake = 1'b0;
      wait_cycles(3);
      round_trip(what);
    end
    open_banks_when_free = 1'b0;
  endtask

  // Idle times past the range of the idle counter, and an exit time short
  // enough that the hold drops in the cycle after PDX
  task automatic run_long_idle();
    longint first_idle;

    // The idle count saturates at 65,535 cycles and the self-refresh units go on
    cfg_pwr.pd_idle = 16'd0;
    cfg_pwr.sr_idle = 16'd70;
    axi_pwr_busy = 1'b1;
    wait_cycles(3);
    axi_pwr_busy = 1'b0;
    first_idle   = cycle;
    wait_state(DEV_SELF_REFRESH, 75000, "long sr idle");
    if (hold_rise != first_idle + 70 * 1024 + 3) begin
      $error("long self-refresh hold at %0d, expected %0d", hold_rise, first_idle + 70 * 1024 + 3);
      errors++;
    end
    if (entries_pd != 0) begin
      $error("%0d power-down entries with PD_IDLE 0", entries_pd);
      errors++;
    end
    cfg_pwr.sr_idle = 16'd0;
    leave_power_state("long sr idle exit");

    // tXP of one CK has passed by the cycle after the PDX grant
    cfg_timing.xp = CK_TIMER_BITS'(1);
    cfg_pwr.pd_idle = 16'd3;
    wait_state(DEV_POWER_DOWN, 200, "short xp entry");
    cfg_pwr.pd_idle = 16'd0;
    axi_pwr_wake = 1'b1;
    wait_state(DEV_ACTIVE, 400, "short xp exit");
    wait_hold_released(100, "short xp hold");
    if (hold_fall != exit_release(last_exit_grant, 1)) begin
      $error("tXP 1: hold released at %0d, expected %0d", hold_fall,
             exit_release(last_exit_grant, 1));
      errors++;
    end
    axi_pwr_wake = 1'b0;
    cfg_timing.xp = CK_TIMER_BITS'(XP_CK);
    wait_cycles(5);
  endtask

  // A self-refresh stay past the range of the stay count in CK (2^23 CK, or
  // 2,796,203 cycles), with tRAASRF at its largest, still clears RAA at SRX
  task automatic run_long_self_refresh();
    int clears_before;
    cfg_refresh.raasrf = 12'hfff;
    clears_before = raa_clears;
    pulse_sr_enter();
    wait_state(DEV_SELF_REFRESH, 100, "long stay entry");
    wait_cycles(2800000);
    pulse_sr_exit();
    wait_state(DEV_ACTIVE, 100, "long stay exit");
    wait_cycles(2);
    if (raa_clears != clears_before + 1) begin
      $error("self-refresh stay of %0d cycles: %0d RAA clears, expected 1",
             last_exit_grant - last_entry_grant, raa_clears - clears_before);
      errors++;
    end
    wait_hold_released(100, "long stay hold");
    cfg_refresh.raasrf = 12'd1;
  endtask

  // ---------------------------------------------------------------------------
  // Random scenario

  task automatic run_random(int cycles);
    grant_percent = 60;
    open_banks_when_free = 1'b1;
    cfg_pwr.pd_idle = 16'd12;
    cfg_pwr.sr_idle = 16'd1;
    cfg_pwr.pd_min = 8'd3;
    cfg_pwr.sr_min = 16'd30;
    cfg_refresh.raasrf = 12'd0;
    for (int i = 0; i < cycles; i++) begin
      int roll = $urandom_range(999);
      // Quiet stretches of random length so every state is reached
      if (roll < 3) begin
        set_idle();
        wait_cycles($urandom_range(400, 20));
      end else if (roll < 6) begin
        set_idle();
        wait_cycles($urandom_range(2000, 900));
      end
      roll = $urandom_range(999);
      axi_pwr_wake = (roll < 8);
      axi_pwr_busy = (roll >= 8 && roll < 12);
      txq_pwr_idle = !(roll >= 12 && roll < 14);
      dp_pwr_idle = !(roll == 14);
      refresh_pwr_pending = (roll >= 15 && roll < 20);
      recfg_pwr_pending = (roll == 20);
      train_pwr_pending = (roll == 21);
      cfg_mode = (roll == 22) ? MODE_QUIESCED : MODE_NORMAL;
      csr_pwr_sr_enter = (roll >= 23 && roll < 26);
      csr_pwr_sr_exit = (roll == 26);
      if ($urandom_range(9999) == 0 && !pwr_txq_hold) cfg_refresh.raasrf = 12'($urandom_range(2));
      @(negedge clk);
    end
    set_idle();
    grant_percent = 100;
    open_banks_when_free = 1'b0;
    cfg_pwr.pd_idle = 16'd0;
    cfg_pwr.sr_idle = 16'd0;
    wait_cycles(10);
    leave_power_state("random end");
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    cfg_pwr = '0;
    cfg_pwr.pd_min = 8'd4;
    cfg_pwr.sr_min = 16'd16;
    cfg_timing = '0;
    cfg_timing.xp = CK_TIMER_BITS'(XP_CK);
    cfg_timing.xs = LONG_TIMER_BITS'(XS_CK);
    cfg_refresh = '0;
    cfg_refresh.raasrf = 12'd1;
    set_idle();
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(5);

    case (scenario)
      "entry_timing": run_entry_timing();
      "same_cycle": run_same_cycle();
      "cancel": run_cancel();
      "min_stay": run_min_stay();
      "raa_boundary": run_raa_boundary();
      "reset_states": run_reset_states();
      "long_idle": run_long_idle();
      "long_self_refresh": run_long_self_refresh();
      "random": run_random(200000);
      default: begin
        $error("unknown scenario %s", scenario);
        errors++;
      end
    endcase
    wait_cycles(20);

    if (pd_pulses != entries_pd || sr_pulses != entries_sr) begin
      $error("entry pulses %0d and %0d for %0d PDE and %0d SRE", pd_pulses, sr_pulses, entries_pd,
             entries_sr);
      errors++;
    end
    $display("scenario %s: %0d PDE, %0d SRE, %0d exits, %0d RAA clears", scenario, entries_pd,
             entries_sr, exits, raa_clears);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $error("watchdog: scenario %s did not finish", scenario);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
