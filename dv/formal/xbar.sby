[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lk_pkg.sv lk_ram_1r1w.sv lk_rr_arb.sv lk_xbar_voq.sv lk_xbar_spill.sv lk_xbar_islip.sv lk_xbar.sv fv_xbar.sv --top fv_xbar
prep -top fv_xbar

[files]
../../rtl/common/lk_assert.svh
../../rtl/pkg/lk_pkg.sv
../../rtl/common/lk_ram_1r1w.sv
../../rtl/front/lk_rr_arb.sv
../../rtl/front/lk_xbar_voq.sv
../../rtl/front/lk_xbar_spill.sv
../../rtl/front/lk_xbar_islip.sv
../../rtl/front/lk_xbar.sv
fv_xbar.sv
