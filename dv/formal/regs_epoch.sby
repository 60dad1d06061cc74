# =============================================================================
# regs_epoch.sby : EPOCH count against accepted commits
# =============================================================================
[tasks]
prove
find

[options]
prove: mode prove
prove: depth 3
find: mode bmc
find: depth 10

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL vgm_pkg.sv vgm_regs_bank.sv vgm_regs.sv vgm_regs_formal.sv --top vgm_regs_formal
find: read_slang -D FORMAL -D HEADLINE vgm_pkg.sv vgm_regs_bank.sv vgm_regs.sv vgm_regs_formal.sv --top vgm_regs_formal
prep -top vgm_regs_formal

[files]
rtl/vgm_pkg.sv
rtl/regs/vgm_regs_bank.sv
rtl/regs/vgm_regs.sv
dv/formal/vgm_regs_formal.sv
