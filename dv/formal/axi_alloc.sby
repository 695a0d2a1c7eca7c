[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lk_axi_alloc.sv fv_axi_alloc.sv --top fv_axi_alloc
prep -top fv_axi_alloc

[files]
../../rtl/common/lk_assert.svh
../../rtl/front/lk_axi_alloc.sv
fv_axi_alloc.sv
