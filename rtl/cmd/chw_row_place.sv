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

  function automatic half_mask_t occupancy(row_cmd_e cmd, int half);
    half_mask_t mask;
    mask = '0;
    for (int k = 0; k < HALVES_PER_CYCLE; k++) begin
      mask[k] = (k >= half) && (k < half + int'(row_length(cmd)));
    end
    return mask;
  endfunction

  function automatic logic refresh_target(row_cmd_e cmd);
    return (cmd == ROW_ACT) || is_refresh(cmd);
  endfunction

  // Halves the second PC may take once the first holds "first_half"
  function automatic half_mask_t companion_mask(row_cmd_e first_cmd, int first_half,
                                                row_cmd_e second_cmd);
    half_mask_t mask;
    half_mask_t taken;
    taken = occupancy(first_cmd, first_half);
    for (int k = 0; k < HALVES_PER_CYCLE; k++) begin
      mask[k] = !(|(taken & occupancy(second_cmd, k)));
      // tRREFD spans several cycles, so a per-bank refresh never shares a
      // cycle with a later ACT or refresh of the other PC
      if (k > first_half && is_per_bank_refresh(first_cmd) && refresh_target(second_cmd)) begin
        mask[k] = 1'b0;
      end
      if (k < first_half && is_per_bank_refresh(second_cmd) && refresh_target(first_cmd)) begin
        mask[k] = 1'b0;
      end
    end
    return mask;
  endfunction

  function automatic half_t first_half(half_mask_t mask);
    for (int k = 0; k < HALVES_PER_CYCLE; k++) begin
      if (mask[k]) return half_t'(k);
    end
    return '0;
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
  logic  [1:0][1:0] case_grant;
  half_t [1:0][1:0] case_half;

  always_comb begin
    case_grant = '0;
    case_half  = '0;
    for (int lead = 0; lead < 2; lead++) begin
      for (int lead_src = 0; lead_src < ROW_SOURCES; lead_src++) begin
        if (pack_place_select[lead][lead_src]) begin
          case_grant[lead][lead] = source_any[lead][lead_src];
          case_half[lead][lead]  = source_half[lead][lead_src];
        end
      end
      for (int follow_src = 0; follow_src < ROW_SOURCES; follow_src++) begin
        if (pack_place_select[1-lead][follow_src]) begin
          case_grant[lead][1-lead] = source_any[1-lead][follow_src];
          case_half[lead][1-lead]  = source_half[1-lead][follow_src];
          for (int lead_src = 0; lead_src < ROW_SOURCES; lead_src++) begin
            for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
              if (pack_place_select[lead][lead_src] && source_first[lead][lead_src][half]) begin
                case_grant[lead][1-lead] = pair_any[lead][lead_src][follow_src][half];
                case_half[lead][1-lead]  = pair_half[lead][lead_src][follow_src][half];
              end
            end
          end
        end
      end
    end
  end

  assign place_pack_grant = case_grant[pack_place_priority];
  assign place_pack_half  = case_half[pack_place_priority];

endmodule
