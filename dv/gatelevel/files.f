-F ../models/files.f
-F ../models/files_macros.f
+incdir+../tb
../tb/chw_axi_if.sv
../tb/chw_apb_if.sv
../tb/tb_hbmc_pkg.sv
../tb/tb_channel_proxy.sv
../tb/tb_hbmc.sv
chw_hbmc.sv
tb_xstart.sv
