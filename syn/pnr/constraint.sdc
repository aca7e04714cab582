# apv_top constraints

set period 2083
create_clock -name clk -period $period [get_ports i_clk]
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# The paths between units are timed here through the abstracts of the blocks. Each abstract carries
# its block's clock insertion delay (min and max clock tree path), which clock tree synthesis of the
# top balances, and its own port timing, so the unit port budgets and the clock balance that every
# block SDC assumes are checked here and need no constraint of their own.

# Budget the chip ports
# The logic outside the block gets a fifth of the period (417 ps) on either side of every port, as in
# synthesis. At the fast corner the earliest input is an outside flop's clock-to-output, about 40 ps,
# and an output must hold 20 ps past the edge, the hold time of an outside flop at the fast corner.
set_input_delay -max 417 -clock clk $inputs
set_output_delay -max 417 -clock clk [all_outputs]
set_input_delay -min 40 -clock clk $inputs
set_output_delay -min -20 -clock clk [all_outputs]

# Drive and load the ports like the platform's ABC_DRIVER_CELL and ABC_LOAD_IN_FF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
