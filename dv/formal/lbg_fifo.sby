[tasks]
prove_d4
prove_d3

[options]
mode prove

[engines]
abc pdr

[script]
prove_d4: read_slang -DFORMAL -G Depth=4 -G Width=4 --top lbg_fifo_formal lbg_ram_1r1w.sv lbg_fifo.sv lbg_fifo_formal.sv
prove_d3: read_slang -DFORMAL -G Depth=3 -G Width=4 --top lbg_fifo_formal lbg_ram_1r1w.sv lbg_fifo.sv lbg_fifo_formal.sv
prep -top lbg_fifo_formal

[files]
../../rtl/common/lbg_ram_1r1w.sv
../../rtl/common/lbg_fifo.sv
lbg_fifo_formal.sv
