`verilator_config
// Lint waivers, one reason each

// Package constants are shared by every unit and no single unit uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// APB protection attributes are accepted and ignored by the register block
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfg/chw_csr.sv" -match "*'pprot'*"

// A port's registers take only the code loads of a training result, and the
// failure fields go to the error log
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfg/chw_csr_port.sv" -match "*'train_result'*"

// Training compares the pattern itself and needs no error flag of its reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_channel.sv" -match "*'rdp_train_error'*"

// The synchronizer's last stage is the design's asynchronous reset, which is
// its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/lib/chw_reset_sync.sv"
