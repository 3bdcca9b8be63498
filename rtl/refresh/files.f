chw_refresh_pkg.sv
chw_refresh_ledger.sv
chw_refresh_raa.sv
chw_refresh_pc.sv
chw_refresh_mode.sv
chw_refresh.sv
