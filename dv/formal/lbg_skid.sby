[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -G Width=4 --top lbg_skid_formal lbg_skid.sv lbg_skid_formal.sv
prep -top lbg_skid_formal

[files]
../../rtl/common/lbg_skid.sv
lbg_skid_formal.sv
