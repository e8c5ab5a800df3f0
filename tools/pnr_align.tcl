# ============================================================================
# pnr_align.tcl  Port clock follows the tree at each corner
# ============================================================================

# Sourced after each step loads its design. syn/pnr_modes.tcl gives every
# corner its own mode, and the port clock then takes the arrival of clk at
# the registers in each mode apart.
source [file join $::env(HK_SYN_DIR) pnr_modes.tcl]
align_virtual_clocks -follow
