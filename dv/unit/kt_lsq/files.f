+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_lsq_queue.sv
rtl/kt_lsq_mul.sv
rtl/kt_lsq_acc.sv
rtl/kt_lsq.sv
dv/unit/kt_lsq/kt_lsq_bench.sv
dv/unit/kt_lsq/tb_kt_lsq.sv
