-F ../../../rtl/pkg/files.f
-F ../../../rtl/lib/files.f
-F ../../../rtl/refresh/files.f
../../../rtl/sva/chw_fifo_checker.sv
../../../rtl/sva/chw_refresh_checker.sv
../../../rtl/sva/chw_refresh_raa_checker.sv
../../../rtl/sva/chw_refresh_mode_checker.sv
tb_refresh.sv
tb_refresh_small.sv
