// An enum constant named through an instance whose parameters differ from
// the defaults makes Verilator 5.052 fault, so the enum lives in a package and
// the monitor gives its constants back as localparams.
package cmd_monitor_pkg;

  typedef enum int {
    D_NONE,
    D_ACT,
    D_PREPB,
    D_PREAB,
    D_REFPB,
    D_REFAB,
    D_RFMPB,
    D_RFMAB,
    D_PDE,
    D_SRE,
    D_PDX,
    D_SRX,
    D_RD,
    D_WR,
    D_MRS
  } kind_e;

endpackage

// Independent decoder and rule checker of one channel's command pins
//
// The monitor decodes the row and column truth tables from phy_cmd, keeps
// time in halves from the first frame after reset and checks every timing,
// Table 32 pairing, ACT overlap, rising-edge rule, slot ownership and APAR.
// It shares no code with the design beyond the frame and timing structs.
module cmd_bus_monitor
  import chw_pkg::*;
  import cmd_monitor_pkg::kind_e;
#(
    parameter int SID_BITS = 2
) (
    input logic     clk,
    input logic     rst_n,
    input phy_cmd_t phy_cmd,
    input timing_t  timing
);

  localparam longint NEVER = -64'sd1000000;
  localparam int BANKS = 16 << SID_BITS;
  localparam logic [9:0] RNOP = 10'b0000001111;
  // In power-down and self-refresh the idle row pins keep R3 low
  localparam logic [9:0] POWER_HOLD = 10'b0000000111;

  // Command kinds, also named through the instance by the testbench
  localparam kind_e D_NONE = cmd_monitor_pkg::D_NONE;
  localparam kind_e D_ACT = cmd_monitor_pkg::D_ACT;
  localparam kind_e D_PREPB = cmd_monitor_pkg::D_PREPB;
  localparam kind_e D_PREAB = cmd_monitor_pkg::D_PREAB;
  localparam kind_e D_REFPB = cmd_monitor_pkg::D_REFPB;
  localparam kind_e D_REFAB = cmd_monitor_pkg::D_REFAB;
  localparam kind_e D_RFMPB = cmd_monitor_pkg::D_RFMPB;
  localparam kind_e D_RFMAB = cmd_monitor_pkg::D_RFMAB;
  localparam kind_e D_PDE = cmd_monitor_pkg::D_PDE;
  localparam kind_e D_SRE = cmd_monitor_pkg::D_SRE;
  localparam kind_e D_PDX = cmd_monitor_pkg::D_PDX;
  localparam kind_e D_SRX = cmd_monitor_pkg::D_SRX;
  localparam kind_e D_RD = cmd_monitor_pkg::D_RD;
  localparam kind_e D_WR = cmd_monitor_pkg::D_WR;
  localparam kind_e D_MRS = cmd_monitor_pkg::D_MRS;

  // Decoded command, also compared against the grants by the testbench
  typedef struct {
    kind_e  kind;
    int     pc;
    int     bank;
    int     row;
    int     col;
    bit     auto_pre;
    longint half;
  } decoded_t;

  int errors;
  int count[kind_e];
  int pairings[string];
  decoded_t log_q[$];

  // Timing values as signed integers
  int tm_rl;
  int tm_wl;
  int tm_ras_h;
  int tm_rp_h;
  int tm_rtp_h;
  int tm_wr_h;
  int tm_rc;
  int tm_rcdrd;
  int tm_rcdwr;
  int tm_rrd;
  int tm_faw;
  int tm_ccds;
  int tm_ccdl;
  int tm_ccdr;
  int tm_wtrs;
  int tm_wtrl;
  int tm_rtw;
  int tm_rrefd;
  int tm_rfcab;
  int tm_rfcpb;
  int tm_mrd;
  int tm_mod;
  int tm_rdmrs;
  int tm_xp;
  int tm_xs;
  int tm_ap_rtp;
  int tm_ap_wr;
  int tm_ap_ras;

  // Bank and channel state
  bit bank_open[2][BANKS];
  longint act_at[2][BANKS];
  longint pre_at[2][BANKS];
  longint rd_at[2][BANKS];
  longint wr_at[2][BANKS];
  longint refpb_at[2][BANKS];
  longint auto_pre_at[2][BANKS];
  longint acts[2][$];
  longint last_act[2];
  longint last_refpb_pc[2];
  longint last_rd[2];
  longint last_wr[2];
  longint last_rd_group[2][4];
  longint last_wr_group[2][4];
  longint last_rd_sid[2][4];
  longint refab_at[2];
  longint round_end[2];
  bit round_done[2][4][16];
  longint last_refpb_chan;
  longint last_mrs;
  longint last_rd_chan;
  longint exit_at;
  longint exit_wait;
  int power_state;  // 0 none, 1 power-down, 2 self-refresh

  // Decode context
  int act_part;
  decoded_t act_pending;
  decoded_t rising_cmd;
  bit rising_valid;
  longint frame;

  function automatic void fail(string rule, longint half, string text);
    errors++;
    $error("[cmd monitor] %s at CK %0d.%0d: %s", rule, half / 2, (half % 2) * 5, text);
  endfunction

  function automatic void need(bit ok, string rule, longint half, string text);
    if (!ok) fail(rule, half, text);
  endfunction

  function automatic int group_of(int bank);
    int ba;
    ba = bank % 16;
    return {ba[timing.bg_sel[1]], ba[timing.bg_sel[0]]};
  endfunction

  function automatic void load_timing();
    tm_rl = int'(timing.rl);
    tm_wl = int'(timing.wl);
    tm_ras_h = int'(timing.ras_h);
    tm_rp_h = int'(timing.rp_h);
    tm_rtp_h = int'(timing.rtp_h);
    tm_wr_h = int'(timing.wr_h);
    tm_rc = int'(timing.rc);
    tm_rcdrd = int'(timing.rcdrd);
    tm_rcdwr = int'(timing.rcdwr);
    tm_rrd = int'(timing.rrd);
    tm_faw = int'(timing.faw);
    tm_ccds = int'(timing.ccds);
    tm_ccdl = int'(timing.ccdl);
    tm_ccdr = int'(timing.ccdr);
    tm_wtrs = int'(timing.wtrs);
    tm_wtrl = int'(timing.wtrl);
    tm_rtw = int'(timing.rtw);
    tm_rrefd = int'(timing.rrefd);
    tm_rfcab = int'(timing.rfcab);
    tm_rfcpb = int'(timing.rfcpb);
    tm_mrd = int'(timing.mrd);
    tm_mod = int'(timing.mod);
    tm_rdmrs = int'(timing.rdmrs);
    tm_xp = int'(timing.xp);
    tm_xs = int'(timing.xs);
    tm_ap_rtp = int'(timing.ap_rtp);
    tm_ap_wr = int'(timing.ap_wr);
    tm_ap_ras = int'(timing.ap_ras);
  endfunction

  function automatic void reset_state();
    for (int pc = 0; pc < 2; pc++) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_open[pc][b] = 0;
        act_at[pc][b] = NEVER;
        pre_at[pc][b] = NEVER;
        rd_at[pc][b] = NEVER;
        wr_at[pc][b] = NEVER;
        refpb_at[pc][b] = NEVER;
        auto_pre_at[pc][b] = NEVER;
      end
      acts[pc].delete();
      last_act[pc] = NEVER;
      last_refpb_pc[pc] = NEVER;
      last_rd[pc] = NEVER;
      last_wr[pc] = NEVER;
      for (int g = 0; g < 4; g++) begin
        last_rd_group[pc][g] = NEVER;
        last_wr_group[pc][g] = NEVER;
        last_rd_sid[pc][g]   = NEVER;
        for (int b = 0; b < 16; b++) round_done[pc][g][b] = 0;
      end
      refab_at[pc]  = NEVER;
      round_end[pc] = NEVER;
    end
    log_q.delete();
    last_refpb_chan = NEVER;
    last_mrs = NEVER;
    last_rd_chan = NEVER;
    exit_at = NEVER;
    exit_wait = 0;
    power_state = 0;
    act_part = 0;
    rising_valid = 0;
    frame = 0;
  endfunction

  // Checks shared by every command
  function automatic void check_common(decoded_t cmd);
    if (cmd.kind != D_MRS) begin
      need(cmd.half >= last_mrs + 2 * tm_mod, "tMOD", cmd.half, "command inside tMOD");
    end
    need(cmd.half >= exit_at + exit_wait, "tXP/tXS", cmd.half, "command inside exit time");
    if (power_state != 0) begin
      need(cmd.kind inside {D_PDX, D_SRX}, "power", cmd.half, "command while powered down");
    end
  endfunction

  function automatic void do_act(decoded_t cmd);
    int pc;
    int b;
    longint t;
    pc = cmd.pc;
    b  = cmd.bank;
    t  = cmd.half;
    need(!bank_open[pc][b], "ACT open bank", t, $sformatf("PC%0d bank %0d", pc, b));
    need(t >= pre_at[pc][b] + tm_rp_h, "tRP", t, $sformatf("PC%0d bank %0d", pc, b));
    need(t >= act_at[pc][b] + 2 * tm_rc, "tRC", t, "");
    need(t >= last_act[pc] + 2 * tm_rrd, "tRRD", t, "after ACT");
    need(t >= last_refpb_pc[pc] + 2 * tm_rrd, "tRRD", t, "after REFpb");
    if (acts[pc].size() >= 4) begin
      need(t >= acts[pc][acts[pc].size()-4] + 2 * tm_faw, "tFAW", t, "");
    end
    need(t >= refab_at[pc] + 2 * tm_rfcab, "tRFCab", t, "");
    need(t >= refpb_at[pc][b] + 2 * tm_rfcpb, "tRFCpb", t, "");
    need(t >= last_refpb_chan + 2 * tm_rrefd, "tRREFD", t, "");
    bank_open[pc][b] = 1;
    act_at[pc][b] = t;
    last_act[pc] = t;
    acts[pc].push_back(t);
    if (acts[pc].size() > 4) void'(acts[pc].pop_front());
  endfunction

  // A bank stays open after RDA or WRA until its auto-precharge starts
  function automatic void close_check(int pc, int b, longint t);
    if (!bank_open[pc][b] && t >= auto_pre_at[pc][b]) return;
    need(t >= act_at[pc][b] + tm_ras_h, "tRAS", t, $sformatf("PC%0d bank %0d", pc, b));
    need(t >= rd_at[pc][b] + tm_rtp_h, "tRTP", t, $sformatf("PC%0d bank %0d", pc, b));
    need(t >= wr_at[pc][b] + 2 * (tm_wl + 2) + tm_wr_h, "tWR", t, $sformatf("PC%0d bank %0d", pc, b
         ));
  endfunction

  function automatic void do_row(decoded_t cmd);
    int pc;
    longint t;
    pc = cmd.pc;
    t  = cmd.half;
    check_common(cmd);
    unique case (cmd.kind)
      D_PREPB: begin
        close_check(pc, cmd.bank, t);
        bank_open[pc][cmd.bank] = 0;
        if (pre_at[pc][cmd.bank] < t) pre_at[pc][cmd.bank] = t;
      end
      D_PREAB: begin
        for (int b = 0; b < BANKS; b++) begin
          close_check(pc, b, t);
          bank_open[pc][b] = 0;
          if (pre_at[pc][b] < t) pre_at[pc][b] = t;
        end
      end
      D_REFPB, D_RFMPB: begin
        int b;
        int sid;
        b   = cmd.bank;
        sid = b / 16;
        need(t % 2 == 0, "rising edge", t, "per-bank refresh on a falling edge");
        need(!bank_open[pc][b], "REF open bank", t, "");
        need(t >= pre_at[pc][b] + tm_rp_h, "tRP", t, "before per-bank refresh");
        need(t >= refpb_at[pc][b] + 2 * tm_rfcpb, "tRFCpb", t, "");
        need(t >= last_act[pc] + 2 * tm_rrd, "tRRD", t, "ACT to per-bank refresh");
        need(t >= last_refpb_chan + 2 * tm_rrefd, "tRREFD", t, "");
        need(t >= refab_at[pc] + 2 * tm_rfcab, "tRFCab", t, "");
        need(t >= round_end[pc] + 2 * tm_rfcpb, "tRFCpb", t, "after a completed round");
        if (cmd.kind == D_REFPB) begin
          bit complete;
          need(!round_done[pc][sid][b%16], "REFpb round", t, "bank refreshed twice in a round");
          round_done[pc][sid][b%16] = 1;
          complete = 1;
          for (int k = 0; k < 16; k++) complete &= round_done[pc][sid][k];
          if (complete) begin
            for (int k = 0; k < 16; k++) round_done[pc][sid][k] = 0;
            round_end[pc] = t;
          end
        end
        refpb_at[pc][b]   = t;
        last_refpb_pc[pc] = t;
        last_refpb_chan   = t;
      end
      D_REFAB, D_RFMAB: begin
        need(t % 2 == 0, "rising edge", t, "all-bank refresh on a falling edge");
        for (int b = 0; b < BANKS; b++) begin
          need(!bank_open[pc][b], "REF open bank", t, $sformatf("bank %0d", b));
          need(t >= pre_at[pc][b] + tm_rp_h, "tRP", t, "before all-bank refresh");
        end
        need(t >= refab_at[pc] + 2 * tm_rfcab, "tRFCab", t, "");
        if (cmd.kind == D_RFMAB) begin
          need(t >= round_end[pc] + 2 * tm_rfcpb, "tRFCpb", t, "RFM after a completed round");
        end else begin
          for (int s = 0; s < 4; s++) for (int k = 0; k < 16; k++) round_done[pc][s][k] = 0;
        end
        refab_at[pc] = t;
      end
      D_PDE, D_SRE: begin
        for (int p = 0; p < 2; p++) begin
          for (int b = 0; b < BANKS; b++) begin
            need(!bank_open[p][b], "power entry", t, "bank open");
            need(t >= pre_at[p][b] + tm_rp_h, "tRP", t, "before power entry");
          end
        end
        power_state = (cmd.kind == D_PDE) ? 1 : 2;
      end
      D_PDX, D_SRX: begin
        exit_at = t;
        exit_wait = 2 * ((cmd.kind == D_PDX) ? tm_xp : tm_xs);
        power_state = 0;
      end
      default: ;
    endcase
  endfunction

  function automatic void do_col(decoded_t cmd);
    int pc;
    int b;
    int g;
    longint t;
    pc = cmd.pc;
    b  = cmd.bank;
    t  = cmd.half;
    g  = group_of(b);
    check_common(cmd);
    if (cmd.kind == D_MRS) begin
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < BANKS; k++) begin
          need(!bank_open[p][k], "MRS open bank", t, "");
          need(t >= pre_at[p][k] + tm_rp_h, "tRP", t, "before MRS");
        end
        need(t >= refab_at[p] + 2 * tm_rfcab, "tRFCab", t, "before MRS");
      end
      need(t >= last_mrs + 2 * tm_mrd, "tMRD", t, "");
      need(t >= last_rd_chan + 2 * tm_rdmrs, "tRDMRS", t, "");
      last_mrs = t;
      return;
    end
    need((t / 2) % 2 == pc, "slot owner", t, $sformatf("PC%0d column command", pc));
    need(bank_open[pc][b], "column closed bank", t, $sformatf("PC%0d bank %0d", pc, b));
    if (cmd.kind == D_RD) begin
      need(t >= act_at[pc][b] + 2 * tm_rcdrd, "tRCDRD", t, "");
      need(t >= last_rd[pc] + 2 * tm_ccds, "tCCDS", t, "RD");
      need(t >= last_rd_group[pc][g] + 2 * tm_ccdl, "tCCDL", t, "RD");
      for (int s = 0; s < 4; s++) begin
        if (s != b / 16) need(t >= last_rd_sid[pc][s] + 2 * tm_ccdr, "tCCDR", t, "");
      end
      need(t >= last_wr[pc] + 2 * (tm_wl + 2 + tm_wtrs), "tWTRS", t, "");
      need(t >= last_wr_group[pc][g] + 2 * (tm_wl + 2 + tm_wtrl), "tWTRL", t, "");
      last_rd[pc] = t;
      last_rd_group[pc][g] = t;
      last_rd_sid[pc][b/16] = t;
      last_rd_chan = t;
      rd_at[pc][b] = t;
    end else begin
      need(t >= act_at[pc][b] + 2 * tm_rcdwr, "tRCDWR", t, "");
      need(t >= last_wr[pc] + 2 * tm_ccds, "tCCDS", t, "WR");
      need(t >= last_wr_group[pc][g] + 2 * tm_ccdl, "tCCDL", t, "WR");
      need(t >= last_rd[pc] + 2 * tm_rtw, "tRTW", t, "");
      last_wr[pc] = t;
      last_wr_group[pc][g] = t;
      wr_at[pc][b] = t;
    end
    if (cmd.auto_pre) begin
      longint close_ck;
      close_ck = (cmd.kind == D_RD) ? t / 2 + tm_ap_rtp : t / 2 + tm_wl + 2 + tm_ap_wr;
      if (act_at[pc][b] / 2 + tm_ap_ras > close_ck) close_ck = act_at[pc][b] / 2 + tm_ap_ras;
      bank_open[pc][b] = 0;
      pre_at[pc][b] = 2 * close_ck;
      auto_pre_at[pc][b] = 2 * close_ck;
    end
  endfunction

  // Table 32 for a PRE on the falling edge after a rising-edge command
  function automatic void check_pairing(decoded_t pre);
    string name;
    bit same_pc;
    bit ok;
    if (!rising_valid) return;
    same_pc = (rising_cmd.pc == pre.pc);
    ok = 0;
    unique case (rising_cmd.kind)
      D_ACT, D_PREPB, D_REFPB, D_RFMPB:
      ok = !same_pc || (pre.kind == D_PREPB && pre.bank != rising_cmd.bank);
      D_PREAB, D_REFAB, D_RFMAB: ok = !same_pc;
      default: ok = 0;
    endcase
    name = $sformatf(
        "%s+%s %s",
        rising_cmd.kind.name(),
        pre.kind.name(),
        same_pc ? string'("same PC") : string'("other PC")
    );
    if (!pairings.exists(name)) pairings[name] = 0;
    pairings[name]++;
    need(ok, "Table 32", pre.half, name);
  endfunction

  function automatic logic [9:0] idle_pins();
    return (power_state != 0) ? POWER_HOLD : RNOP;
  endfunction

  function automatic decoded_t decode_row_first(logic [9:0] pins, longint t);
    decoded_t cmd;
    cmd = '{kind: D_NONE, pc: pins[3], bank: 0, row: 0, col: 0, auto_pre: 0, half: t};
    cmd.bank = {pins[5:4], pins[9:6]};
    if (SID_BITS == 0) cmd.bank = pins[9:6];
    unique case (pins[2:0])
      3'b110: cmd.kind = D_ACT;
      3'b001: cmd.kind = D_PREPB;
      3'b101: cmd.kind = D_PREAB;
      3'b000: cmd.kind = D_REFPB;
      3'b100: cmd.kind = D_RFMPB;
      3'b011: cmd.kind = pins[8] ? D_RFMAB : D_REFAB;
      3'b010: cmd.kind = pins[3] ? D_PDE : D_SRE;
      default: begin
        if (power_state == 1 && pins[3]) cmd.kind = D_PDX;
        else if (power_state == 2 && pins[3]) cmd.kind = D_SRX;
        else cmd.kind = D_NONE;
      end
    endcase
    return cmd;
  endfunction

  function automatic void record(decoded_t cmd);
    count[cmd.kind]++;
    log_q.push_back(cmd);
  endfunction

  // One frame cycle
  function automatic void take_frame(phy_cmd_t f);
    decoded_t col_cmd[3];
    bit refresh_ck[3];
    bit power_ck[3];
    int refresh_pc[3];
    logic [9:0] prev_pins;
    load_timing();
    for (int ck = 0; ck < 3; ck++) begin
      refresh_ck[ck] = 0;
      power_ck[ck]   = 0;
      refresh_pc[ck] = 0;
    end

    // APAR
    for (int h = 0; h < 6; h++) begin
      need(f.apar[h] == ^{f.row[h], f.arfu[h], f.col[h/2][h%2]}, "APAR", frame * 6 + h, "");
      need(f.arfu[h] == 1'b0, "ARFU", frame * 6 + h, "");
    end

    // Column decode
    for (int ck = 0; ck < 3; ck++) begin
      logic [7:0] rise;
      logic [7:0] fall;
      decoded_t cmd;
      rise = f.col[ck][0];
      fall = f.col[ck][1];
      cmd = '{
          kind: D_NONE,
          pc: rise[4],
          bank: 0,
          row: 0,
          col: fall[7:3],
          auto_pre: rise[3],
          half: frame * 6 + 2 * ck
      };
      cmd.bank = {rise[6:5], fall[2:0], rise[7]};
      if (SID_BITS == 0) cmd.bank = {fall[2:0], rise[7]};
      unique case (rise[2:0])
        3'b111:  cmd.kind = D_NONE;
        3'b101:  cmd.kind = D_RD;
        3'b001:  cmd.kind = D_WR;
        3'b000: begin
          cmd.kind = D_MRS;
          cmd.auto_pre = 0;
          cmd.col = {fall[7:3], rise[6:4]};  // OP[7:0]
          cmd.bank = {rise[3], fall[2:0], rise[7]};  // MA[4:0]
        end
        default: fail("decode", cmd.half, $sformatf("column pins %b", rise));
      endcase
      col_cmd[ck] = cmd;
    end

    // Row decode in time order, with the column command of each CK
    for (int h = 0; h < 6; h++) begin
      longint t;
      logic [9:0] pins;
      t = frame * 6 + h;
      pins = f.row[h];
      if (h % 2 == 0) begin
        rising_valid = 0;
        if (col_cmd[h/2].kind != D_NONE) begin
          if (col_cmd[h/2].kind == D_MRS) begin
            need(pins == RNOP && f.row[h+1] == RNOP && act_part == 0, "RNOP beside MRS", t, "");
          end
          do_col(col_cmd[h/2]);
          record(col_cmd[h/2]);
        end
      end
      if (act_part == 1) begin
        need(t % 2 == 1 && pins[1:0] == 2'b11, "ACT overlap", t, "second edge");
        act_pending.row = pins[8:2] << 8;
        act_part = 2;
      end else if (act_part == 2) begin
        need(t % 2 == 0 && pins[1:0] == 2'b11, "ACT overlap", t, "third edge");
        act_pending.row |= pins[9:2];
        act_part = 0;
        act_pending.half = t;
        do_act(act_pending);
        rising_cmd = act_pending;
        act_pending.half = t - 2;
        record(act_pending);
        rising_valid = 1;
      end else if (h % 2 == 1 && power_ck[h/2]) begin
        need(pins == prev_pins, "PDE/SRE", t, "second edge differs");
      end else begin
        decoded_t cmd;
        cmd = decode_row_first(pins, t);
        if (cmd.kind != D_NONE) begin
          if (h % 2 == 1) begin
            need(cmd.kind inside {D_PREPB, D_PREAB}, "falling edge", t, cmd.kind.name());
            if (cmd.kind inside {D_PREPB, D_PREAB}) check_pairing(cmd);
          end
          if (cmd.kind == D_ACT) begin
            act_pending = cmd;
            act_part = 1;
            check_common(cmd);
          end else begin
            do_row(cmd);
            record(cmd);
            if (h % 2 == 0) begin
              rising_cmd   = cmd;
              rising_valid = 1;
            end
          end
          if (cmd.kind inside {D_PDE, D_SRE}) power_ck[h/2] = 1;
          if (cmd.kind inside {D_REFPB, D_REFAB, D_RFMPB, D_RFMAB}) begin
            refresh_ck[h/2] = 1;
            refresh_pc[h/2] = cmd.pc;
          end
          if (cmd.kind inside {D_PDE, D_SRE, D_PDX, D_SRX}) begin
            refresh_ck[h/2] = 1;
            refresh_pc[h/2] = -1;
          end
        end else if (h % 2 == 0) begin
          need(pins == idle_pins(), "decode", t, $sformatf("row pins %b", pins));
        end else if (pins != idle_pins()) begin
          fail("decode", t, $sformatf("row pins %b", pins));
        end
      end
      prev_pins = pins;
    end

    // REF, RFM and power commands need a CNOP of their own PC in their CK
    for (int ck = 0; ck < 3; ck++) begin
      if (refresh_ck[ck] && col_cmd[ck].kind != D_NONE) begin
        need(refresh_pc[ck] >= 0 && col_cmd[ck].kind != D_MRS && col_cmd[ck].pc != refresh_pc[ck],
             "CNOP beside REF", frame * 6 + 2 * ck, "");
        if (refresh_pc[ck] >= 0 && col_cmd[ck].pc != refresh_pc[ck]) begin
          if (!pairings.exists("REF beside other PC column"))
            pairings["REF beside other PC column"] = 0;
          pairings["REF beside other PC column"]++;
        end
      end
    end
    frame++;
  endfunction

  initial reset_state();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
    end else begin
      take_frame(phy_cmd);
    end
  end

endmodule
