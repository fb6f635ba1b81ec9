rtl/kt_pkg.sv
dv/unit/kt_regs_header/tb_kt_regs_header.sv
