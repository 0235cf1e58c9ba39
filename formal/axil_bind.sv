// =============================================================================
// axil_bind.sv : AXI4-Lite properties bound into prt_axil_regs
// =============================================================================

bind prt_axil_regs prt_axil_regs_props u_axil_props (.*);
