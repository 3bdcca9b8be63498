-F ../../../rtl/pkg/files.f
-F ../../../rtl/cfg/files_csr.f
../../../rtl/sva/chw_csr_checker.sv
../../../rtl/sva/chw_csr_errlog_checker.sv
../../../rtl/sva/chw_csr_map_check_checker.sv
tb_csr.sv
tb_csr_large.sv
tb_csr_small.sv
