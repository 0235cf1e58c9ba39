// =============================================================================
// coarse_bind.sv : release and marker properties bound into prt_coarse
// =============================================================================

bind prt_coarse prt_coarse_props #(
    .TAG_COUNT_W(TAG_COUNT_W)
) u_coarse_props (
    .*,
    .release_info (tag_head.info),
    .release_empty(tag_head.empty)
);
