# ============================================================================
# fetch_complete.sby : every read beat returns once, to its client
# ============================================================================

[tasks]
large
small
large_cover  large  cover
small_cover  small  cover

[options]
large: mode bmc
small: mode bmc
large: depth 14
small: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
large: read_slang --top bsk_fetch_complete_fv -G STREAMS=2 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
small: read_slang --top bsk_fetch_complete_fv -G STREAMS=1 bsk_pkg.sv bsk_fetch_pkg.sv bsk_ram_1r1w.sv bsk_ar_issue.sv bsk_rob.sv bsk_beat_router.sv bsk_fetch_complete_fv.sv
prep -top bsk_fetch_complete_fv

[files]
rtl/pkg/bsk_pkg.sv
rtl/fetch/bsk_fetch_pkg.sv
rtl/common/bsk_ram_1r1w.sv
rtl/fetch/bsk_ar_issue.sv
rtl/fetch/bsk_rob.sv
rtl/fetch/bsk_beat_router.sv
formal/fetch_complete/bsk_fetch_complete_fv.sv
