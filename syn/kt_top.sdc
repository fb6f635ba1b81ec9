# Timing constraints of kt_top: one 96 MHz clock, every port timed against it

set clock_period 10.417

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.15 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# port groups
set apb_inputs [get_ports {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}]
set apb_outputs [get_ports {pready_o prdata_o pslverr_o irq_o}]
set axi_inputs [get_ports {awready_i wready_i bvalid_i bid_i bresp_i}]
set axi_outputs [get_ports {awvalid_o awid_o awaddr_o awlen_o awsize_o awburst_o awlock_o \
                            awcache_o awprot_o wvalid_o wdata_o wstrb_o wlast_o bready_o}]
set macro_inputs [get_ports {fe_valid_i fe_empty_i fe_taps_i fe_count_i}]
set macro_outputs [get_ports {fe_arm_o fe_fall_o fe_cal_o fe_disarm_o}]
set reset_input [get_ports rst_ni]

# The host buses cross the SoC interconnect, so each side gets 35 % of the period.
set host_max [expr {0.35 * $clock_period}]
set_input_delay -clock clk -max $host_max $apb_inputs
set_input_delay -clock clk -min 0.5 $apb_inputs
set_input_delay -clock clk -max $host_max $axi_inputs
set_input_delay -clock clk -min 0.5 $axi_inputs
set_output_delay -clock clk -max $host_max $apb_outputs
set_output_delay -clock clk -min -0.1 $apb_outputs
set_output_delay -clock clk -max $host_max $axi_outputs
set_output_delay -clock clk -min -0.1 $axi_outputs

# The front-end macros sit next to the core and register their ports on clk.
set macro_max [expr {0.25 * $clock_period}]
set_input_delay -clock clk -max $macro_max $macro_inputs
set_input_delay -clock clk -min 0.3 $macro_inputs
set_output_delay -clock clk -max $macro_max $macro_outputs
set_output_delay -clock clk -min -0.1 $macro_outputs

# rst_ni only clears the two synchronizer flops asynchronously, and its release reaches the
# design through them, so no path from the port is timed.
set_input_delay -clock clk -max $host_max $reset_input
set_input_delay -clock clk -min 0.5 $reset_input
set_false_path -from $reset_input

# drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
