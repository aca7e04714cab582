# apv_detect_thresh block constraints

set period 2083
create_clock -name clk -period $period [get_ports i_clk]
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# Count the port delays from the clock at a flop of this block
# The top-level clock tree balances the clock pin of every block against the insertion delay inside it,
# so a flop of the sending block and a flop of this block see the edge at about the same time. Every
# port delay below is therefore given against the clock at one flop of this block (-reference_pin),
# which charges this block's own clock tree to neither side of a port.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Budget the ports
# The inputs come straight from the window line, context and fresh flag registers of apv_detect, and
# every output is a flop of the last stage, so the ports get the budget of a unit port. At the slow
# corner the sending side gets 400 ps for clock-to-output, port buffer and clock skew, and the route
# inside apv_detect gets 300 ps. An input therefore arrives 700 ps into the cycle, and an output must
# leave the block 400 ps after the edge, which leaves 1,383 ps to the frame counter and the entry queue.
set_input_delay -max 700 -clock clk -reference_pin $reference $inputs
set_output_delay -max [expr {$period - 400}] -clock clk -reference_pin $reference [all_outputs]

# At the fast corner the earliest input is the sending flop's clock-to-output, about 40 ps, with no
# route. An output must hold 20 ps past the edge, the hold time of the receiving flop at the fast corner.
set_input_delay -min 40 -clock clk -reference_pin $reference $inputs
set_output_delay -min -20 -clock clk -reference_pin $reference [all_outputs]

# Budget the reset
# The reset comes from a chip pin, where the top leaves a fifth of the period (417 ps) to the logic
# outside. The top-level route between the pin and the block gets 300 ps, so it arrives at 717 ps.
set_input_delay -max 717 -clock clk -reference_pin $reference [get_ports i_rst_n]

# Drive and load the ports like the platform's ABC_DRIVER_CELL and ABC_LOAD_IN_FF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
