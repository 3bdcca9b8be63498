`verilator_config
// Lint waivers, one reason each

// Package constants are shared by every unit and no single unit uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// APB protection attributes are accepted and ignored by the register block
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfg/chw_csr.sv" -match "*'pprot'*"

// Training is not built yet, so its grants, read results and the power state
// meant for it have no reader, and the power status waits for its registers
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_channel.sv" -match "*'pack_train_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_channel.sv" -match "*'rdp_train_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_channel.sv" -match "*'pwr_train_state'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_hbmc.sv" -match "*'pwr_csr_status'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_hbmc.sv" -match "*'csr_power'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_hbmc.sv" -match "*'csr_deskew'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chw_hbmc.sv" -match "*'recfg_train_*'*"

// The synchronizer's last stage is the design's asynchronous reset, which is
// its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/lib/chw_reset_sync.sv"
