// Row half-slot placement of the two pseudo channels of a channel
//
// The PC with priority takes the earliest half its candidate may use. The
// other PC then takes its earliest half that neither overlaps the first
// command nor breaks tRREFD against it. Only PRE is ever legal on a falling
// edge, and Table 32 of the HBM3 operations chapter allows any PRE of the other
// PC beside every rising-edge command we place here, so the pairing rules reduce
// to these two checks. Both priority cases are placed in parallel and the
// priority of this cycle selects one.
module chw_row_place
  import chw_pkg::*;
  import chw_cmd_pkg::*;
(
    input  row_cmd_e   [1:0] pack_place_cmd,
    input  half_mask_t [1:0] pack_place_legal,
    input  logic             pack_place_priority,
    output logic       [1:0] place_pack_grant,
    output half_t      [1:0] place_pack_half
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

  // The follower's half is found for every half the leader could take, and
  // the leader's first legal half selects one, so the two searches run side
  // by side instead of one after the other.
  logic  [1:0][1:0] case_grant;
  half_t [1:0][1:0] case_half;

  always_comb begin
    for (int lead = 0; lead < 2; lead++) begin
      int follow;
      half_mask_t lead_first;
      logic [HALVES_PER_CYCLE-1:0] follow_any;
      half_t [HALVES_PER_CYCLE-1:0] follow_half;
      follow = 1 - lead;
      lead_first = '0;
      for (int half = HALVES_PER_CYCLE - 1; half >= 0; half--) begin
        if (pack_place_legal[lead][half]) lead_first = half_mask_t'(1) << half;
      end
      for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
        half_mask_t follow_legal;
        follow_legal = pack_place_legal[follow] &
            companion_mask(pack_place_cmd[lead], half, pack_place_cmd[follow]);
        follow_any[half] = |follow_legal;
        follow_half[half] = first_half(follow_legal);
      end

      case_grant[lead][lead] = |pack_place_legal[lead];
      case_half[lead][lead] = first_half(pack_place_legal[lead]);
      case_grant[lead][follow] = |pack_place_legal[follow];
      case_half[lead][follow] = first_half(pack_place_legal[follow]);
      for (int half = 0; half < HALVES_PER_CYCLE; half++) begin
        if (lead_first[half]) begin
          case_grant[lead][follow] = follow_any[half];
          case_half[lead][follow]  = follow_half[half];
        end
      end
    end
  end

  assign place_pack_grant = case_grant[pack_place_priority];
  assign place_pack_half  = case_half[pack_place_priority];

endmodule
