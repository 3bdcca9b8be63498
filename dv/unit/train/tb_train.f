-F ../../models/files.f
../../../rtl/lib/chw_fifo.sv
../../../rtl/lib/chw_ram_1r1w.sv
-F ../../../rtl/lib/files_rs.f
-F ../../../rtl/cmd/files.f
-F ../../../rtl/dp/files.f
-F ../../../rtl/refresh/files.f
../../../rtl/cfg/chw_csr_pkg.sv
-F ../../../rtl/cfg/files_recfg.f
-F ../../../rtl/train/files.f
../../../rtl/sva/chw_fifo_checker.sv
../../../rtl/sva/chw_ram_1r1w_checker.sv
../../../rtl/sva/chw_dp_queue_checker.sv
../../../rtl/sva/chw_dp_ram_queue_checker.sv
../../../rtl/sva/chw_wdp_checker.sv
../../../rtl/sva/chw_rdp_checker.sv
../../../rtl/sva/chw_bank_timer_checker.sv
../../../rtl/sva/chw_chan_timer_checker.sv
../../../rtl/sva/chw_slot_pack_checker.sv
../../../rtl/sva/chw_refresh_checker.sv
../../../rtl/sva/chw_refresh_raa_checker.sv
../../../rtl/sva/chw_recfg_checker.sv
../../../rtl/sva/chw_recfg_arfm_checker.sv
../../../rtl/sva/chw_train_checker.sv
tb_train.sv
