# Commit bookkeeping: overlap, epochs, all-or-nothing completion (bounded proof, depth 24)
[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS kt_pkg.sv kt_regs_check.sv kt_regs_commit.sv commit_atomic.sv --top commit_atomic
prep -top commit_atomic

[files]
rtl/kt_pkg.sv
rtl/kt_assert.svh
rtl/kt_regs_check.sv
rtl/kt_regs_commit.sv
dv/formal/commit_atomic.sv
