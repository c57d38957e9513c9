# Osier-MBIST timing constraints, ASAP7 units (ps, fF)

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set resets [get_ports {bist_rst_ni mission_rst_ni*}]
set apb_in [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set mission_in [get_ports {m_req_i* m_we_i* m_addr_i* m_wdata_i*}]
set apb_out [get_ports {prdata_o* pready_o pslverr_o irq_o*}]
set mission_out [get_ports {m_ready_o* m_rdata_o* m_rvalid_o*}]

# Input budgets. The mission request reaches the RAM pins in its own cycle, so it
# leaves 60% of the period to the map compare, wdata XOR, select and macro setup.
# Resets come straight from a reset synchronizer flop, so they arrive early. Ready is
# gated by its reset input in the same cycle, which needs this margin to the output.
set_input_delay -clock clk -max [expr {0.20 * $clk_period}] $resets
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $resets
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $apb_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $apb_in
set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $mission_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $mission_in

# Output budgets. Mission read data leaves the macro and one XOR, ready leaves a flop.
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $apb_out
set_output_delay -clock clk -min 0 $apb_out
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $mission_out
set_output_delay -clock clk -min 0 $mission_out

# Drive and load at the boundary
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
