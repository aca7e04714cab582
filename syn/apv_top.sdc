# Arua-PTV clock and port constraints

set clock_period 2083
set io_fraction 0.2
set io_delay [expr {$clock_period * $io_fraction}]

create_clock -name clk -period $clock_period [get_ports i_clk]

# Leave a fifth of the period to the logic outside the block
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# Drive and load the ports like the platform's ABC_DRIVER_CELL and ABC_LOAD_IN_FF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The reset reaches every flop and has no buffer tree before placement, so it is not timed here
set_false_path -from [get_ports i_rst_n]
