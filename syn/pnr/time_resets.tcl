# The constraints time the resets only in a placed block, where their buffer
# trees exist. Read the flow's copy of them again before the clock tree, so
# that every later step and report times the resets as well.
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
