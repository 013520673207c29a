# CLOCK
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
# Hold gets less uncertainty than setup, because a hold check compares one edge with itself and sees
# no jitter, and the layout times the clock tree as built. 50 ps of hold uncertainty asked for a hold
# buffer on most register-to-register paths at the fast corner and ran hold repair out of buffers.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# SOC CLOCK
# The SoC balances its clock tree against the tree of this block, so the registers on the far side of
# every port see the clock edge about as late as the registers inside. The port delays therefore count
# from a virtual clock with a source latency of soc_clock_arrival, which the router keeps after it builds
# the tree. Until then the real clock carries the same value as ideal network latency, which the built
# tree replaces. Every unit and the whole block use the one value. It lies between the trees of the
# register file (279 to 296 ps) and the post-processor (417 to 496 ps) at the slow corner, so that the
# small units keep their output hold margin.
set soc_clock_arrival 300
create_clock -name soc_clk -period $clock_period
set_clock_latency -source $soc_clock_arrival [get_clocks soc_clk]
set_clock_latency $soc_clock_arrival [get_clocks clk]
set_clock_uncertainty -setup 50 [get_clocks soc_clk]
set_clock_uncertainty -hold 20 [get_clocks soc_clk]

# PORT DELAYS
# Both AXI ports face an interconnect register stage, so each side gets 40% of the cycle at most and
# at least 5% for hold. irq and fault get the same budget, because the interrupt and safety
# controllers register them, and so does every port of a unit synthesized alone.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock soc_clk -max [expr {0.40 * $clock_period}] $data_inputs
set_input_delay -clock soc_clk -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock soc_clk -max [expr {0.40 * $clock_period}] [all_outputs]
set_output_delay -clock soc_clk -min [expr {0.05 * $clock_period}] [all_outputs]

# RESET
# rst_n is a synchronous reset that the SoC drives from the last flop of its own reset synchronizer,
# which may sit far from the block. It gets the 40% of an AXI input, and inside the block it reaches
# only the register file, the DMA engine and the reset stage of each other unit. Those stages drive
# the large reset nets from flops, so their paths get a whole cycle. No false path or multicycle path
# is set on any reset, so every reset term is timed.
set_input_delay -clock soc_clk -max [expr {0.40 * $clock_period}] [get_ports rst_n]
set_input_delay -clock soc_clk -min [expr {0.05 * $clock_period}] [get_ports rst_n]

# LOADS
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
