../../../rtl/pkg/chw_pkg.sv
../../../rtl/lib/chw_fifo.sv
../../../rtl/lib/chw_skid_buffer.sv
../../../rtl/lib/chw_ram_1r1w.sv
-F ../../../rtl/axi/files.f
../../../rtl/sva/chw_fifo_checker.sv
../../../rtl/sva/chw_skid_buffer_checker.sv
../../../rtl/sva/chw_ram_1r1w_checker.sv
../../../rtl/sva/chw_axi_port_checker.sv
../../../rtl/sva/chw_axi_rd_split_checker.sv
../../../rtl/sva/chw_axi_rd_checker.sv
../../../rtl/sva/chw_axi_wr_checker.sv
../../../rtl/sva/chw_axi_wbuf_checker.sv
../../../rtl/sva/chw_excl_monitor_checker.sv
../../../rtl/sva/chw_axi_id_chain_checker.sv
../../../rtl/sva/chw_axi_burst_split_checker.sv
../../../rtl/sva/chw_addr_map_checker.sv
tb_chw_axi_port.sv
tb_chw_axi_port_large.sv
tb_chw_axi_port_small.sv
