# =============================================================================
# axi_rd.sby : one burst per ARID on the AXI read master
# =============================================================================
[tasks]
prove
find

[options]
prove: mode prove
prove: depth 3
find: mode bmc
find: depth 8

[engines]
smtbmc yices

[script]
~find: read_slang -D FORMAL vgm_pkg.sv vgm_axi_rd.sv vgm_axi_rd_formal.sv --top vgm_axi_rd_formal
find: read_slang -D FORMAL -D HEADLINE vgm_pkg.sv vgm_axi_rd.sv vgm_axi_rd_formal.sv --top vgm_axi_rd_formal
prep -top vgm_axi_rd_formal

[files]
rtl/vgm_pkg.sv
rtl/axi/vgm_axi_rd.sv
dv/formal/vgm_axi_rd_formal.sv
