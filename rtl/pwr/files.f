chw_pwr.sv
