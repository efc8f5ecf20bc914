# Slushy-QM timing constraints

# Core clock, 384 MHz
set clk_name core_clock
set clk_port_name i_clk
set clk_period 2604

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set clock_port [get_ports $clk_port_name]
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

# Port delays
# The environment registers every port. An input settles between 50 ps and
# 40 % of the period after the clock edge. An output must be valid 40 % of
# the period before the next edge and held 50 ps after the edge.
set io_max [expr {0.4 * $clk_period}]
set io_hold 50

set_input_delay -max $io_max -clock $clk_name $input_ports
set_input_delay -min $io_hold -clock $clk_name $input_ports
set_output_delay -max $io_max -clock $clk_name $output_ports
set_output_delay -min [expr {-$io_hold}] -clock $clk_name $output_ports

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4 $output_ports
