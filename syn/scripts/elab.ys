# =============================================================================
# elab.ys : whole-design elaboration checks
# =============================================================================
read_slang -f rtl/vgm_lsr.f --top vgm_lsr_top
hierarchy -check -top vgm_lsr_top
proc
opt_clean

# Latches and loops
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit

# Undriven nets, including output ports, become $anyseq cells here
setundef -undriven -anyseq
select -list t:$anyseq
select -assert-none t:$anyseq
