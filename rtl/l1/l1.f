+incdir+rtl/include
rtl/l1/wbl_l1_tags.v
rtl/l1/wbl_l1_data.v
rtl/l1/wbl_l1_decode.v
rtl/l1/wbl_l1_hit_stage.v
rtl/l1/wbl_l1_hit_delay.v
rtl/l1/wbl_l1_tag_check.v
rtl/l1/wbl_l1_commit.v
rtl/l1/wbl_l1_pipe.v
rtl/l1/wbl_l1_lbuf.v
rtl/l1/wbl_l1_miss.v
rtl/l1/wbl_l1_free.v
rtl/l1/wbl_l1_tgt.v
rtl/l1/wbl_l1_ack.v
rtl/l1/wbl_l1_marks.v
rtl/l1/wbl_l1_scope.v
rtl/l1/wbl_l1_queue.v
rtl/l1/wbl_l1_out.v
rtl/l1/wbl_l1_rsp.v
rtl/l1/wbl_l1_return.v
rtl/l1/wbl_l1_lookup.v
rtl/l1/wbl_l1.v
