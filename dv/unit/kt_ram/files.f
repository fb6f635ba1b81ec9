+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_rst_sync.sv
rtl/kt_ram_1p.sv
rtl/kt_ram_2p.sv
-f dv/models/models.f
dv/unit/kt_ram/kt_ram_2p_exerciser.sv
dv/unit/kt_ram/kt_ram_1p_exerciser.sv
dv/unit/kt_ram/tb_kt_ram.sv
