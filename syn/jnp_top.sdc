# CLOCK
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
# Hold gets less uncertainty than setup, because a hold check compares one edge with itself and sees
# no jitter, and the layout times the clock tree as built. 50 ps of hold uncertainty asked for a hold
# buffer on most register-to-register paths at the fast corner and ran hold repair out of buffers.
set setup_uncertainty 50
set hold_uncertainty 20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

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
set_clock_uncertainty -setup $setup_uncertainty [get_clocks soc_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks soc_clk]

# PORT DELAYS
# Both AXI ports face an interconnect register stage, so each side gets 40% of the cycle at most and
# at least 5% for hold. irq and fault get the same budget, because the interrupt and safety
# controllers register them. Every port starts from these values, and the ports between units take
# their delays from the interface budgets below.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock soc_clk -max [expr {0.40 * $clock_period}] $data_inputs
set_input_delay -clock soc_clk -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock soc_clk -max [expr {0.40 * $clock_period}] [all_outputs]
set_output_delay -clock soc_clk -min [expr {0.05 * $clock_period}] [all_outputs]

# INTERFACE BUDGETS
# A unit synthesized alone names an interface port port.signal, and the whole block has no such port.
# Each group of signals gets the time by which its source unit must drive it. The wire between two
# units takes wire_allowance, and the sink unit has the rest of the cycle less the setup uncertainty.
set wire_allowance 100
set cycle_budget [expr {$clock_period - $setup_uncertainty}]

# HOLD BETWEEN UNITS
# A signal between two units may change from hold_offset after the SoC clock arrival on. The sink unit
# takes hold_offset as the input's minimum delay and the source unit its negative as the output's
# minimum delay, so the two add up to zero with no minimum delay on the wire. The source's check also
# keeps the 20 ps of hold uncertainty. At -125 ps every source output holds to where the earlier 5%
# minimum put it, 195 ps after the clock source edge, and every sink input must take a change from
# 175 ps on. The AXI ports, irq, fault and rst_n keep the 5% of the SoC.
set hold_offset -125

proc set_port_budget {source_budget patterns {hold ""}} {
  global cycle_budget wire_allowance hold_offset
  if {$hold eq ""} {
    set hold $hold_offset
  }
  set inputs {}
  set outputs {}
  foreach port [get_ports -quiet $patterns] {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock soc_clk -max [expr {$source_budget + $wire_allowance}] $inputs
    set_input_delay -clock soc_clk -min $hold $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock soc_clk -max [expr {$cycle_budget - $source_budget}] $outputs
    set_output_delay -clock soc_clk -min [expr {-$hold}] $outputs
  }
}

# Registered at the source
set_port_budget 500 {*.*}

# Scratchpad outputs from flops
# The clock tree of the scratchpad reaches its registers among the macros up to 626 ps after the source,
# 326 ps past the arrival of the SoC clock, so its registered outputs get 1000 ps.
set_port_budget 1000 {spad_*.rsp_* dma_wr*.rsp_* dma_rd*.rsp_* fetch_*.rsp_* vpu_*.rsp_*}
set_port_budget 1000 {csr.spad_init_done stats.spad_ce err_spad.*}
if {[llength [get_ports -quiet fetch_row.req_valid]] > 0} {
  set_port_budget 1000 {err.*}
}

# Layer control from command processor flops
# Several units form readies from the flush in the same cycle (below), so the flush must leave the
# command processor early.
set_port_budget 200 {ctl.cfg ctl.start ctl.flush dma.flush}

# Idle and done, reduced over the PEs or queue counts
set_port_budget 900 {ctl.*idle ctl.done}

# Scratchpad requests, from FIFO heads and held requests
# The post-processor's write valids wait for its own reads of the same cycle.
# The scratchpad's clock tree reaches its registers 298 to 387 ps after the source at BC and up to
# 626 ps at WC, so its request inputs hold from 50 ps after the SoC clock arrival, and the clients
# delay their request outputs to that point. Its hold buffers at the request inputs also lie on the
# long paths through the bank arbiters, which missed setup at WC by 73.5 ps with an offset of 25 ps.
set spad_request_hold 50
set_port_budget 600 {spad_*.req_* dma_wr*.req_* dma_rd*.req_* fetch_*.req_* vpu_*.req_*} \
  $spad_request_hold
set_port_budget 750 {
  spad_*.req_valid dma_wr*.req_valid dma_rd*.req_valid fetch_*.req_valid vpu_*.req_valid
} $spad_request_hold

# The sequencer's row and word fetches (fetch_* at the scratchpad) hold from 25 ps, because at 50 ps
# its request addresses missed hold at BC by up to 13.4 ps, their hold buffers held back by setup at WC.
set fetch_request_hold 25
set_port_budget 600 {spad_row.req_* spad_word.req_* fetch_*.req_*} $fetch_request_hold
set_port_budget 750 {spad_row.req_valid spad_word.req_valid fetch_*.req_valid} $fetch_request_hold

# Scratchpad readies
# Each is a bank grant formed from every request of the cycle, so the scratchpad keeps 800 ps from a
# valid and 950 ps from an address, and the clients have 700 ps to pop a FIFO or move a pointer.
set_port_budget 1650 {
  spad_*.req_ready dma_wr*.req_ready dma_rd*.req_ready fetch_*.req_ready vpu_*.req_ready
}

# Fetched words, widened through a mux at the sequencer
set_port_budget 900 {row_out.data row_out.prec row_out.meta}
set_port_budget 900 {word_out.data word_out.prec word_out.meta}
set_port_budget 900 {in.data in.prec in.meta}

# Slice readies, decoded from the word's meta by the distribution network
set_port_budget 1450 {row_in.ready word_in.ready row_mon.ready word_mon.ready}

# Word readies, the slice ready passed through a recoder
set_port_budget 1850 {row_out.ready word_out.ready}

# Readies formed from the flush or the reset
# A unit synthesized alone takes rst_n at 40% of the period, so these readies get 300 ps or more
# after it.
set_port_budget 1350 {in.ready out.ready bias.req_ready tile.ready}
set_port_budget 1300 {dma.xfer_ready dma.desc_ready}

# Drained beats and their ready
# The PE array's output queue lies among its column registers, 400 to 500 um from its pins, so the
# beats get 1,100 ps. The accumulator unit forms the ready from its own reset stage flop (RESET below),
# the flush and a queue count, so it leaves by 900 ps, which gives the array's queue time to pop.
set_port_budget 1100 {drain.valid drain.beat*}
set_port_budget 900 {drain.ready}

# Tile emission, from the tile ready of the same cycle
set_port_budget 1800 {choice.ready choice.super_tile_end}

# Ring rows, gated by ring_ok
set_port_budget 950 {ring.row_valid}

# Queue pops, from a flop of each PE across the PE array
set ring_pop_budget 1000
set_port_budget $ring_pop_budget {ring.q_pop}

# Magnitude index, counted out of a register
set_port_budget 900 {mag.index}

# PE PORTS
# jnp_pe is laid out as a block of the PE array, so its flat ports face the array's own flops. The
# array registers the rows, row_valid and the decoded queue lanes at its input and drives every PE from
# those flops. The drain values of the taken PE go through an AND-OR per column into a column register,
# and ring_room, idle and the drain requests go back to the flops of ring_ok, the idle flag and the
# grant. pe_fanout is the wire from an array flop to the farthest PE or back, about 1.1 mm at most from
# a flop in the middle of the array. A repeated M7 wire takes about 0.45 ps/um at WC. The decision and
# the drop flags come from registers of the array too, and the flush from the array's port through the
# same fan-out. The array's own layout times these paths through the PE's timing model.
if {[llength [get_ports -quiet ring_room]] > 0} {
  set pe_fanout 550
  set array_clock_to_q 50

  proc set_pe_input {due patterns} {
    set ports [get_ports $patterns]
    set_input_delay -clock soc_clk -max $due $ports
    set_input_delay -clock soc_clk -min $::hold_offset $ports
  }

  proc set_pe_output {due patterns} {
    set ports [get_ports $patterns]
    set_output_delay -clock soc_clk -max [expr {$::cycle_budget - $due}] $ports
    set_output_delay -clock soc_clk -min [expr {-$::hold_offset}] $ports
  }

  # From the input registers, the take and the decision registers of the array
  set_pe_input [expr {$array_clock_to_q + $pe_fanout}] {row* row_valid* q_valid q_word* q_nonzero* q_row_* q_fault}
  set_pe_input [expr {$array_clock_to_q + $pe_fanout}] {drain_take decision drop}

  # From the array's port
  set_pe_input [expr {200 + $wire_allowance + $pe_fanout}] {flush}

  # Ring room into ring_ok through a 64-input AND, and idle into its column's register
  set_pe_output [expr {$cycle_budget - $pe_fanout - 100}] {ring_room idle}

  # Queue pop, straight to the network's port
  set_pe_output [expr {$ring_pop_budget - $pe_fanout}] {q_pop}

  # Drain requests, into the request registers of the pick
  set_pe_output [expr {$cycle_budget - $pe_fanout - 100}] {drain_req drain_upper drain_last drain_top}

  # Drain values, through the AND-OR of a column into its register
  set_pe_output [expr {$cycle_budget - $pe_fanout - 150}] {drain_values* drain_lane_res* drain_wrap_res* drain_res_fault}
}

# The handshake ports of a recoder have the names of the accumulator output and the post-processor
# input, so a recoder is known by its in.prec port.
if {[llength [get_ports -quiet in.prec]] > 0} {
  set_port_budget 1850 {in.ready}
  set_port_budget 1450 {out.ready}
}

# RESET
# rst_n is a synchronous reset that the SoC drives from the last flop of its own reset synchronizer,
# which may sit far from the block. It gets the 40% of an AXI input, and inside the block it reaches
# only the register file, the DMA engine and the reset stage of each other unit. Those stages drive
# the large reset nets from flops, so their paths get a whole cycle. No false path or multicycle path
# is set on any reset, so every reset term is timed.
set_input_delay -clock soc_clk -max [expr {0.40 * $clock_period}] [get_ports rst_n]
set_input_delay -clock soc_clk -min [expr {0.05 * $clock_period}] [get_ports rst_n]

# The PE array takes rst_n from its own reset stage flop, and each PE takes it from there across the array.
if {[llength [get_ports -quiet ring.ring_ok]] > 0} {
  set_input_delay -clock soc_clk -max [expr {500 + $wire_allowance}] [get_ports rst_n]
}
if {[llength [get_ports -quiet ring_room]] > 0} {
  set_input_delay -clock soc_clk -max [expr {500 + $wire_allowance + $pe_fanout}] [get_ports rst_n]
}

# So does the accumulator unit, the one unit with drain.ready as an output.
set drain_ready [get_ports -quiet drain.ready]
if {[llength $drain_ready] > 0 && [get_property $drain_ready direction] eq "output"} {
  set_input_delay -clock soc_clk -max [expr {500 + $wire_allowance}] [get_ports rst_n]
}

# LOADS
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
