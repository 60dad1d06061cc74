# =============================================================================
# cache_rid.sby : read-ID and fill-slot file proofs at 4 and 8 read IDs
# =============================================================================
[tasks]
prove4
prove8
find4

[options]
prove4: mode prove
prove4: depth 2
prove8: mode prove
prove8: depth 1
find4: mode bmc
find4: depth 14

[engines]
prove4: smtbmc bitwuzla
prove8: smtbmc bitwuzla
find4: smtbmc yices

[script]
~find4: read_slang -D FORMAL vgm_pkg.sv vgm_cache_pkg.sv vgm_cache_column_write.sv vgm_cache_free_ring.sv vgm_cache_issue_queue.sv vgm_cache_rid.sv vgm_cache_rid_formal.sv --top vgm_cache_rid_formal
find4: read_slang -D FORMAL -D HEADLINE vgm_pkg.sv vgm_cache_pkg.sv vgm_cache_column_write.sv vgm_cache_free_ring.sv vgm_cache_issue_queue.sv vgm_cache_rid.sv vgm_cache_rid_formal.sv --top vgm_cache_rid_formal
prep -top vgm_cache_rid_formal
flatten
cutpoint -noscopeinfo w:dut.u_demand_queue.data_q w:dut.u_flip_queue.data_q w:dut.slot_num_q w:dut.num_slots_q w:dut.addr_tile_q w:dut.addr_num_q w:dut.prod_q w:dut.prod_tx_q w:dut.prod_base_q

[files]
prove4: build/formal/pkg4/vgm_pkg.sv
prove4: build/formal/pkg4/vgm_cache_pkg.sv
find4: build/formal/pkg4/vgm_pkg.sv
find4: build/formal/pkg4/vgm_cache_pkg.sv
prove8: build/formal/pkg8/vgm_pkg.sv
prove8: build/formal/pkg8/vgm_cache_pkg.sv
rtl/cache/vgm_cache_column_write.sv
rtl/cache/vgm_cache_free_ring.sv
rtl/cache/vgm_cache_issue_queue.sv
rtl/cache/vgm_cache_rid.sv
dv/formal/vgm_cache_rid_formal.sv
