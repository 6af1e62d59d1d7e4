# Register paths of a remainder netlist from syn/remainder.sh, at WC in OpenSTA

set work $::env(NB_WORK)
set unit $::env(NB_UNIT)

foreach lib $::env(NB_LIBS) {
  read_liberty $lib
}
read_verilog $work/${unit}_asap7.v
link_design $unit

# Clock of syn/constraint.sdc. No port gets a delay, so only paths that start
# and end at a flop or a macro pin of the remainder are timed.
create_clock -name core_clock -period 3000 [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
