[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lk_pkg.sv fv_regfile_stub.sv lk_ram_1r1w.sv lk_pc_wds.sv fv_pc_wds.sv --top fv_pc_wds
prep -top fv_pc_wds

[files]
../../rtl/common/lk_assert.svh
../../rtl/pkg/lk_pkg.sv
fv_regfile_stub.sv
../../rtl/common/lk_ram_1r1w.sv
../../rtl/pc/lk_pc_wds.sv
fv_pc_wds.sv
