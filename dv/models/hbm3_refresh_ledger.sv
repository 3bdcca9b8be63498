// Refresh obligations per SID, REFpb rounds and RAA counters of one channel
package hbm3_refresh_pkg;

  import chw_pkg::*;
  import hbm3_model_pkg::*;

  localparam int MAX_POSTPONED = 8;
  localparam int MAX_PER_REFI = 9;
  localparam int MAX_SIDS = 1 << MAX_SID_BITS;

  class hbm3_refresh_ledger;
    hbm3_report report;
    int num_sids;

    // Obligations in REFab units per PC and SID, positive when postponed
    int debt[MAX_PCS][MAX_SIDS];
    logic [BANKS_PER_SID-1:0] round_mask[MAX_PCS][MAX_SIDS];
    longint payments[MAX_PCS][MAX_SIDS][$];
    longint round_done_half[MAX_PCS];

    longint refi_halves;
    longint last_accrual;
    longint next_accrual;
    longint frozen_remaining;
    bit frozen;
    bit waiting_start;

    int raa[MAX_PCS][MAX_BANKS];

    function new(hbm3_report sink, int sids);
      report   = sink;
      num_sids = sids;
      reset(0, 1);
    endfunction

    // With wait_start the count stands still until start(), as it does in
    // self-refresh, with a whole tREFI to go
    function void reset(longint now, int refi_ck, bit wait_start = 1'b0);
      refi_halves = 2 * longint'(refi_ck);
      last_accrual = now;
      next_accrual = now + refi_halves;
      frozen = wait_start;
      frozen_remaining = wait_start ? refi_halves : 0;
      waiting_start = wait_start;
      for (int pc = 0; pc < MAX_PCS; pc++) begin
        round_done_half[pc] = NEVER;
        for (int sid = 0; sid < MAX_SIDS; sid++) begin
          debt[pc][sid] = 0;
          round_mask[pc][sid] = '0;
          payments[pc][sid].delete();
        end
        for (int bank = 0; bank < MAX_BANKS; bank++) raa[pc][bank] = 0;
      end
    endfunction

    // Every tREFI outside self-refresh adds one obligation per SID
    function void advance(longint now);
      if (frozen) return;
      while (now >= next_accrual) begin
        for (int pc = 0; pc < MAX_PCS; pc++) begin
          for (int sid = 0; sid < num_sids; sid++) begin
            debt[pc][sid]++;
            tb_cover_pkg::hit($sformatf("refresh_owed%0d", debt[pc][sid]));
            if (debt[pc][sid] > MAX_POSTPONED)
              report.flag(V_REF_POSTPONED, next_accrual, $sformatf(
                          "PC%0d SID%0d has %0d refreshes postponed", pc, sid, debt[pc][sid]));
          end
        end
        last_accrual = next_accrual;
        next_accrual += refi_halves;
      end
    endfunction

    // A new tREFI counts from the last charge, as the interface document
    // gives it. A time since then that already holds the new tREFI is charged
    // once, now or at the end of a self-refresh stay, and the count restarts.
    function void set_refi(longint now, int refi_ck);
      longint halves = 2 * longint'(refi_ck);
      if (halves == refi_halves) return;
      // Payments that have left the window stay out after a rise
      for (int pc = 0; pc < MAX_PCS; pc++) begin
        for (int sid = 0; sid < num_sids; sid++) begin
          while (payments[pc][sid].size() > 0 && payments[pc][sid][0] <= now - refi_halves)
          void'(payments[pc][sid].pop_front());
        end
      end
      if (frozen) begin
        frozen_remaining += halves - refi_halves;
        if (frozen_remaining < 0) frozen_remaining = 0;
      end else begin
        advance(now);
        next_accrual = last_accrual + halves;
        if (next_accrual < now) next_accrual = now;
      end
      refi_halves = halves;
    endfunction

    // Refresh enabled after initialization
    function void start(longint now);
      if (!waiting_start) return;
      waiting_start = 1'b0;
      thaw(now);
    endfunction

    function void freeze(longint now);
      if (waiting_start) return;
      advance(now);
      frozen_remaining = next_accrual - now;
      frozen = 1'b1;
    endfunction

    function void thaw(longint now);
      if (!frozen || waiting_start) return;
      next_accrual = now + frozen_remaining;
      last_accrual = next_accrual - refi_halves;
      frozen = 1'b0;
    endfunction

    // The window ages through self-refresh stays too. The specification does
    // not say, and the HBM3 operations chapter (section 6.3.2.5) counts the
    // REFRESH commands within any tREFI of time.
    function void pay(int pc, int sid, longint now);
      debt[pc][sid]--;
      while (payments[pc][sid].size() > 0 && payments[pc][sid][0] <= now - refi_halves)
      void'(payments[pc][sid].pop_front());
      payments[pc][sid].push_back(now);
      if (payments[pc][sid].size() > MAX_PER_REFI)
        report.flag(
            V_REF_WINDOW, now, $sformatf(
            "PC%0d SID%0d has %0d refreshes within one tREFI", pc, sid, payments[pc][sid].size()));
    endfunction

    // A REFab pays every SID and discards every partial round
    function void refresh_all(int pc, longint now, int dec);
      for (int sid = 0; sid < num_sids; sid++) begin
        pay(pc, sid, now);
        round_mask[pc][sid] = '0;
      end
      for (int bank = 0; bank < MAX_BANKS; bank++) raa[pc][bank] = floor_sub(raa[pc][bank], dec);
    endfunction

    // A REFpb pays its SID only when it completes the round of 16 banks
    function void refresh_bank(int pc, int bank, longint now, int dec);
      int sid = bank / BANKS_PER_SID;
      int ba = bank % BANKS_PER_SID;
      if (round_mask[pc][sid][ba])
        report.flag(V_REFPB_TWICE, now, $sformatf(
                    "REFpb PC%0d bank %0d twice in one round of SID%0d", pc, bank, sid));
      round_mask[pc][sid][ba] = 1'b1;
      if (&round_mask[pc][sid]) begin
        round_mask[pc][sid] = '0;
        round_done_half[pc] = now;
        pay(pc, sid, now);
      end
      raa[pc][bank] = floor_sub(raa[pc][bank], dec);
    endfunction

    function void activate(int pc, int bank, longint now, bit limit_active, int mmt);
      if (limit_active && raa[pc][bank] >= mmt)
        report.flag(V_RAA_MMT, now, $sformatf(
                    "ACT PC%0d bank %0d with RAA %0d at RAAMMT %0d", pc, bank, raa[pc][bank], mmt));
      raa[pc][bank]++;
    endfunction

    function void rfm_bank(int pc, int bank, int imt);
      raa[pc][bank] = floor_sub(raa[pc][bank], imt);
    endfunction

    function void rfm_all(int pc, int imt);
      for (int bank = 0; bank < MAX_BANKS; bank++) raa[pc][bank] = floor_sub(raa[pc][bank], imt);
    endfunction

    function bit round_open(int pc);
      for (int sid = 0; sid < num_sids; sid++) if (round_mask[pc][sid] != '0) return 1'b1;
      return 1'b0;
    endfunction

    function void clear_raa();
      for (int pc = 0; pc < MAX_PCS; pc++)
      for (int bank = 0; bank < MAX_BANKS; bank++) raa[pc][bank] = 0;
    endfunction

    function bit raa_all_zero();
      for (int pc = 0; pc < MAX_PCS; pc++)
      for (int bank = 0; bank < MAX_BANKS; bank++) if (raa[pc][bank] != 0) return 1'b0;
      return 1'b1;
    endfunction

    function int window_count(int pc, int sid, longint now);
      int count = 0;
      for (int i = 0; i < payments[pc][sid].size(); i++)
      if (payments[pc][sid][i] > now - refi_halves) count++;
      return count;
    endfunction

    static function int floor_sub(int value, int amount);
      return (value > amount) ? value - amount : 0;
    endfunction
  endclass

endpackage
