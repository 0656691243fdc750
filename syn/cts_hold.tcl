# =============================================================================
# cts_hold.tcl : hold repair of the unit ports behind the clock tree
# =============================================================================

# Every data input of a unit arrives 50 ps after the ideal clock at its port,
# while the flops behind it see the clock after the tree. Each input path
# therefore needs about the latency of the tree in delay cells, which is more
# than the default cap of the hold repair (a fifth of the cell count).
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose

detailed_placement
check_placement -verbose
