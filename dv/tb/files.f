-F ../../rtl/chw_hbmc.f
-F ../../rtl/sva/files.f
-F ../models/files.f
+incdir+.
chw_axi_if.sv
chw_apb_if.sv
tb_hbmc_pkg.sv
tb_channel_proxy.sv
tb_hbmc.sv
../formal/refresh/chw_refresh_props.sv
../formal/refresh/chw_refresh_props_bind.sv
../formal/slot_pack/chw_slot_pack_props.sv
../formal/slot_pack/chw_slot_pack_props_bind.sv
