[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lk_ram_1r1w.sv lk_axi_fifo.sv fv_axi_fifo.sv --top fv_axi_fifo
prep -top fv_axi_fifo

[files]
../../rtl/common/lk_assert.svh
../../rtl/common/lk_ram_1r1w.sv
../../rtl/front/lk_axi_fifo.sv
fv_axi_fifo.sv
