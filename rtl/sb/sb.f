rtl/sb/bsk_sb_slot_pool.sv
rtl/sb/bsk_scoreboard.sv
