# Column issue window against the mutant whose occupancy loop also reads slot
# WINDOW_DEPTH. That index lies past the end of the slot vectors, so the read
# gives no valid slot and the loop adds nothing. The registers are the same on
# both sides, so each output cone is proved on its own.

[gold]
read_slang gold/rtl/pkg/chw_pkg.sv gold/rtl/lib/chw_age_matrix.sv gold/rtl/txq/chw_txq_pkg.sv gold/rtl/txq/chw_txq_window.sv --top chw_txq_window
prep -top chw_txq_window

[gate]
read_slang gate/rtl/pkg/chw_pkg.sv gate/rtl/lib/chw_age_matrix.sv gate/rtl/txq/chw_txq_pkg.sv gate/rtl/txq/chw_txq_window.sv --top chw_txq_window
prep -top chw_txq_window

[strategy sat]
use sat
depth 2
timeout 300
