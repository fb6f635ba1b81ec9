# Merge of two channels: order, every record once, delay bound (bounded proof, depth 22)
[options]
mode bmc
depth 22

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS kt_pkg.sv kt_stamp_merge.sv merge_two.sv --top merge_two
prep -top merge_two

[files]
rtl/kt_pkg.sv
rtl/kt_assert.svh
rtl/kt_stamp_merge.sv
dv/formal/merge_two.sv
