-F ../../../rtl/pkg/files.f
-F ../../../rtl/pwr/files.f
../../../rtl/sva/chw_pwr_checker.sv
tb_pwr.sv
