+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_regs_check.sv
rtl/kt_regs_commit.sv
rtl/kt_regs_window.sv
rtl/kt_regs.sv
dv/unit/kt_regs/kt_regs_tb_pkg.sv
dv/unit/kt_regs/kt_regs_tb_if.sv
dv/unit/kt_regs/kt_regs_bench_pkg.sv
dv/unit/kt_regs/tb_kt_regs.sv
