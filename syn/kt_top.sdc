# Timing constraints of kt_top and of each unit laid out alone: one 96 MHz clock, every port
# timed against it

set clock_period 10.417

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.15 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# The layout flow names the design in DESIGN_NAME. Synthesis of the whole block does not set it.
set design kt_top
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne ""} {
  set design $::env(DESIGN_NAME)
}

# A unit's ports that face other units get the host buses' budget, so every port has a minimum
# and a maximum delay. The paths between units are timed only in a run of the whole block.
set inner_max [expr {0.35 * $clock_period}]
set_input_delay -clock clk -max $inner_max [all_inputs -no_clocks]
set_input_delay -clock clk -min 0.1 [all_inputs -no_clocks]
set_output_delay -clock clk -max $inner_max [all_outputs]
set_output_delay -clock clk -min -0.1 [all_outputs]

# port groups at the edge of kt_top, empty where a unit lacks them
set apb_inputs [get_ports -quiet {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}]
set apb_outputs [get_ports -quiet {pready_o prdata_o pslverr_o irq_o}]
set axi_inputs [get_ports -quiet {awready_i wready_i bvalid_i bid_i bresp_i}]
set axi_outputs [get_ports -quiet {awvalid_o awid_o awaddr_o awlen_o awsize_o awburst_o awlock_o \
                                   awcache_o awprot_o wvalid_o wdata_o wstrb_o wlast_o bready_o}]
set macro_inputs [get_ports -quiet {fe_valid_i fe_empty_i fe_taps_i fe_count_i}]
set macro_outputs [get_ports -quiet {fe_arm_o fe_fall_o fe_cal_o fe_disarm_o}]
set reset_input [get_ports rst_ni]

# The host buses cross the SoC interconnect, so each side gets 35 % of the period.
set host_max [expr {0.35 * $clock_period}]
foreach group [list $apb_inputs $axi_inputs] {
  if {[llength $group] > 0} {
    set_input_delay -clock clk -max $host_max $group
    set_input_delay -clock clk -min 0.5 $group
  }
}
foreach group [list $apb_outputs $axi_outputs] {
  if {[llength $group] > 0} {
    set_output_delay -clock clk -max $host_max $group
    set_output_delay -clock clk -min -0.1 $group
  }
}

# The front-end macros sit next to the core and register their ports on clk.
set macro_max [expr {0.25 * $clock_period}]
if {[llength $macro_inputs] > 0} {
  set_input_delay -clock clk -max $macro_max $macro_inputs
  set_input_delay -clock clk -min 0.3 $macro_inputs
}
if {[llength $macro_outputs] > 0} {
  set_output_delay -clock clk -max $macro_max $macro_outputs
  set_output_delay -clock clk -min -0.1 $macro_outputs
}

# In kt_top, rst_ni only clears the two synchronizer flops asynchronously, and its release
# reaches the design through them, so no path from the port is timed. In a unit, rst_ni is the
# synchronized reset and keeps its recovery and removal checks.
set_input_delay -clock clk -max $host_max $reset_input
set_input_delay -clock clk -min 0.5 $reset_input
if {$design eq "kt_top"} {
  set_false_path -from $reset_input
}

# drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
