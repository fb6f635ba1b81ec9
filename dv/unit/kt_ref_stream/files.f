+incdir+dv/model
rtl/kt_pkg.sv
dv/model/kt_ref_arith_pkg.sv
dv/model/kt_ref_pkg.sv
dv/unit/kt_ref_stream/tb_kt_ref_stream.sv
