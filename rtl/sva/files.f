chw_fifo_checker.sv
chw_age_matrix_checker.sv
chw_skid_buffer_checker.sv
chw_ram_1r1w_checker.sv
chw_csr_checker.sv
chw_csr_errlog_checker.sv
chw_csr_map_check_checker.sv
chw_refresh_checker.sv
chw_refresh_raa_checker.sv
chw_refresh_mode_checker.sv
chw_recfg_checker.sv
chw_recfg_arfm_checker.sv
chw_axi_port_checker.sv
chw_axi_rd_split_checker.sv
chw_axi_rd_checker.sv
chw_axi_wr_checker.sv
chw_axi_wbuf_checker.sv
chw_axi_id_chain_checker.sv
chw_axi_burst_split_checker.sv
chw_addr_map_checker.sv
chw_excl_monitor_checker.sv
chw_bank_timer_checker.sv
chw_slot_pack_checker.sv
chw_chan_timer_checker.sv
chw_dp_queue_checker.sv
chw_dp_ram_queue_checker.sv
chw_wdp_checker.sv
chw_rdp_checker.sv
chw_txq_checker.sv
chw_txq_free_checker.sv
chw_txq_order_checker.sv
chw_pwr_checker.sv
chw_pwr_channel_checker.sv
chw_train_checker.sv
