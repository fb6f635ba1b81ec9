+incdir+dv/model
dv/model/kt_ref_arith_pkg.sv
dv/model/kt_ref_pkg.sv
dv/unit/kt_ref_model/tb_kt_ref_model.sv
