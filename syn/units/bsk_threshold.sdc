# ============================================================================
# bsk_threshold.sdc : feed-through budget of the threshold
# ============================================================================

# No data input reaches an output through logic alone, so every port keeps
# the register-side budget
