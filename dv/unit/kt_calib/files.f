+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_ram_1p.sv
rtl/kt_ram_2p.sv
-f dv/models/models.f
rtl/kt_calib_lookup.sv
rtl/kt_calib_run.sv
rtl/kt_calib.sv
dv/unit/kt_calib/tb_kt_calib_pkg.sv
dv/unit/kt_calib/tb_kt_calib.sv
