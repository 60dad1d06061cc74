# =============================================================================
# elab.ys : whole-design elaboration checks
# =============================================================================
read_slang -f rtl/vgm_lsr.f --top vgm_lsr_top
hierarchy -check -top vgm_lsr_top
proc
opt_clean

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops, conflicting drivers and used nets without a driver
check -assert -noinit

# Undriven output ports become $anyseq cells here. The frontend turns an
# undriven internal variable into a constant, so those are left to the
# UNDRIVEN warning of the Verilator lint.
setundef -undriven -anyseq o:*
select -assert-none t:$anyseq
