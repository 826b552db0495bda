+incdir+rtl/include
rtl/l2mem/wbl_wbb_space.v
rtl/l2mem/wbl_wbb_track.v
rtl/l2mem/wbl_wbb.v
rtl/l2mem/wbl_axi_issue.v
rtl/l2mem/wbl_tag_fill_queue.v
rtl/l2mem/wbl_axi_mgr.v
rtl/l2mem/wbl_tag_ops.v
rtl/l2mem/wbl_tag_history.v
rtl/l2mem/wbl_tag_joins.v
rtl/l2mem/wbl_tag_lookup.v
rtl/l2mem/wbl_tag_fetch.v
rtl/l2mem/wbl_tag_clean.v
rtl/l2mem/wbl_tag_scrub.v
rtl/l2mem/wbl_tag_victim.v
rtl/l2mem/wbl_tag_alloc.v
rtl/l2mem/wbl_tag_store.v
rtl/l2mem/wbl_tag_done.v
rtl/l2mem/wbl_tag_state.v
rtl/l2mem/wbl_tag_cache.v
rtl/l2mem/wbl_l2_mem.v
