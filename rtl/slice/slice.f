+incdir+rtl/include
+incdir+rtl/slice
rtl/slice/wbl_l2_tags.v
rtl/slice/wbl_l2_data.v
rtl/slice/wbl_l2_mshr_pick.v
rtl/slice/wbl_l2_mshr_drain.v
rtl/slice/wbl_l2_mshr_fill.v
rtl/slice/wbl_l2_mshr_query.v
rtl/slice/wbl_l2_mshr_alloc.v
rtl/slice/wbl_l2_mshr_targets.v
rtl/slice/wbl_l2_mshr_reads.v
rtl/slice/wbl_l2_mshr_tenants.v
rtl/slice/wbl_l2_mshr.v
rtl/slice/wbl_l2_pipe_front.v
rtl/slice/wbl_l2_commit_entry.v
rtl/slice/wbl_l2_commit_pick.v
rtl/slice/wbl_l2_commit_drain.v
rtl/slice/wbl_l2_commit_amo.v
rtl/slice/wbl_l2_commit.v
rtl/slice/wbl_l2_wake.v
rtl/slice/wbl_l2_amo_slots.v
rtl/slice/wbl_l2_amo.v
rtl/slice/wbl_l2_resp.v
rtl/slice/wbl_l2_sys.v
rtl/slice/wbl_l2_sys_markers.v
rtl/slice/wbl_slice_maint.v
rtl/slice/wbl_slice_probe.v
rtl/slice/wbl_l2_lookup.v
rtl/slice/wbl_l2_back.v
rtl/slice/wbl_l2_pipeline.v
rtl/slice/wbl_slice.v
