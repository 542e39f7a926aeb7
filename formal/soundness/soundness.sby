# ============================================================================
# soundness.sby : pruning soundness at H = 4, 4-bit keys, 8 tokens
# ============================================================================

[tasks]
margin           pdr
lane0            lanes  induction
lane9            lanes  induction
lane18           lanes  induction
lane27           lanes  induction
lanes_max        maxtree induction
threshold        thr    induction
loader           ldr    induction
lanes_cover      lanes  cover
threshold_cover  thr    cover
loader_cover     ldr    cover
lanes_max_bmc    maxtree bmc
filter           sbf    bmc
filter_cover     sbf    cover
loader_bmc       ldr    bmc

[options]
pdr: mode prove
induction: mode prove
induction: depth 1
ldr: timeout 3600
cover: mode cover
bmc: mode bmc
lanes_max_bmc: depth 12
loader_bmc: depth 24
sbf: depth 16
lanes_cover: depth 16
threshold_cover: depth 12
loader_cover: depth 30

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
margin: read_slang --top bsk_margin_fv bsk_pkg.sv bsk_margin_fv.sv
margin: prep -top bsk_margin_fv
lane0: read_slang --top bsk_lane_bound_fv -G LANE=0 bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_lane_bound_fv.sv
lane9: read_slang --top bsk_lane_bound_fv -G LANE=9 bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_lane_bound_fv.sv
lane18: read_slang --top bsk_lane_bound_fv -G LANE=18 bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_lane_bound_fv.sv
lane27: read_slang --top bsk_lane_bound_fv -G LANE=27 bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_lane_bound_fv.sv
lanes_cover: read_slang --top bsk_lane_bound_fv -G LANE=0 bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_lane_bound_fv.sv
lanes: prep -top bsk_lane_bound_fv
lanes: memory_map
lanes: opt -fast
maxtree: read_slang --top bsk_lane_max_fv bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_lane_max_fv.sv
maxtree: prep -top bsk_lane_max_fv
maxtree: memory_map
maxtree: opt -fast
thr: read_slang --top bsk_threshold_ind_fv bsk_pkg.sv bsk_job_if.sv bsk_lb_if.sv bsk_tile_ctrl_if.sv bsk_ram_1r1w.sv bsk_threshold.sv bsk_threshold_ind_fv.sv
thr: prep -top bsk_threshold_ind_fv
thr: memory_map
thr: opt -fast
loader: read_slang --top bsk_query_loader_fv bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_query_if.sv bsk_query_loader.sv bsk_query_loader_fv.sv
loader_cover: read_slang --top bsk_query_loader_fv bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_query_if.sv bsk_query_loader.sv bsk_query_loader_fv.sv
loader_bmc: read_slang --top bsk_query_loader_fv -G INVARIANTS=0 bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_query_if.sv bsk_query_loader.sv bsk_query_loader_fv.sv
ldr: prep -top bsk_query_loader_fv
sbf: read_slang --top bsk_sb_filter_fv bsk_pkg.sv bsk_job_if.sv bsk_sb_port_if.sv bsk_slot_if.sv bsk_retire_if.sv bsk_tile_ctrl_if.sv bsk_surv_if.sv bsk_ram_1r1w.sv bsk_sb_slot_pool.sv bsk_scoreboard.sv bsk_sb_filter_fv.sv
sbf: prep -top bsk_sb_filter_fv
sbf: memory_map
sbf: opt -fast

[files]
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_rd_if.sv
rtl/if/bsk_query_if.sv
rtl/if/bsk_key_beat_if.sv
rtl/if/bsk_sb_port_if.sv
rtl/if/bsk_lb_if.sv
rtl/if/bsk_beat_result_if.sv
rtl/if/bsk_tile_ctrl_if.sv
rtl/if/bsk_slot_if.sv
rtl/if/bsk_retire_if.sv
rtl/if/bsk_surv_if.sv
rtl/sb/bsk_sb_slot_pool.sv
rtl/sb/bsk_scoreboard.sv
rtl/lane/bsk_lane_tree.sv
rtl/lane/bsk_lane_array.sv
rtl/common/bsk_ram_1r1w.sv
rtl/lane/bsk_threshold.sv
rtl/lane/bsk_query_loader.sv
formal/soundness/bsk_margin_fv.sv
formal/soundness/bsk_lane_bound_fv.sv
formal/soundness/bsk_lane_max_fv.sv
formal/soundness/bsk_threshold_ind_fv.sv
formal/soundness/bsk_query_loader_fv.sv
formal/soundness/bsk_sb_filter_fv.sv
