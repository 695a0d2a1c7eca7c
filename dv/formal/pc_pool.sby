[options]
mode bmc
depth 7

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lk_pkg.sv fv_regfile_stub.sv lk_ram_1r1w.sv lk_pc_pool.sv fv_pc_pool.sv --top fv_pc_pool
prep -top fv_pc_pool

[files]
../../rtl/common/lk_assert.svh
../../rtl/pkg/lk_pkg.sv
fv_regfile_stub.sv
../../rtl/common/lk_ram_1r1w.sv
../../rtl/pc/lk_pc_pool.sv
fv_pc_pool.sv
