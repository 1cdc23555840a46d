# 390.625 MHz, the 25GBASE-R PCS interface rate
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# the PCS models and the host logic launch and capture on the same clock
set_input_delay -max 1000 -clock clk $data_inputs
set_input_delay -min 100 -clock clk $data_inputs
set_output_delay -max 1000 -clock clk [all_outputs]
set_output_delay -min 100 -clock clk [all_outputs]

# Reset is synchronous and timed as data. The pin feeds one register, and each unit's reset comes from a
# register of its own behind it.
set_input_delay -max 1000 -clock clk [get_ports rst_n]
set_input_delay -min 100 -clock clk [get_ports rst_n]
