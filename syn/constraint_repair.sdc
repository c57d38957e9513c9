# Repair block timing constraints, ASAP7 units (ps, fF)

set clk_period 2604
set chain_div 4
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set resets [get_ports rst_ni]
set stream_in [get_ports {fs_valid_i fs_kind_i* fs_mem_i* fs_addr_i* fs_mask_i*}]
set apb_in [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set fuse_in [get_ports {fuse_rdata_i* pgm_allow_i}]
set chain_in [get_ports chain_si_i]
set stream_out [get_ports fs_ready_o]
set apb_out [get_ports {prdata_o* pready_o pslverr_o irq_o}]
set fuse_out [get_ports {fuse_addr_o* fuse_read_o fuse_pgm_o fuse_bit_o* fuse_supply_o}]
set chain_out [get_ports chain_so_o]
set strobe_out [get_ports {chain_shift_o chain_capture_o chain_update_o}]
set status_out [get_ports repair_ready_o]

# Input budgets. A fail record leaves the engine's flops, and the analyzer checks its range
# and looks up its slot in the same cycle.
set_input_delay -clock clk -max [expr {0.20 * $clk_period}] $resets
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $resets
set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $stream_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $stream_in
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $apb_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $apb_in
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $fuse_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $fuse_in
set_input_delay -clock clk -max [expr {0.50 * $clk_period}] $chain_in
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $chain_in

# Output budgets. The chain strobes leave flops and fan out to every segment, so they leave
# most of the period to the buffer tree outside the block.
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $stream_out
set_output_delay -clock clk -min 0 $stream_out
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $apb_out
set_output_delay -clock clk -min 0 $apb_out
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $fuse_out
set_output_delay -clock clk -min 0 $fuse_out
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $chain_out
set_output_delay -clock clk -min 0 $chain_out
set_output_delay -clock clk -max [expr {0.60 * $clk_period}] $strobe_out
set_output_delay -clock clk -min 0 $strobe_out
set_output_delay -clock clk -max [expr {0.50 * $clk_period}] $status_out
set_output_delay -clock clk -min 0 $status_out

# Chain data hops. The last segment changes chain_si_i only at a strobe edge, and the block
# samples it at a shift edge at least CHAIN_DIV cycles later. Above CHAIN_DIV 1, chain_so_o is
# set two cycles before the edge that samples it into segment 0. At CHAIN_DIV 1 both hops are
# single-cycle paths, so the multicycle lines are left out.
if {$chain_div > 1} {
  set_multicycle_path -setup $chain_div -from $chain_in
  set_multicycle_path -hold [expr {$chain_div - 1}] -from $chain_in
  set_multicycle_path -setup 2 -to $chain_out
  set_multicycle_path -hold 1 -to $chain_out
}

# Drive and load at the boundary
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
