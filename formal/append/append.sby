# ============================================================================
# append.sby : append entries registered at the header, held to the last write
# ============================================================================

[tasks]
prove
deep
induction
cover

[options]
timeout 3600
prove: mode bmc
prove: depth 24
deep: mode bmc
deep: depth 40
induction: mode prove
induction: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
~induction: read_slang --top bsk_kv_append_fv -G ENTRIES=2 bsk_pkg.sv bsk_xlate_if.sv bsk_append_table_if.sv bsk_fault_if.sv bsk_ram_1r1w.sv bsk_append_intake.sv bsk_append_writer.sv bsk_append_resp.sv bsk_kv_append.sv bsk_kv_append_fv.sv
induction: read_slang --top bsk_kv_append_fv -G ENTRIES=2 -G INVARIANTS=1 bsk_pkg.sv bsk_xlate_if.sv bsk_append_table_if.sv bsk_fault_if.sv bsk_ram_1r1w.sv bsk_append_intake.sv bsk_append_writer.sv bsk_append_resp.sv bsk_kv_append.sv bsk_kv_append_fv.sv
prep -top bsk_kv_append_fv

[files]
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_xlate_if.sv
rtl/if/bsk_append_table_if.sv
rtl/if/bsk_fault_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/append/bsk_append_intake.sv
rtl/append/bsk_append_writer.sv
rtl/append/bsk_append_resp.sv
rtl/append/bsk_kv_append.sv
formal/append/bsk_kv_append_fv.sv
