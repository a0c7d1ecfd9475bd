# CLOCK
# 575 MHz, in picoseconds as in the ASAP7 libraries.
create_clock -name clk -period 1739 [get_ports clk_i]

# The neighbours' flops run on the same clock behind a tree like this block's. Port
# delays are given against this virtual copy of clk, which layout aligns with the
# arrival of clk at the registers. Against the ideal edge every input bit would need
# the whole insertion delay of the tree in hold buffers.
create_clock -name clk_io -period 1739

# Setup margin for the jitter of the clock source, hold margin for skew that the
# clock tree leaves between neighbouring flops.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# PORT BUDGET
# Every neighbour of the block (packet processor, SerDes PCS, fabric xoff logic, APB
# bridge) launches from and captures into flops on clk_i. The maximum delays give it
# 30% of the period for its clock-to-Q or setup (about 90 ps and 20 ps at the slow
# corner), a buffered route between the blocks and the skew between them, and leave
# 1,219 ps inside. The minimum input delay is the fastest clock-to-Q of the platform's
# flops at the fast corner (about 34 ps) with no wire. The negative minimum output
# delay makes outputs hold 30 ps past the edge for the neighbour's hold time and skew.
set input_max 520
set input_min 30
set output_max 520
set output_min -30

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
