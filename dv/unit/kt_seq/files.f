+incdir+rtl/
+incdir+dv/unit/kt_seq
rtl/kt_pkg.sv
rtl/kt_stamp_ch.sv
rtl/kt_stamp.sv
rtl/kt_seq_sub.sv
rtl/kt_seq_count.sv
rtl/kt_seq_acc.sv
rtl/kt_seq_pulse.sv
rtl/kt_seq_ti.sv
rtl/kt_seq_ratio.sv
rtl/kt_seq_total.sv
rtl/kt_seq_gate.sv
rtl/kt_seq_decide.sv
rtl/kt_seq_ch.sv
rtl/kt_lsq_queue.sv
rtl/kt_seq_arb.sv
rtl/kt_seq.sv
dv/unit/kt_seq/kt_seq_tb_pkg.sv
dv/unit/kt_seq/tb_kt_seq.sv
