# ============================================================================
# bsk_scoreboard.sdc : feed-through budget of the scoreboard
# ============================================================================

# No data input reaches an output through logic alone, so every port keeps
# the register-side budget
