# ============================================================================
# invalidate.sby : no read uses a translation after its invalidate
# ============================================================================

[tasks]
bmc             bounded completeness
induction       unbounded completeness_inv
cover           reach completeness
drain           drain bounded drain_only
drain_induction drain unbounded drain_inv
drain_cover     drain reach drain_only

[options]
timeout 3600
bounded: mode bmc
bmc: depth 14
drain: depth 14
unbounded: mode prove
unbounded: depth 3
reach: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
completeness: read_slang --top bsk_invalidate_fv bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_xlate_if.sv bsk_fault_if.sv bsk_job_err_if.sv bsk_xlate_inv.sv bsk_xlate_lookup.sv bsk_xlate_events.sv bsk_bt_xlate.sv bsk_invalidate_fv.sv
completeness_inv: read_slang --top bsk_invalidate_fv -G INVARIANTS=1 bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_xlate_if.sv bsk_fault_if.sv bsk_job_err_if.sv bsk_xlate_inv.sv bsk_xlate_lookup.sv bsk_xlate_events.sv bsk_bt_xlate.sv bsk_invalidate_fv.sv
drain_only: read_slang --top bsk_invalidate_fv -G DRAIN=1 bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_xlate_if.sv bsk_fault_if.sv bsk_job_err_if.sv bsk_xlate_inv.sv bsk_xlate_lookup.sv bsk_xlate_events.sv bsk_bt_xlate.sv bsk_invalidate_fv.sv
drain_inv: read_slang --top bsk_invalidate_fv -G DRAIN=1 -G INVARIANTS=1 bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_xlate_if.sv bsk_fault_if.sv bsk_job_err_if.sv bsk_xlate_inv.sv bsk_xlate_lookup.sv bsk_xlate_events.sv bsk_bt_xlate.sv bsk_invalidate_fv.sv
prep -top bsk_invalidate_fv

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
