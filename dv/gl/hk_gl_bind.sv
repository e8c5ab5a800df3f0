// ============================================================================
// hk_gl_bind.sv  Netlist shadow bound into the RTL top
// ============================================================================

bind hk_top hk_gl_shadow #(.IO_ID_W(IO_ID_W)) u_gl_shadow (.*);
