# Times in ps, as in the ASAP7 Liberty files.
set clk_period 2500
# The APB clock is taken at 100 MHz, because the requirements give no figure.
set pclk_period 10000

# CLOCKS
# The same file constrains each unit on its own for layout. A unit without pclk_i gets a
# virtual APB clock, and the APB port lists below come out empty.
create_clock -name clk_i -period $clk_period [get_ports clk_i]
create_clock -name pclk_i -period $pclk_period [get_ports -quiet pclk_i]
set_clock_groups -asynchronous -group [get_clocks clk_i] -group [get_clocks pclk_i]
set_clock_uncertainty 50 [all_clocks]

# PORT DELAYS
# The APB ports belong to pclk_i and every other port to clk_i. The minimum delays model the
# hold side of the neighbouring logic.
set apb_inputs [get_ports -quiet {presetn_i paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*}]
set apb_outputs [get_ports -quiet {prdata_o* pready_o pslverr_o}]
set clk_inputs [delete_from_list [all_inputs] [concat [get_ports -quiet {clk_i pclk_i}] $apb_inputs]]
set clk_outputs [delete_from_list [all_outputs] $apb_outputs]

set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_i $clk_inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk_i $clk_inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_i $clk_outputs
set_output_delay -min [expr {-0.05 * $clk_period}] -clock clk_i $clk_outputs

if {[llength $apb_inputs] > 0} {
  set_input_delay -max [expr {0.3 * $pclk_period}] -clock pclk_i $apb_inputs
  set_input_delay -min [expr {0.05 * $pclk_period}] -clock pclk_i $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max [expr {0.3 * $pclk_period}] -clock pclk_i $apb_outputs
  set_output_delay -min [expr {-0.05 * $pclk_period}] -clock pclk_i $apb_outputs
}

# RESETS
# rst_ni of the whole block is asynchronous and reaches only the synchronizer u_rst_sync, so it
# is not timed. The synchronizer's output resets the clk_i domain, and its recovery and removal
# are timed like any clk_i path. In a unit laid out on its own, rst_ni is that output and keeps
# the clk_i port delays above.
if {[llength [get_cells -quiet u_rst_sync]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# DESIGN RULES
# Synthesis leaves nets of high fan-out unbuffered unless a limit is set, and its timing reports
# then charge the whole load to one cell (a register driving the write enables of 35 register
# files came out 1.3 ns late). The limit makes it build the buffer trees that layout would.
set_max_fanout 16 [current_design]
