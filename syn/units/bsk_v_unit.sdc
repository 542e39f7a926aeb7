# ============================================================================
# bsk_v_unit.sdc : feed-through budget of the V unit
# ============================================================================

# No data input reaches an output through logic alone, so every port keeps
# the register-side budget
