+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_lsq_queue.sv
rtl/kt_lsq_mul.sv
rtl/kt_lsq_acc.sv
rtl/kt_stats.sv
dv/unit/kt_stats/tb_kt_stats.sv
