# Logic BIST block timing constraints, ASAP7 units (ps, fF)

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set resets [get_ports rst_ni]
set apb_in [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set sys_in [get_ports {start_i abort_i cut_ack_i}]
set stream_in [get_ports {pd_valid_i pd_data_i*}]
set chain_in [get_ports chain_so_i*]
set apb_out [get_ports {prdata_o* pready_o pslverr_o irq_o}]
set sys_out [get_ports {done_o pass_o cut_req_o}]
set stream_out [get_ports pd_ready_o]
set core_out [get_ports {test_mode_o cut_rst_no cut_clk_en_o scan_en_o}]
set chain_out [get_ports chain_si_o*]

# Input budgets. A stream word is parsed in its arrival cycle, so the stream source leaves it
# the most time. chain_so_i meets the compactor's input register and nothing else.
set_input_delay -clock clk -max [expr {0.20 * $clk_period}] $resets
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $resets
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $apb_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $apb_in
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $sys_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $sys_in
set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $stream_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $stream_in
set_input_delay -clock clk -max [expr {0.60 * $clk_period}] $chain_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $chain_in

# Output budgets. Every core-side output and chain_si_o leaves a flop. The core-side controls
# fan out to every scan flop and clock gate of the core under test, so they leave most of the
# period to the buffer tree outside the block; scan-enable's own spread past one cycle is the
# specification's DEAD_POST and DEAD_PRE windows, not this budget. chain_si_o meets one flop,
# the first of its chain, but crosses the core to reach it.
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $apb_out
set_output_delay -clock clk -min 0 $apb_out
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $sys_out
set_output_delay -clock clk -min 0 $sys_out
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $stream_out
set_output_delay -clock clk -min 0 $stream_out
set_output_delay -clock clk -max [expr {0.60 * $clk_period}] $core_out
set_output_delay -clock clk -min 0 $core_out
set_output_delay -clock clk -max [expr {0.60 * $clk_period}] $chain_out
set_output_delay -clock clk -min 0 $chain_out

# No multicycle exception: at SHIFT_DIV 1 a chain bit moves every cycle, so both chain port
# groups are single-cycle paths.

# Drive and load at the boundary
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
