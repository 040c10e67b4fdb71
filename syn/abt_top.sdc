# Times in ps, as in the ASAP7 Liberty files.
set clk_period 2500
# The highest APB clock of the interface specification, 250 MHz.
set pclk_period 4000
# Hold side of a neighbouring register, the same at either clock
set port_hold 125

# CLOCKS
# The same file constrains each unit on its own for layout. A unit without pclk_i gets a
# virtual APB clock, and the APB port lists below come out empty.
create_clock -name clk_i -period $clk_period [get_ports clk_i]
create_clock -name pclk_i -period $pclk_period [get_ports -quiet pclk_i]
set_clock_uncertainty 50 [all_clocks]

# PORT DELAYS
# The APB ports belong to pclk_i and every other port to clk_i. The maximum delays leave 30 %
# of the period to the neighbouring logic, and the minimum delays model its hold side.
set apb_inputs [get_ports -quiet {presetn_i paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*}]
set apb_outputs [get_ports -quiet {prdata_o* pready_o pslverr_o}]
set clk_inputs [delete_from_list [all_inputs] [concat [get_ports -quiet {clk_i pclk_i}] $apb_inputs]]
set clk_outputs [delete_from_list [all_outputs] $apb_outputs]

set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_i $clk_inputs
set_input_delay -min $port_hold -clock clk_i $clk_inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_i $clk_outputs
set_output_delay -min [expr {-$port_hold}] -clock clk_i $clk_outputs

if {[llength $apb_inputs] > 0} {
  set_input_delay -max [expr {0.3 * $pclk_period}] -clock pclk_i $apb_inputs
  set_input_delay -min $port_hold -clock pclk_i $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max [expr {0.3 * $pclk_period}] -clock pclk_i $apb_outputs
  set_output_delay -min [expr {-$port_hold}] -clock pclk_i $apb_outputs
}

# RESETS
# rst_ni of the whole block is asynchronous and reaches only the synchronizer u_rst_sync, so it
# is not timed. The synchronizer's output resets the clk_i domain, and its recovery and removal
# are timed like any clk_i path. In a unit laid out on its own, rst_ni is that output and keeps
# the clk_i port delays above.
if {[llength [get_cells -quiet u_rst_sync]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# presetn_i reaches only synchronizers in the register block, the reset synchronizer of the
# APB side and the acknowledge and flag synchronizers, whose second flops keep their reset
# value over the release. It is not timed either.
if {[llength [get_ports -quiet presetn_i]] > 0} {
  set_false_path -from [get_ports presetn_i]
}

# CLOCK CROSSINGS
# Only the register block crosses between the clocks, by a four-phase handshake with two-flop
# synchronizers. Each bound below is one period of the capturing clock, without the clock
# latencies, on every path between the two clocks in that direction.
#
# From pclk_i to clk_i: addr_q, write_q, wdata_q and strb_q leave with req_q, and the register
# file takes them only on the third clk_i edge after req_q has reached its synchronizer, so
# they have two clk_i periods. One is given to the path and the other is left for the skew of
# the two clock trees. The same bound holds req_q into its synchronizer.
set_max_delay -ignore_clock_latency -from [get_clocks pclk_i] -to [get_clocks clk_i] $clk_period

# From clk_i to pclk_i: resp_rdata_q and resp_err_q load with ack_q, and prdata_q and pslverr_q
# take them on the third pclk_i edge after ack_q has reached its synchronizer, so they have two
# pclk_i periods at the highest APB clock. One is given to the path, as above. The same bound
# holds ack_q and core_live_q into their synchronizers, and the clk_i reset into the APB side's
# reset synchronizer.
set_max_delay -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks pclk_i] $pclk_period

# The synchronizers and the handshake make the hold side safe at any phase of the two clocks.
set_false_path -hold -from [get_clocks pclk_i] -to [get_clocks clk_i]
set_false_path -hold -from [get_clocks clk_i] -to [get_clocks pclk_i]

# DESIGN RULES
# Synthesis leaves nets of high fan-out unbuffered unless a limit is set, and its timing reports
# then charge the whole load to one cell (a register driving the write enables of 35 register
# files came out 1.3 ns late). The limit makes it build the buffer trees that layout would.
set_max_fanout 16 [current_design]
