# =============================================================================
# regs_epoch.sby : EPOCH count against accepted commits
# =============================================================================
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL vgm_pkg.sv vgm_regs.sv vgm_regs_formal.sv --top vgm_regs_formal
prep -top vgm_regs_formal

[files]
rtl/vgm_pkg.sv
rtl/regs/vgm_regs.sv
dv/formal/vgm_regs_formal.sv
