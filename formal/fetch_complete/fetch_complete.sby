# ============================================================================
# fetch_complete.sby : every read beat returns once, to its client
# ============================================================================

[tasks]
small        one_full  prove
large        two_full  prove
small_bmc    one_lite  bmc
large_bmc    two_lite  bmc
small_cover  one_lite  cover
large_cover  two_lite  cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 3600
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
one_full: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=4 -G REORDER_BEATS=16 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
one_lite: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=4 -G REORDER_BEATS=16 -G INVARIANTS=0 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_full: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=4 -G REORDER_BEATS=32 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_lite: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=4 -G REORDER_BEATS=32 -G INVARIANTS=0 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
prep -top bsk_fetch_complete_fv
memory_map
opt -fast

[files]
rtl/pkg/bsk_pkg.sv
rtl/fetch/bsk_fetch_pkg.sv
rtl/common/bsk_ram_1r1w.sv
rtl/fetch/bsk_ar_issue.sv
rtl/fetch/bsk_rob.sv
rtl/fetch/bsk_beat_router.sv
formal/fetch_complete/bsk_fetch_complete_fv.sv
