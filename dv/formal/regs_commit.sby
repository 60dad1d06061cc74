# =============================================================================
# regs_commit.sby : commit atomicity of the register banks
# =============================================================================
[tasks]
prove3
prove189
find3

[options]
prove3: mode prove
prove3: depth 2
prove189: mode prove
prove189: depth 2
find3: mode bmc
find3: depth 12

[engines]
prove3: smtbmc yices
prove189: smtbmc yices
find3: smtbmc yices

[script]
prove3: read_slang -D FORMAL -G BANK_W=3 vgm_pkg.sv vgm_regs_bank.sv vgm_regs_bank_formal.sv --top vgm_regs_bank_formal
find3: read_slang -D FORMAL -D HEADLINE -G BANK_W=3 vgm_pkg.sv vgm_regs_bank.sv vgm_regs_bank_formal.sv --top vgm_regs_bank_formal
prove189: read_slang -D FORMAL -G BANK_W=189 -G ENABLE_BIT=188 vgm_pkg.sv vgm_regs_bank.sv vgm_regs_bank_formal.sv --top vgm_regs_bank_formal
prep -top vgm_regs_bank_formal

[files]
rtl/vgm_pkg.sv
rtl/regs/vgm_regs_bank.sv
dv/formal/vgm_regs_bank_formal.sv
