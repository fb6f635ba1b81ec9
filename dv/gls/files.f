// Gate-level testbenches around the netlist of kt_top. The Makefile adds the netlist, renamed
// kt_top_netlist, and the PDK's cell models.
+incdir+rtl/
+define+KT_GATE_LEVEL
rtl/kt_pkg.sv
-f dv/models/models.f
dv/gls/kt_top.sv

// top-level testbench without the cover points and properties bound into RTL modules
+incdir+dv/model
dv/model/kt_ref_arith_pkg.sv
dv/model/kt_ref_pkg.sv
+incdir+dv/tb
dv/tb/kt_tb_pkg.sv
dv/tb/kt_sys_if.sv
dv/tb/kt_apb_if.sv
dv/tb/kt_fe_if.sv
dv/tb/kt_axi_if.sv
dv/tb/tb_top.sv

dv/gls/tb_gls_reset.sv
