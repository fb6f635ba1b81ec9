+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_stamp_merge.sv
dv/unit/kt_stamp/tb_kt_stamp.sv
