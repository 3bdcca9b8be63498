// Row-bus use of one channel over a window, from the decoded command log
class row_bus_monitor;

  longint cycles;
  int acts[2];
  int precharges[2];
  int precharges_all[2];
  int auto_precharges[2];
  int refreshes[2];
  int columns[2];
  longint busy_halves;

  // An ACT holds three half-slots and PDE or SRE two, every other row command one
  function void collect(cmd_decoder decoder, longint from_half, longint to_half);
    cycles = (to_half - from_half) / HALVES_PER_CYCLE;
    busy_halves = 0;
    for (int pc = 0; pc < 2; pc++) begin
      acts[pc] = 0;
      precharges[pc] = 0;
      precharges_all[pc] = 0;
      auto_precharges[pc] = 0;
      refreshes[pc] = 0;
      columns[pc] = 0;
    end
    foreach (decoder.log[k]) begin
      cmd_entry_t e;
      e = decoder.log[k];
      if (e.half < from_half || e.half >= to_half) continue;
      case (e.kind)
        DEC_ACT: begin
          acts[e.pc]++;
          busy_halves += 3;
        end
        DEC_PREPB: begin
          precharges[e.pc]++;
          busy_halves++;
        end
        DEC_PREAB: begin
          precharges_all[e.pc]++;
          busy_halves++;
        end
        DEC_REFPB, DEC_REFAB, DEC_RFMPB, DEC_RFMAB: begin
          refreshes[e.pc]++;
          busy_halves++;
        end
        DEC_PDE, DEC_SRE: busy_halves += 2;
        DEC_PDX, DEC_SRX: busy_halves++;
        DEC_RD, DEC_WR: begin
          columns[e.pc]++;
          if (e.auto_pre) auto_precharges[e.pc]++;
        end
        default: ;
      endcase
    end
  endfunction

  // Activate rate that tRRD and tFAW allow one PC, in ACT per CK
  static function real act_limit_per_ck(int rrd, int faw);
    real spacing;
    spacing = real'(rrd);
    if (real'(faw) / 4.0 > spacing) spacing = real'(faw) / 4.0;
    return 1.0 / spacing;
  endfunction

  function real act_per_ck(int pc);
    return (cycles == 0) ? 0.0 : real'(acts[pc]) / real'(CK_PER_CYCLE * cycles);
  endfunction

  function real auto_share(int pc);
    int closes;
    closes = auto_precharges[pc] + precharges[pc];
    return (closes == 0) ? 0.0 : real'(auto_precharges[pc]) / real'(closes);
  endfunction

  function void print(string label, int channel, int rrd, int faw);
    real limit;
    limit = act_limit_per_ck(rrd, faw);
    $display("tb_hbmc: row bus, %s, channel %0d over %0d cycles: %0.1f%% of the row half-slots busy",
             label, channel, cycles,
             (cycles == 0) ? 0.0 : 100.0 * real'(busy_halves) / real'(HALVES_PER_CYCLE * cycles));
    for (int pc = 0; pc < 2; pc++)
      $display(
          "tb_hbmc: row bus, %s, channel %0d PC%0d: %0.3f ACT and %0.3f PRE per cycle (%0d PREab), %0.1f%% of closes by auto-precharge, %0d refresh, ACT %0.4f per CK = %0.1f%% of the tRRD/tFAW limit %0.4f",
          label, channel, pc, (cycles == 0) ? 0.0 : real'(acts[pc]) / real'(cycles),
          (cycles == 0) ? 0.0 : real'(precharges[pc] + precharges_all[pc]) / real'(cycles),
          precharges_all[pc], 100.0 * auto_share(pc), refreshes[pc], act_per_ck(pc),
          100.0 * act_per_ck(pc) / limit, limit);
  endfunction

endclass
