# Figurehead-FIB timing constraints, ASAP7 units (ps)
current_design fhd_top

set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets: the neighbouring blocks own 30 percent of the cycle at most and hold for 5 percent
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
