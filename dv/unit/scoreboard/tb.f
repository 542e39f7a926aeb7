rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_sb_port_if.sv
rtl/if/bsk_slot_if.sv
rtl/if/bsk_retire_if.sv
rtl/if/bsk_tile_ctrl_if.sv
rtl/if/bsk_surv_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/sb/bsk_sb_slot_pool.sv
rtl/sb/bsk_scoreboard.sv
dv/chk/bsk_scoreboard_chk.sv
dv/unit/scoreboard/tb_scoreboard_bench.sv
dv/unit/scoreboard/tb_scoreboard.sv
