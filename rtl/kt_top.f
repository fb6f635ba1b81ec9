// Design files of kt_top, paths from the repository root: package first, top level last
+incdir+rtl/
rtl/kt_pkg.sv

// wrappers
rtl/kt_rst_sync.sv
rtl/kt_ram_1p.sv
rtl/kt_ram_2p.sv

// registers and commit
rtl/kt_regs_check.sv
rtl/kt_regs_commit.sv
rtl/kt_regs_window.sv
rtl/kt_regs.sv

// schedule and arming
rtl/kt_timebase_ch.sv
rtl/kt_timebase.sv

// capture
rtl/kt_capture_popcount.sv
rtl/kt_capture_tag_queue.sv
rtl/kt_capture.sv

// fine tables
rtl/kt_calib_lookup.sv
rtl/kt_calib_run.sv
rtl/kt_calib.sv

// timestamp assembly
rtl/kt_stamp_ch.sv
rtl/kt_stamp_merge.sv
rtl/kt_stamp.sv

// measurement sequencing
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
rtl/kt_seq_arb.sv
rtl/kt_seq.sv

// regression sums
rtl/kt_lsq_queue.sv
rtl/kt_lsq_mul.sv
rtl/kt_lsq_acc.sv
rtl/kt_lsq.sv

// ring writer
rtl/kt_dma_fifo.sv
rtl/kt_dma_intake.sv
rtl/kt_dma_pack.sv
rtl/kt_dma_ring.sv
rtl/kt_dma.sv

// final arithmetic
rtl/kt_fin_pkg.sv
rtl/kt_fin_mul.sv
rtl/kt_fin_norm.sv
rtl/kt_fin_div.sv
rtl/kt_fin_sqrt.sv
rtl/kt_fin_round.sv
rtl/kt_fin_unit.sv
rtl/kt_fin.sv

// block statistics
rtl/kt_stats.sv

rtl/kt_top.sv
