rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_rd_if.sv
rtl/if/bsk_fault_if.sv
rtl/if/bsk_job_err_if.sv
rtl/if/bsk_rec_if.sv
rtl/if/bsk_wb_done_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/cmd/bsk_csr.sv
rtl/cmd/bsk_queue_arb.sv
rtl/cmd/bsk_queue_ctrl.sv
rtl/cmd/bsk_desc_fetch.sv
rtl/cmd/bsk_dispatch.sv
rtl/cmd/bsk_fault_ring.sv
rtl/cmd/bsk_rec_writer.sv
rtl/cmd/bsk_perf.sv
rtl/cmd/bsk_cmd_proc.sv
dv/chk/bsk_cmd_proc_chk.sv
dv/unit/cmd_proc/tb_cmd_proc_bench.sv
dv/unit/cmd_proc/tb_cmd_proc.sv
