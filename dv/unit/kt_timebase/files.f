+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_timebase_ch.sv
rtl/kt_timebase.sv
dv/unit/kt_timebase/tb_kt_timebase_if.sv
+incdir+dv/unit/kt_timebase
dv/unit/kt_timebase/tb_kt_timebase_pkg.sv
dv/unit/kt_timebase/tb_kt_timebase.sv
