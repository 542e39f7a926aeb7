# ============================================================================
# invalidate.sby : no read uses a translation after its invalidate
# ============================================================================

[tasks]
bmc
pdr
cover

[options]
timeout 3600
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
pdr: mode prove

[engines]
bmc: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top bsk_invalidate_fv bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_xlate_if.sv bsk_fault_if.sv bsk_job_err_if.sv bsk_xlate_inv.sv bsk_xlate_lookup.sv bsk_xlate_events.sv bsk_bt_xlate.sv bsk_invalidate_fv.sv
prep -top bsk_invalidate_fv

# Bit-blast before the AIG is written. Techmap leaves x bits for indices out
# of range, which the AIG writer refuses, so they are made free inputs.
pdr: flatten
pdr: memory_map
pdr: opt -full
pdr: techmap
pdr: opt -fast
pdr: setundef -anyseq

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
