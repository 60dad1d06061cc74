# =============================================================================
# cache_mshr.sby : MSHR file proofs at 4 and 8 entries
# =============================================================================
[tasks]
prove4
prove8
find4

[options]
prove4: mode prove
prove4: depth 4
prove8: mode prove
prove8: depth 5
find4: mode bmc
find4: depth 14

[engines]
prove4: smtbmc yices
prove8: smtbmc bitwuzla
find4: smtbmc yices

[script]
~find4: read_slang -D FORMAL vgm_pkg.sv vgm_cache_pkg.sv vgm_cache_mshr.sv vgm_cache_mshr_formal.sv --top vgm_cache_mshr_formal
find4: read_slang -D FORMAL -D HEADLINE vgm_pkg.sv vgm_cache_pkg.sv vgm_cache_mshr.sv vgm_cache_mshr_formal.sv --top vgm_cache_mshr_formal
prep -top vgm_cache_mshr_formal
flatten
cutpoint -noscopeinfo w:dut.mshr_info_q w:dut.addr_tile_q w:dut.addr_num_q w:dut.prod_q w:dut.prod_tx_q w:dut.prod_base_q

[files]
prove4: build/formal/pkg4/vgm_pkg.sv
prove4: build/formal/pkg4/vgm_cache_pkg.sv
find4: build/formal/pkg4/vgm_pkg.sv
find4: build/formal/pkg4/vgm_cache_pkg.sv
prove8: build/formal/pkg8/vgm_pkg.sv
prove8: build/formal/pkg8/vgm_cache_pkg.sv
rtl/cache/vgm_cache_mshr.sv
dv/formal/vgm_cache_mshr_formal.sv
