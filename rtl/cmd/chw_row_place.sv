// Row half-slot placement of the two pseudo channels of a channel
//
// The PC with priority takes the earliest half its candidate may use. The
// other PC then takes its earliest half that neither overlaps the first
// command nor breaks tRREFD against it. Only PRE is ever legal on a falling
// edge, and Table 32 of the HBM3 operations chapter allows any PRE of the other
// PC beside every rising-edge command we place here, so the pairing rules reduce
// to these two checks. We place every pair of row sources and every half the
// leader could take in parallel, because the source priority is known last,
// and the priority of this cycle and the chosen sources select one placement.
module chw_row_place
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input  row_cmd_e   [1:0][ROW_SOURCES-1:0] pack_place_cmd,
    input  half_mask_t [1:0][ROW_SOURCES-1:0] pack_place_legal,
    input  logic       [1:0][ROW_SOURCES-1:0] pack_place_select,
    input  logic                              pack_place_priority,
    output logic       [1:0]                  place_pack_grant,
    output half_t      [1:0]                  place_pack_half
);

  function automatic logic refresh_target(row_cmd_e cmd);
    return (cmd == ROW_ACT) || is_refresh(cmd);
  endfunction

  // Halves the second PC may take once the first holds "first_half". Two
  // commands overlap when each starts before the other ends.
  function automatic half_mask_t companion_mask(row_cmd_e first_cmd, int first_half,
                                                row_cmd_e second_cmd);
    half_mask_t mask;
    int first_length;
    int second_length;
    logic first_refresh;
    logic second_refresh;
    first_length   = int'(row_length(first_cmd));
    second_length  = int'(row_length(second_cmd));
    // tRREFD spans several cycles, so a per-bank refresh never shares a
    // cycle with a later ACT or refresh of the other PC
    first_refresh  = is_per_bank_refresh(first_cmd) && refresh_target(second_cmd);
    second_refresh = is_per_bank_refresh(second_cmd) && refresh_target(first_cmd);
    for (int k = 0; k < HALVES_PER_CYCLE; k++) begin
      mask[k] = !(first_length > 0 && second_length > 0 && k < first_half + first_length &&
                  first_half < k + second_length) && !(k > first_half && first_refresh) &&
          !(k < first_half && second_refresh);
    end
    return mask;
  endfunction

  // Earliest set half, written out so that no search loop is left to unroll
  function automatic half_t first_half(half_mask_t mask);
    logic none_below_2;
    logic none_below_4;
    none_below_2 = !mask[0] && !mask[1];
    none_below_4 = none_below_2 && !mask[2] && !mask[3];
    return {
      none_below_4 && (mask[4] || mask[5]),
      none_below_2 && (mask[2] || mask[3]),
      (!mask[0] && mask[1]) || (none_below_2 && !mask[2] && mask[3]) ||
          (none_below_4 && !mask[4] && mask[5])
    };
  endfunction

  // Each source's own earliest half
  logic [1:0][ROW_SOURCES-1:0] source_any;
  half_t [1:0][ROW_SOURCES-1:0] source_half;
  half_mask_t [1:0][ROW_SOURCES-1:0] source_first;

  always_comb begin
    for (int pc = 0; pc < 2; pc++) begin
      for (int src = 0; src < ROW_SOURCES; src++) begin
        source_any[pc][src]   = |pack_place_legal[pc][src];
        source_half[pc][src]  = first_half(pack_place_legal[pc][src]);
        source_first[pc][src] = '0;
        for (int half = HALVES_PER_CYCLE - 1; half >= 0; half--) begin
          if (pack_place_legal[pc][src][half]) source_first[pc][src] = half_mask_t'(1) << half;
        end
      end
    end
  end

  // Follower placements for every leader source, follower source and leader half
  logic  [1:0][ROW_SOURCES-1:0][ROW_SOURCES-1:0][HALVES_PER_CYCLE-1:0] pair_any;
  half_t [1:0][ROW_SOURCES-1:0][ROW_SOURCES-1:0][HALVES_PER_CYCLE-1:0] pair_half;

  always_comb begin
    for (int lead = 0; lead < 2; lead++) begin
      for (int lead_src = 0; lead_src < ROW_SOURCES; lead_src++) begin
        for (int follow_src = 0; follow_src < ROW_SOURCES; follow_src++) begin
          for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
            half_mask_t follow_legal;
            follow_legal = pack_place_legal[1-lead][follow_src] & companion_mask(
                pack_place_cmd[lead][lead_src], half, pack_place_cmd[1-lead][follow_src]);
            pair_any[lead][lead_src][follow_src][half] = |follow_legal;
            pair_half[lead][lead_src][follow_src][half] = first_half(follow_legal);
          end
        end
      end
    end
  end

  // Both priority cases, selected by the chosen sources
  // Each select is one-hot, so the results are ORs of masked terms.
  logic  [1:0][1:0] case_grant;
  half_t [1:0][1:0] case_half;

  always_comb begin
    for (int lead = 0; lead < 2; lead++) begin
      logic [ROW_SOURCES-1:0][HALVES_PER_CYCLE-1:0] lead_at;
      logic lead_placed;
      logic follow_any;
      half_t follow_half;
      logic paired_any;
      half_t paired_half;

      case_grant[lead][lead] = 1'b0;
      case_half[lead][lead] = '0;
      lead_placed = 1'b0;
      for (int lead_src = 0; lead_src < ROW_SOURCES; lead_src++) begin
        logic chosen;
        chosen = pack_place_select[lead][lead_src];
        case_grant[lead][lead] |= chosen && source_any[lead][lead_src];
        case_half[lead][lead] |= chosen ? source_half[lead][lead_src] : '0;
        lead_at[lead_src] = chosen ? source_first[lead][lead_src] : '0;
        lead_placed |= |lead_at[lead_src];
      end

      follow_any  = 1'b0;
      follow_half = '0;
      paired_any  = 1'b0;
      paired_half = '0;
      for (int follow_src = 0; follow_src < ROW_SOURCES; follow_src++) begin
        logic chosen;
        chosen = pack_place_select[1-lead][follow_src];
        follow_any |= chosen && source_any[1-lead][follow_src];
        follow_half |= chosen ? source_half[1-lead][follow_src] : '0;
        for (int lead_src = 0; lead_src < ROW_SOURCES; lead_src++) begin
          for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
            logic hit;
            hit = chosen && lead_at[lead_src][half];
            paired_any |= hit && pair_any[lead][lead_src][follow_src][half];
            paired_half |= hit ? pair_half[lead][lead_src][follow_src][half] : '0;
          end
        end
      end
      case_grant[lead][1-lead] = lead_placed ? paired_any : follow_any;
      case_half[lead][1-lead]  = lead_placed ? paired_half : follow_half;
    end
  end

  assign place_pack_grant = case_grant[pack_place_priority];
  assign place_pack_half  = case_half[pack_place_priority];

endmodule
