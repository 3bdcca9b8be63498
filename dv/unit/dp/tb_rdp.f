../../../rtl/pkg/chw_pkg.sv
../../../rtl/lib/chw_ram_1r1w.sv
-F ../../../rtl/lib/files_rs.f
-F ../../../rtl/dp/files.f
../../../rtl/sva/chw_ram_1r1w_checker.sv
../../../rtl/sva/chw_dp_queue_checker.sv
../../../rtl/sva/chw_dp_ram_queue_checker.sv
../../../rtl/sva/chw_rdp_checker.sv
dp_tb_pkg.sv
tb_rdp.sv
