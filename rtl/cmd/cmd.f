// ============================================================================
// cmd.f : command processor sources
// ============================================================================
rtl/cmd/bsk_csr.sv
rtl/cmd/bsk_queue_arb.sv
rtl/cmd/bsk_queue_ctrl.sv
rtl/cmd/bsk_desc_fetch.sv
rtl/cmd/bsk_dispatch.sv
rtl/cmd/bsk_fault_ring.sv
rtl/cmd/bsk_rec_writer.sv
rtl/cmd/bsk_perf.sv
rtl/cmd/bsk_cmd_proc.sv
