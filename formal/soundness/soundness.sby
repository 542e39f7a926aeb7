# ============================================================================
# soundness.sby : pruning soundness at H = 4, 4-bit keys, 8 tokens
# ============================================================================

[tasks]
lanes
lanes_narrow
threshold
loader
lanes_cover      lanes      cover
threshold_cover  threshold  cover
loader_cover     loader     cover

[options]
lanes: mode bmc
lanes: depth 16
lanes_narrow: mode bmc
lanes_narrow: depth 16
threshold: mode bmc
threshold: depth 20
loader: mode bmc
loader: depth 20
cover: mode cover
lanes_cover: depth 16
threshold_cover: depth 20
loader_cover: depth 20

[engines]
lanes: smtbmc yices
lanes_narrow: smtbmc yices
threshold: smtbmc bitwuzla
loader: smtbmc bitwuzla

[script]
lanes: read_slang --top bsk_soundness_fv bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_soundness_fv.sv
lanes: prep -top bsk_soundness_fv
lanes: memory_map
lanes: opt -fast
lanes_narrow: read_slang --top bsk_soundness_fv -G Q_RANGE_W=5 bsk_pkg.sv bsk_job_if.sv bsk_query_if.sv bsk_key_beat_if.sv bsk_sb_port_if.sv bsk_lb_if.sv bsk_beat_result_if.sv bsk_lane_tree.sv bsk_lane_array.sv bsk_soundness_fv.sv
lanes_narrow: prep -top bsk_soundness_fv
lanes_narrow: memory_map
lanes_narrow: opt -fast
threshold: read_slang --top bsk_threshold_fv -G CHECK_ETA=0 bsk_pkg.sv bsk_job_if.sv bsk_lb_if.sv bsk_tile_ctrl_if.sv bsk_threshold.sv bsk_threshold_fv.sv
threshold: prep -top bsk_threshold_fv
threshold: memory_map
threshold: opt -fast
loader: read_slang --top bsk_query_loader_fv bsk_pkg.sv bsk_job_if.sv bsk_rd_if.sv bsk_query_if.sv bsk_query_loader.sv bsk_query_loader_fv.sv
loader: prep -top bsk_query_loader_fv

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
rtl/lane/bsk_lane_tree.sv
rtl/lane/bsk_lane_array.sv
rtl/lane/bsk_threshold.sv
rtl/lane/bsk_query_loader.sv
formal/soundness/bsk_soundness_fv.sv
formal/soundness/bsk_threshold_fv.sv
formal/soundness/bsk_query_loader_fv.sv
