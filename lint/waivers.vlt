// ============================================================================
// waivers.vlt : reasoned lint waivers for the shipped builds
// ============================================================================

`verilator_config

// Constants kept for software, the testbench and the proofs
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bsk_pkg.sv"

// The invalidate command is not part of this release, so the translator's
// epoch and invalidate links have no reader yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bsk_attn_top.sv" -match "*epoch*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bsk_attn_top.sv" -match "*inv_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bsk_attn_top.sv" -match "*fence*"

// Interface fields carried for the survivor monitor, fault records and
// checkers rather than for the receiving unit
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
