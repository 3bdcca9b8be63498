// Refresh obligations bound into the channel refresh unit for simulation
bind chw_refresh chw_refresh_props #(
    .SID_BITS      (SID_BITS),
    .PROGRESS_BOUND(256)
) u_refresh_props_pc0 (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_refresh    (cfg_refresh),
    .cfg_refi       (cfg_timing.refi),
    .cfg_arfm_level (cfg_arfm_level),
    .refresh_enable (recfg_refresh_enable),
    .row_grant      (pack_pc_grants[0].row),
    .refresh_cand   (refresh_pack_cand[0]),
    .refresh_urgent (refresh_pack_urgent[0]),
    .act_block      (refresh_txq_act_block[0][(16<<SID_BITS)-1:0]),
    .sid_round_mask (g_pc[0].u_pc.sid_round_mask),
    .sid_urgent     (g_pc[0].u_pc.sid_urgent),
    .sid_window_full(g_pc[0].u_pc.sid_window_full),
    .raa            (g_pc[0].u_pc.u_raa.raa_q)
);

bind chw_refresh chw_refresh_props #(
    .SID_BITS      (SID_BITS),
    .PROGRESS_BOUND(256)
) u_refresh_props_pc1 (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_refresh    (cfg_refresh),
    .cfg_refi       (cfg_timing.refi),
    .cfg_arfm_level (cfg_arfm_level),
    .refresh_enable (recfg_refresh_enable),
    .row_grant      (pack_pc_grants[1].row),
    .refresh_cand   (refresh_pack_cand[1]),
    .refresh_urgent (refresh_pack_urgent[1]),
    .act_block      (refresh_txq_act_block[1][(16<<SID_BITS)-1:0]),
    .sid_round_mask (g_pc[1].u_pc.sid_round_mask),
    .sid_urgent     (g_pc[1].u_pc.sid_urgent),
    .sid_window_full(g_pc[1].u_pc.sid_window_full),
    .raa            (g_pc[1].u_pc.u_raa.raa_q)
);
