// ============================================================================
// tb.f : writeback unit testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_acc_if.sv
rtl/if/bsk_rec_if.sv
rtl/if/bsk_wb_done_if.sv
rtl/if/bsk_fault_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/wb/bsk_wb_normalize.sv
rtl/wb/bsk_wb_slice.sv
rtl/wb/bsk_wb_resp.sv
rtl/wb/bsk_writeback.sv
dv/chk/bsk_writeback_chk.sv
dv/unit/writeback/tb_writeback_env.sv
dv/unit/writeback/tb_writeback.sv
