../../../rtl/pkg/chw_pkg.sv
../../../rtl/lib/chw_age_matrix.sv
-F ../../../rtl/txq/files.f
../../../rtl/sva/chw_txq_checker.sv
../../../rtl/sva/chw_age_matrix_checker.sv
../../../rtl/sva/chw_txq_free_checker.sv
../../../rtl/sva/chw_txq_order_checker.sv
chw_txq_tb.sv
