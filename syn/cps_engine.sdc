# Timing constraints of cps_engine, and of each unit when it is synthesized alone
# Times are in ps and loads in fF, the units of the ASAP7 libraries.

set clock_period 3000

# Clock
# The setup uncertainty, 5% of the cycle, covers source jitter and what layout adds to the
# estimate of synthesis. The hold uncertainty covers the skew that the clock tree leaves.
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 150 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

proc delay_inputs {ports max min} {
  if {[llength $ports] > 0} {
    set_input_delay -clock clk -max $max $ports
    set_input_delay -clock clk -min $min $ports
  }
}

proc delay_outputs {ports max min} {
  if {[llength $ports] > 0} {
    set_output_delay -clock clk -max $max $ports
    set_output_delay -clock clk -min $min $ports
  }
}

# Port groups
# Unit ports that lead to the engine's pins carry the same names with an _i or _o suffix,
# so these patterns also find them in a unit synthesized alone.
set clock_ports [get_ports clk]
set reset_ports [get_ports rst_n]
set host_ports [get_ports -quiet {s_axil_* m_axi_aw* m_axi_w* m_axi_b* m_axi_ar* m_axi_r*}]
set link_ports [get_ports -quiet {m_axis_tx_* s_axis_rx_*}]
set config_ports [get_ports -quiet {dbc_cfg_* dbc_pkey_table_* dbc_gid_table_*}]
set host_inputs [delete_from_list $host_ports [all_outputs]]
set host_outputs [delete_from_list $host_ports [all_inputs]]
set link_inputs [delete_from_list $link_ports [all_outputs]]
set link_outputs [delete_from_list $link_ports [all_inputs]]
set config_inputs [delete_from_list $config_ports [all_outputs]]
set config_outputs [delete_from_list $config_ports [all_inputs]]
set border_inputs [all_inputs]
foreach group [list $clock_ports $reset_ports $host_inputs $link_inputs $config_inputs] {
  set border_inputs [delete_from_list $border_inputs $group]
}
set border_outputs [all_outputs]
foreach group [list $host_outputs $link_outputs $config_outputs] {
  set border_outputs [delete_from_list $border_outputs $group]
}

# Host ports
# The host interconnect meets both AXI ports with a register slice that may sit across the
# die, so its clock-to-output and the route take up to 900 ps each way. At the fast corner
# the same register can sit at our pins with no route between. Inputs then change 20 ps
# after the edge (its clock-to-output), and outputs must hold for its 10 ps hold time,
# which is a minimum output delay of -10 ps.
delay_inputs $host_inputs 900 20
delay_outputs $host_outputs 900 -10

# Link ports
# The link layer registers both streams at its edge. Its place beside the engine is not
# known yet, so it gets the budget of the host ports.
delay_inputs $link_inputs 900 20
delay_outputs $link_outputs 900 -10

# Unit borders
# A unit synthesized alone sees 1200 ps, 40% of the cycle, spent on the far side of each
# border port. Most unit outputs leave a register and most inputs reach one through little
# logic, so this is loose for them, and it still leaves 600 ps for a ready that answers a
# valid across the unit. The whole engine times the real paths between units. Minimum
# delays are those of a register next to the pin, as above.
delay_inputs $border_inputs 1200 20
delay_outputs $border_outputs 1200 -10

# Configuration
# The command unit drives its configuration (dbc_cfg and the P_Key and GID tables) straight
# from registers that software writes. It must deliver them within 350 ps of the clock
# edge (an output delay of 2500 ps, less the uncertainty), which the clock-to-output of a
# register and its route meet, and readers take them as 400 ps late.
delay_inputs $config_inputs 400 20
delay_outputs $config_outputs 2500 -10

# Reset
# At the top, rst_n asserts asynchronously and meets only the reset synchronizer, so the
# paths from it into the synchronizer's two registers are false. Everything after the
# synchronizer is timed. In a unit synthesized alone rst_n is already the synchronized
# reset, which leaves a register of the synchronizer, so it is timed for recovery and removal
# with the delays of the host ports.
delay_inputs $reset_ports 900 20
set reset_synchronizer [get_cells -quiet -hierarchical {u_rst_sync/* u_rst_sync.*}]
if {[llength $reset_synchronizer] > 0} {
  set_false_path -from $reset_ports -to $reset_synchronizer
}

# Drive and load
# Inputs are driven by a two-times buffer, and every output sees the pin of a register
# slice and a short route.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load 4 [all_outputs]
