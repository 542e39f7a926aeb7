# ============================================================================
# settings.sby : no job sees a mix of old and new settings
# ============================================================================

[tasks]
commit       induction
commit_full  induction full
commit_cover cover

[options]
timeout 3600
induction: mode prove
induction: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
~full: read_slang --top bsk_settings_fv bsk_pkg.sv bsk_job_if.sv bsk_job_err_if.sv bsk_wb_done_if.sv bsk_csr.sv bsk_dispatch.sv bsk_settings_fv.sv
full: read_slang --top bsk_settings_fv -G CLUSTERS=4 -G QUEUE_COUNT=8 bsk_pkg.sv bsk_job_if.sv bsk_job_err_if.sv bsk_wb_done_if.sv bsk_csr.sv bsk_dispatch.sv bsk_settings_fv.sv
prep -top bsk_settings_fv
memory_map
opt -fast

[files]
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_job_err_if.sv
rtl/if/bsk_wb_done_if.sv
rtl/cmd/bsk_csr.sv
rtl/cmd/bsk_dispatch.sv
formal/settings/bsk_settings_fv.sv
