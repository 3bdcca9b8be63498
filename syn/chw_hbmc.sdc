# Chippewa-HBMC constraints, in picoseconds as the ASAP7 libraries are
set clock_period 2083
set setup_uncertainty 60
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Port clock
#
# Port delays are taken against a virtual clock of the same period, because
# the neighbouring units hang on the same tree and their registers see the
# edge as late as ours do. Taking them against clk at the port would charge
# the insertion delay once more to every register output and would check
# every input's hold against a capture that is late by the whole tree. The
# layout gives clk_registers the insertion delay of the unit's own tree as
# source latency, from the earliest arrival at a register clock pin to the
# latest. A virtual clock has one latency for all corners, so during the
# layout steps it spans the fast corner's earliest arrival and the slow
# corner's latest, which reads the outputs worse than they are. Sign-off
# times each corner with that corner's own tree. Before the tree is built
# both clocks are ideal, so no latency on either is the same view.
create_clock -name clk_registers -period $clock_period
set port_clock [get_clocks clk_registers]

# Setup keeps the whole 60 ps. Hold takes 20 ps of its own, because the
# jitter part of the 60 ps does not apply between a launch and a capture on
# the same edge.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_registers}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_registers}]

# Port budgets
#
# The logic outside gets about 40% of a cycle on every data port. Unpacked
# array ports are flattened into one vector per port, so all_inputs and
# all_outputs list every bit of them and no name pattern is needed. The
# minimum delays keep hold checked at the fast corner.
set reset_port [get_ports rst_n]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_port]
set data_outputs [all_outputs]

set_input_delay -clock $port_clock -max 800 $data_inputs
set_input_delay -clock $port_clock -min 50 $data_inputs
set_output_delay -clock $port_clock -max 800 $data_outputs
set_output_delay -clock $port_clock -min 50 $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# Command path crossings
#
# The candidates and grants of the slot packer cross units within one cycle
# (specification, Combinational crossings), so these ports take that table's
# budgets instead of the common ones. Each name is matched on the slot
# packer's side of the crossing alone (candidates as inputs, grants and busy
# flags as outputs), so the sources' own ports keep the common budgets.
proc crossing_ports {ports pattern} {
  set found {}
  foreach port $ports {
    if {[string match $pattern [get_full_name $port]]} {
      lappend found $port
    }
  }
  return $found
}

# Candidates leave their sources from registers, which the driving cell
# stands for. The held queue row candidate and the maintenance row candidate
# pass one select of the channel glue on the way.
#
# Both groups take a minimum delay of 0. The common 50 ps stands for logic
# outside the unit, and the register-fed candidates pass none, so they can
# arrive right at the clock-to-Q. The table gives the glue's select only its
# 80 ps at the slow corner and no least delay, so its minimum is 0 as well.
set register_inputs {}
foreach pattern {txq_pack_col_cand* refresh_pack_cand* refresh_pack_urgent*
  recfg_pack_row_cand* recfg_pack_mrs_cand* train_pack_col_cand* pwr_pack_cand*
  pwr_pack_exit*} {
  set register_inputs [concat $register_inputs [crossing_ports $data_inputs $pattern]]
}
set glue_inputs {}
foreach pattern {txq_pack_row_cand* train_pack_row_cand*} {
  set glue_inputs [concat $glue_inputs [crossing_ports $data_inputs $pattern]]
}
if {[llength $register_inputs] > 0} {
  set_input_delay -clock $port_clock -max 0 $register_inputs
  set_input_delay -clock $port_clock -min 0 $register_inputs
  set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN $register_inputs
}
if {[llength $glue_inputs] > 0} {
  set_input_delay -clock $port_clock -max 80 $glue_inputs
  set_input_delay -clock $port_clock -min 0 $glue_inputs
  set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN $glue_inputs
}

# Grants must be valid at the port by 1300 ps after the clock edge, and the
# maintenance row grant by 1220 ps, because its split between training and
# power in the channel glue takes 80 ps of the same time. The output delay
# is what is left of the period after the clock uncertainty.
set grant_outputs {}
foreach pattern {pack_txq_col_grant* pack_txq_row_grant* pack_refresh_grant*
  pack_recfg_row_grant* pack_recfg_mrs_grant* pack_train_col_grant* pack_pwr_grant*} {
  set grant_outputs [concat $grant_outputs [crossing_ports $data_outputs $pattern]]
}
set split_outputs [crossing_ports $data_outputs pack_train_row_grant*]
set busy_outputs {}
foreach pattern {pack_chan_busy* pack_train_rfc_busy*} {
  set busy_outputs [concat $busy_outputs [crossing_ports $data_outputs $pattern]]
}
if {[llength $grant_outputs] > 0} {
  set_output_delay -clock $port_clock -max [expr {$clock_period - $setup_uncertainty - 1300}] $grant_outputs
}
if {[llength $split_outputs] > 0} {
  set_output_delay -clock $port_clock -max [expr {$clock_period - $setup_uncertainty - 1220}] $split_outputs
}

# The busy flags leave from registers and must be valid 200 ps after the
# edge at the receiving registers
if {[llength $busy_outputs] > 0} {
  set_output_delay -clock $port_clock -max [expr {$clock_period - $setup_uncertainty - 200}] $busy_outputs
}

# Reset
#
# At the top, rst_n only reaches the asynchronous clears of the reset
# synchronizer, whose release is retimed to clk, so the path from the pad is
# cut. The synchronizer output is an ordinary register and its recovery paths
# stay timed. In a unit run rst_n stands for that synchronized reset, whose
# tree is built by the router, so it is cut there as well and checked at the
# top after placement.
set_input_delay -clock $port_clock -max 800 $reset_port
set_input_delay -clock $port_clock -min 50 $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
set_false_path -from $reset_port
