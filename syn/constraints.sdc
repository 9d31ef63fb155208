# =============================================================================
# constraints.sdc : clocks and port delays of rfl_rdc
# =============================================================================

# Clocks, picoseconds
set clk_period   2500
set pclk_period  5000

create_clock -name clk  -period $clk_period  [get_ports clk_i]
create_clock -name pclk -period $pclk_period [get_ports pclk_i]

# Every path between the two clocks passes a synchronizer, a Gray-coded FIFO
# pointer, a toggle handshake or configuration bits held stable by the lock,
# so the clocks are timed as asynchronous groups.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

# Channel ports
set clk_inputs [list rd_gate_i]
foreach port [get_ports adc_i*]      { lappend clk_inputs $port }
foreach port [get_ports axis_rsp_i*] { lappend clk_inputs $port }

set_input_delay  -clock clk -max [expr {0.30 * $clk_period}] $clk_inputs
set_input_delay  -clock clk -min [expr {0.05 * $clk_period}] $clk_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports axis_req_o*]
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] [get_ports axis_req_o*]

# APB ports
set_input_delay  -clock pclk -max [expr {0.30 * $pclk_period}] [get_ports apb_req_i*]
set_input_delay  -clock pclk -min [expr {0.05 * $pclk_period}] [get_ports apb_req_i*]
set_output_delay -clock pclk -max [expr {0.30 * $pclk_period}] [get_ports {apb_rsp_o* irq_o}]
set_output_delay -clock pclk -min [expr {0.05 * $pclk_period}] [get_ports {apb_rsp_o* irq_o}]

# Resets are asserted asynchronously and released through synchronizers
set_false_path -from [get_ports {rst_ni presetn_ni}]
