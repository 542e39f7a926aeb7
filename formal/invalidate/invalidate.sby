# ============================================================================
# invalidate.sby : no read uses a translation after its invalidate
# ============================================================================

[tasks]
bmc         bounded
pdr         unbounded
cover       reach
drain       drain bounded
drain_pdr   drain unbounded
drain_cover drain reach

[options]
timeout 3600
bounded: mode bmc
bmc: depth 14
drain: depth 14
reach: mode cover
cover: depth 14
unbounded: mode prove

[engines]
bounded: smtbmc bitwuzla
unbounded: abc pdr
reach: smtbmc bitwuzla

[script]
~drain: read_slang --top bsk_invalidate_fv bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_xlate_if.sv bsk_fault_if.sv bsk_job_err_if.sv bsk_xlate_inv.sv bsk_xlate_lookup.sv bsk_xlate_events.sv bsk_bt_xlate.sv bsk_invalidate_fv.sv
drain: read_slang --top bsk_invalidate_fv -G DRAIN=1 bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_xlate_if.sv bsk_fault_if.sv bsk_job_err_if.sv bsk_xlate_inv.sv bsk_xlate_lookup.sv bsk_xlate_events.sv bsk_bt_xlate.sv bsk_invalidate_fv.sv
prep -top bsk_invalidate_fv

# Bit-blast before the AIG is written. Techmap leaves x bits for indices out
# of range, which the AIG writer refuses, so they are made free inputs.
unbounded: flatten
unbounded: memory_map
unbounded: opt -full
unbounded: techmap
unbounded: opt -fast
unbounded: setundef -anyseq

[files]
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_rd_if.sv
rtl/if/bsk_xlate_if.sv
rtl/if/bsk_fault_if.sv
rtl/if/bsk_job_err_if.sv
rtl/xlate/bsk_xlate_inv.sv
rtl/xlate/bsk_xlate_lookup.sv
rtl/xlate/bsk_xlate_events.sv
rtl/xlate/bsk_bt_xlate.sv
formal/invalidate/bsk_invalidate_fv.sv
