../../rtl/pkg/chw_pkg.sv
rs_check_pkg.sv
tb_cover_pkg.sv
hbm3_model_pkg.sv
hbm3_storage.sv
hbm3_refresh_ledger.sv
hbm3_timing_checker.sv
hbm3_data_bus.sv
hbm3_channel_model.sv
