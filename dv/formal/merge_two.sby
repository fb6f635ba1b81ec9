# Merge of two channels: order, every record once, delay bound (bounded proof, depth 40)
[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl kt_pkg.sv kt_stamp_merge.sv merge_two.sv --top merge_two
prep -top merge_two

[files]
rtl/kt_pkg.sv
rtl/kt_assert.svh
rtl/kt_stamp_merge.sv
dv/formal/merge_two.sv
