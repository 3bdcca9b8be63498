chw_csr_pkg.sv
chw_csr_errlog.sv
chw_csr_map_check.sv
chw_csr_port.sv
chw_csr_train.sv
chw_csr_pwr.sv
chw_csr.sv
