[tasks]
large
small
large_d3
small_d3

[options]
mode prove

[engines]
abc pdr

[script]
large: read_slang -DFORMAL -G Depth=4 -G Width=4 -G BeatsPerInput=1 --top lbg_chain_stream_formal lbg_pkg.sv lbg_ram_1r1w.sv lbg_fifo.sv lbg_skid.sv lbg_chain_credit.sv lbg_chain_stream_chk.sv lbg_chain_stream_formal.sv
small: read_slang -DFORMAL -G Depth=4 -G Width=4 -G BeatsPerInput=2 --top lbg_chain_stream_formal lbg_pkg.sv lbg_ram_1r1w.sv lbg_fifo.sv lbg_skid.sv lbg_chain_credit.sv lbg_chain_stream_chk.sv lbg_chain_stream_formal.sv
large_d3: read_slang -DFORMAL -G Depth=3 -G Width=4 -G BeatsPerInput=1 --top lbg_chain_stream_formal lbg_pkg.sv lbg_ram_1r1w.sv lbg_fifo.sv lbg_skid.sv lbg_chain_credit.sv lbg_chain_stream_chk.sv lbg_chain_stream_formal.sv
small_d3: read_slang -DFORMAL -G Depth=3 -G Width=4 -G BeatsPerInput=2 --top lbg_chain_stream_formal lbg_pkg.sv lbg_ram_1r1w.sv lbg_fifo.sv lbg_skid.sv lbg_chain_credit.sv lbg_chain_stream_chk.sv lbg_chain_stream_formal.sv
prep -top lbg_chain_stream_formal

[files]
../../rtl/common/lbg_pkg.sv
../../rtl/common/lbg_ram_1r1w.sv
../../rtl/common/lbg_fifo.sv
../../rtl/common/lbg_skid.sv
../../rtl/chain/lbg_chain_credit.sv
../chk/lbg_chain_stream_chk.sv
lbg_chain_stream_formal.sv
