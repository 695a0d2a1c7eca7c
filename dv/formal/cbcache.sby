[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lk_pkg.sv lk_cbcache_pkg.sv fv_regfile_stub.sv lk_ram_1r1w.sv lk_cbcache_array.sv lk_cbcache.sv fv_cbcache.sv --top fv_cbcache
prep -top fv_cbcache

[files]
../../rtl/common/lk_assert.svh
../../rtl/pkg/lk_pkg.sv
../../rtl/ecc/lk_cbcache_pkg.sv
fv_regfile_stub.sv
../../rtl/common/lk_ram_1r1w.sv
../../rtl/ecc/lk_cbcache_array.sv
../../rtl/ecc/lk_cbcache.sv
fv_cbcache.sv
