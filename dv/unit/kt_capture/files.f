+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_ram_1p.sv
rtl/kt_ram_2p.sv
-f dv/models/models.f
rtl/kt_capture_tag_queue.sv
rtl/kt_capture_popcount.sv
rtl/kt_capture.sv
rtl/kt_calib_lookup.sv
rtl/kt_calib_run.sv
rtl/kt_calib.sv
dv/unit/kt_capture/tb_kt_capture_if.sv
dv/unit/kt_capture/tb_kt_calib_if.sv
dv/unit/kt_capture/tb_kt_capture_pkg.sv
dv/unit/kt_capture/tb_kt_capture.sv
