# ============================================================================
# pnr_align.tcl  Port clock follows the clock tree
# ============================================================================

# Sourced after each step loads its design. The flow's own variable for this
# was not seen by the router under the stock scripts, so the command is given.
align_virtual_clocks -follow
