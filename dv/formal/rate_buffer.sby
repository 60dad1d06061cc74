# =============================================================================
# rate_buffer.sby : rate buffer proofs at 8 and 256 words
# =============================================================================
[tasks]
prove8w
prove256
find8w

[options]
prove8w: mode prove
prove8w: depth 6
prove256: mode prove
prove256: depth 6
find8w: mode bmc
find8w: depth 24

[engines]
prove8w: smtbmc yices
prove256: smtbmc bitwuzla
find8w: abc bmc3

[script]
~find8w: read_slang -D FORMAL vgm_pkg.sv vgm_enc_pkg.sv vgm_ram_1p.sv vgm_enc_rate_buffer.sv vgm_enc_rate_buffer_formal.sv --top vgm_enc_rate_buffer_formal
find8w: read_slang -D FORMAL -D HEADLINE vgm_pkg.sv vgm_enc_pkg.sv vgm_ram_1p.sv vgm_enc_rate_buffer.sv vgm_enc_rate_buffer_formal.sv --top vgm_enc_rate_buffer_formal
prep -top vgm_enc_rate_buffer_formal
flatten
cutpoint -noscopeinfo t:$mem_v2

[files]
rtl/vgm_pkg.sv
prove8w: build/formal/pkg8w/vgm_enc_pkg.sv
find8w: build/formal/pkg8w/vgm_enc_pkg.sv
prove256: rtl/enc/vgm_enc_pkg.sv
rtl/common/vgm_ram_1p.sv
rtl/enc/vgm_enc_rate_buffer.sv
dv/formal/vgm_enc_rate_buffer_formal.sv
