-f rtl/kt_top.f
-f dv/models/models.f
+incdir+dv/model
dv/model/kt_ref_arith_pkg.sv
dv/model/kt_ref_pkg.sv
+incdir+dv/tb
dv/tb/kt_tb_pkg.sv
dv/tb/kt_sys_if.sv
dv/tb/kt_apb_if.sv
dv/tb/kt_fe_if.sv
dv/tb/kt_axi_if.sv
dv/tb/kt_formal_props.sv
dv/tb/kt_cover.sv
dv/tb/kt_fin_probe.sv
dv/tb/tb_top.sv
