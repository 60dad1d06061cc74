# =============================================================================
# cache_window.sby : buffer numbers of the cache window stage
# =============================================================================
[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL vgm_pkg.sv vgm_cache_pkg.sv vgm_cache_window.sv vgm_cache_window_formal.sv --top vgm_cache_window_formal
prep -top vgm_cache_window_formal

[files]
rtl/vgm_pkg.sv
rtl/cache/vgm_cache_pkg.sv
rtl/cache/vgm_cache_window.sv
dv/formal/vgm_cache_window_formal.sv
