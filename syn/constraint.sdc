# Nessebar-LLC slice timing constraints (units: ps)

# No current_design here, because out-of-context unit runs read this file too.
# The flow reads the period from the clk_period line below.
set clk_name      core_clock
set clk_port_name clk
set clk_period    3000

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Setup keeps a margin for jitter and skew before the clock tree exists. Hold
# keeps a smaller one, because after CTS the skew is propagated.
set_clock_uncertainty -setup 60 [get_clocks $clk_name]
set_clock_uncertainty -hold  20 [get_clocks $clk_name]

# Far side of every port
# The block on the far side of a port sits on the same balanced clock tree,
# so its flops see the clock when ours do. Port delays are therefore counted
# from the clock at one of our own flops (-reference_pin), which follows the
# propagated tree after CTS. Against the clock at the port, every input would
# fail hold after CTS by the whole insertion delay of our tree, and every
# output would fail hold by the far side's (a unit's tree is far shorter than
# the slice's, so no single fixed latency fits both).
set reference_pin [lindex [all_registers -clock_pins] 0]

# Port delays
# The far side takes 30% of the cycle on each path. Its flop launches no
# earlier than 20 ps after its clock and needs data held 20 ps after it.
set io_max [expr {$clk_period * 0.3}]
set io_min 20

set data_inputs [all_inputs -no_clocks]
set reference [list -clock $clk_name -reference_pin $reference_pin]
set_input_delay  -max $io_max {*}$reference $data_inputs
set_input_delay  -min $io_min {*}$reference $data_inputs
set_output_delay -max $io_max {*}$reference [all_outputs]
set_output_delay -min [expr {-$io_min}] {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# In the slice, rst_n reaches only the asynchronous clear of nb_rst_sync,
# which asserts at once and releases two edges later, so the port has no
# timing path. The synchronized reset that every other flop uses is still
# timed for recovery and removal. In a unit run rst_n is that synchronized
# reset, so it keeps the port delays above and is timed like any input.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0 && $::env(DESIGN_NAME) eq "nb_llc_slice"} {
  set_false_path -from $reset_ports
}
