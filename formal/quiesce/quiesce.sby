# ============================================================================
# quiesce.sby : a quiesce, abort or fence finishes within a bound
# ============================================================================

[tasks]
bound          bmc
bound_pdr      pdr
bound_pdr_full pdr full
bound_cover    cover

[options]
timeout 3600
bmc: mode bmc
bmc: depth 24
pdr: mode prove
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc bitwuzla

[script]
~full: read_slang --top bsk_quiesce_fv bsk_pkg.sv bsk_job_if.sv bsk_job_err_if.sv bsk_wb_done_if.sv bsk_queue_ctrl.sv bsk_dispatch.sv bsk_quiesce_fv.sv
full: read_slang --top bsk_quiesce_fv -G QUEUE_COUNT=8 bsk_pkg.sv bsk_job_if.sv bsk_job_err_if.sv bsk_wb_done_if.sv bsk_queue_ctrl.sv bsk_dispatch.sv bsk_quiesce_fv.sv
prep -top bsk_quiesce_fv
memory_map
opt -fast

[files]
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_job_err_if.sv
rtl/if/bsk_wb_done_if.sv
rtl/cmd/bsk_queue_ctrl.sv
rtl/cmd/bsk_dispatch.sv
formal/quiesce/bsk_quiesce_fv.sv
