# Row placement against the mutant whose leader loop also runs for index 2.
# There is no PC 2, so that pass writes only past the end of the case vectors
# and reads past the end of its inputs, and every output keeps the value of
# the two real passes. The unit holds no registers.

[gold]
read_slang gold/rtl/pkg/chw_pkg.sv gold/rtl/cmd/chw_cmd_pkg.sv gold/rtl/cmd/chw_row_place.sv --top chw_row_place
prep -top chw_row_place

[gate]
read_slang gate/rtl/pkg/chw_pkg.sv gate/rtl/cmd/chw_cmd_pkg.sv gate/rtl/cmd/chw_row_place.sv --top chw_row_place
prep -top chw_row_place

[strategy sat]
use sat
depth 1
timeout 300
