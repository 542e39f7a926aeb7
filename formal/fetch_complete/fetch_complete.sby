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
small_entry0                  prove
small_entry1                  prove
small_entry2                  prove
small_entry3                  prove
small_entry4                  prove
small_entry5                  prove
small_entry6                  prove
small_entry7                  prove
small_entry8                  prove
small_entry9                  prove
small_entry10                 prove
small_entry11                 prove
small_entry12                 prove
small_entry13                 prove
small_entry14                 prove
small_entry15                 prove
large_entry0                  prove
large_entry1                  prove
large_entry2                  prove
large_entry3                  prove
large_entry4                  prove
large_entry5                  prove
large_entry6                  prove
large_entry7                  prove
large_entry8                  prove
large_entry9                  prove
large_entry10                 prove
large_entry11                 prove
large_entry12                 prove
large_entry13                 prove
large_entry14                 prove
large_entry15                 prove
large_entry16                 prove
large_entry17                 prove
large_entry18                 prove
large_entry19                 prove
large_entry20                 prove
large_entry21                 prove
large_entry22                 prove
large_entry23                 prove
large_entry24                 prove
large_entry25                 prove
large_entry26                 prove
large_entry27                 prove
large_entry28                 prove
large_entry29                 prove
large_entry30                 prove
large_entry31                 prove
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
small_entry0: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=0 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry1: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=1 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry2: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=2 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry3: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=3 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry4: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=4 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry5: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=5 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry6: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=6 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry7: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=7 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry8: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=8 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry9: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=9 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry10: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=10 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry11: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=11 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry12: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=12 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry13: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=13 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry14: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=14 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small_entry15: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 -G READ_IDS=2 -G REORDER_BEATS=16 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=15 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry0: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=0 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry1: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=1 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry2: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=2 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry3: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=3 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry4: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=4 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry5: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=5 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry6: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=6 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry7: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=7 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry8: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=8 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry9: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=9 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry10: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=10 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry11: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=11 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry12: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=12 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry13: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=13 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry14: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=14 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry15: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=15 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry16: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=16 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry17: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=17 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry18: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=18 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry19: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=19 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry20: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=20 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry21: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=21 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry22: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=22 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry23: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=23 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry24: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=24 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry25: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=25 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry26: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=26 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry27: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=27 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry28: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=28 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry29: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=29 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry30: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=30 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
large_entry31: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 -G READ_IDS=2 -G REORDER_BEATS=32 -G BEAT_DATA_W=2 -G GROUP=3 -G ENTRY=31 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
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
