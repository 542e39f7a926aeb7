# ============================================================================
# fetch_complete.sby : every read beat returns once, to its client
# ============================================================================

[tasks]
small_ids       one_ids       prove
small_windows   one_windows   prove
small_entries   one_entries   prove
small_stages    one_stages    prove
small_watch     one_watch     prove
small_progress  one_progress  prove
large_ids       two_ids       prove
large_windows   two_windows   prove
large_entries   two_entries   prove
large_stages    two_stages    prove
large_watch     two_watch     prove
large_progress  two_progress  prove
small_pdr       one_lite      pdr
small_bmc       one_lite      bmc
large_bmc       two_lite      bmc
small_cover     one_lite      cover
large_cover     two_lite      cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 3600
pdr: mode prove
pdr: timeout 3600
bmc: mode bmc
bmc: depth 20
bmc: timeout 3000
cover: mode cover
cover: depth 24
cover: timeout 2400

[engines]
prove: smtbmc yices
pdr: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
one_ids: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=1 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
one_windows: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=2 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
one_entries: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
one_stages: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=4 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
one_watch: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=5 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
one_progress: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=6 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_ids: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=1 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_windows: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=2 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_entries: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_stages: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=4 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_watch: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=5 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_progress: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=6 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
one_lite: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G INVARIANTS=0 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
two_lite: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G INVARIANTS=0 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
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
