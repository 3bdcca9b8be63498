chw_train_pkg.sv
chw_train_compare.sv
chw_train_window.sv
chw_train_sweep.sv
chw_train_wdqs.sv
chw_train.sv
