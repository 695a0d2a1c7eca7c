[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lk_pkg.sv lk_sched_pkg.sv lk_sched_enq.sv fv_sched_enq.sv --top fv_sched_enq
prep -top fv_sched_enq

[files]
../../rtl/common/lk_assert.svh
../../rtl/pkg/lk_pkg.sv
../../rtl/pc/lk_sched_pkg.sv
../../rtl/pc/lk_sched_enq.sv
fv_sched_enq.sv
