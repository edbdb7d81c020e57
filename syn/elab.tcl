# Elaboration checks of one build, driven by LBG_FLIST, LBG_TOP, LBG_STUBS and LBG_STAT
set flist $::env(LBG_FLIST)
set top $::env(LBG_TOP)

yosys read_slang --top $top -f $flist $::env(LBG_STUBS)
yosys hierarchy -check -top $top

# The frontend ties undriven bits to x. Once the don't-care inputs of muxes are folded, any x
# that still reaches logic outside a memory port is an undriven bit or a select that can leave
# its array.
yosys design -save elaborated
yosys proc
yosys opt_expr -mux_undef
yosys opt_clean -purge
yosys setundef -anyseq * {t:$mem*} %d
yosys select -list {t:$anyseq} %co3 {w:*} %i {w:$*} %d
yosys select -assert-none {t:$anyseq}
yosys design -load elaborated

# Latches per module, then loops and drivers across the flattened hierarchy
yosys proc
yosys check -nolatches -assert
yosys flatten
yosys check -assert
yosys tee -o $::env(LBG_STAT) stat
