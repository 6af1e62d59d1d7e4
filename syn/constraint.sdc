# Nessebar-LLC slice timing constraints (units: ps)

current_design nb_llc_slice

set clk_period 3000
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks core_clock]

# Every port is registered on the far side by a block of the same clock. We
# give the far side 30% of the cycle on each path, and require data to stay
# stable 20 ps after the edge for hold.
set io_max [expr $clk_period * 0.3]
set io_min 20

set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock core_clock $data_inputs
set_input_delay  -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min [expr -$io_min] -clock core_clock [all_outputs]

# The asynchronous reset is released through nb_rst_sync, so only its
# synchronized copy is timed.
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
