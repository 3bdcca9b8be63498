chw_cmd_pkg.sv
chw_cmd_timer_table.sv
chw_bank_timer.sv
chw_row_place.sv
chw_grant_arb.sv
chw_col_place.sv
chw_chan_timer.sv
chw_cmd_encode.sv
chw_slot_pack.sv
