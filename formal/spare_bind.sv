// =============================================================================
// spare_bind.sv : spare-slot properties bound into prt_window
// =============================================================================

bind prt_window prt_spare_props u_spare_props (.*);
