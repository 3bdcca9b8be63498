-F ../../../rtl/pkg/files.f
-F ../../../rtl/cmd/files.f
../../../rtl/sva/chw_bank_timer_checker.sv
../../../rtl/sva/chw_slot_pack_checker.sv
../../../rtl/sva/chw_chan_timer_checker.sv
+incdir+.
cmd_bus_monitor.sv
tb_slot_pack.sv
