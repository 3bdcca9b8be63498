chw_fifo.sv
chw_skid_buffer.sv
chw_reset_sync.sv
chw_ram_1r1w.sv
