// ============================================================================
// bqt_cls_police_bind.sv
// Policer level reference check bound into both levels
// ============================================================================

bind bqt_cls_police_level bqt_cls_police_check #(
    .ENTRY_W  (ENTRY_W),
    .PROFILES (CFG.profiles),
    .PROFILE_W(PROFILE_INDEX_W)
) u_police_check (
    .result_committed(result[0]),
    .result_peak     (result[1]),
    .stage_profile   (s2_profile_index),
    .stage_elapsed   (s3_elapsed),
    .loop_committed  (s7_tokens[0]),
    .loop_peak       (s7_tokens[1]),
    .sw_profile      (sw_wdata.profile),
    .sw_stamp        (sw_wdata.stamp),
    .sw_peak         (sw_wdata.peak),
    .sw_committed    (sw_wdata.committed),
    .profile_adjust  (profile_wdata.adjust),
    .profile_pbs     (profile_wdata.pbs),
    .profile_cbs     (profile_wdata.cbs),
    .profile_pir     (profile_wdata.pir),
    .profile_cir     (profile_wdata.cir),
    .track_index     ('0),
    .*
);
