+incdir+dv/model
+incdir+dv/unit/kt_ref_lsq
dv/model/kt_ref_arith_pkg.sv
dv/model/kt_ref_pkg.sv
dv/unit/kt_ref_lsq/tb_kt_ref_lsq.sv
