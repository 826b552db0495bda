module wbl_l2_resp_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] s5_w6_mask,
    input wire [3:0] s5_rd_mask,
    input wire [3:0] s5_wr_mask,
    input wire       m_push_valid,
    input wire       m_push_two,
    input wire       s5_amo_valid,
    input wire       s5_amo_fill,
    input wire       s5_wbb_valid,
    input wire [2:0] s5_wbb_tenant,
    input wire       amo_wbb_valid,
    input wire       s6_rsp_valid,
    input wire       s6_amo_valid,
    input wire       amo_write,
    input wire       amo_rsp_valid,
    input wire       amo_ram,
    input wire [7:0] amo_write_set,
    input wire [3:0] amo_write_way,
    input wire [1:0] amo_write_sector,
    input wire       port_amo,
    input wire [7:0] port_addr,
    input wire [15:0] sector_way,
    input wire [3:0] sector_on,
    input wire       push_valid,
    input wire       push_amo,
    input wire [2:0] push_tenant,
    input wire [2:0] amo_result_tenant,
    input wire       rsp_amo
);

  logic s6_write;
  logic s6_wbb_valid;
  logic [2:0] s6_wbb_tenant;

  always @(posedge clk) s6_write <= rst_n && (|s5_w6_mask);
  always @(posedge clk) s6_wbb_valid <= rst_n && s5_wbb_valid;
  always @(posedge clk) s6_wbb_tenant <= s5_wbb_tenant;

  // a store's write in s6 has the data rams alone
  a_store_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) s6_write |-> (s5_rd_mask == 4'd0) && (s5_wr_mask == 4'd0))
  else $error("data ram access in s5 under a store write in s6");

  // an atomic is answered and written back exactly four cycles after its read data
  a_amo_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s6_amo_valid |-> ##4 amo_rsp_valid)
  else $error("atomic result missing four cycles after its read");

  a_amo_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_write |-> !s6_write && (s5_rd_mask == 4'd0) && (s5_wr_mask == 4'd0))
  else $error("data ram access beside an atomic write-back");

  // the registered ram port foresees the atomic's write slot and its place
  a_port_amo_slot :
  assert property (@(posedge clk) disable iff (!rst_n) port_amo == (amo_rsp_valid && amo_ram))
  else $error("registered ram port missed the atomic write slot");

  a_port_amo_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_write |-> (port_addr == amo_write_set) && (sector_on == (4'd1 << amo_write_sector)) &&
          (sector_way[4*amo_write_sector+:4] == amo_write_way))
  else $error("registered ram port names another place than the atomic write");

  a_amo_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) amo_rsp_valid |-> !s6_rsp_valid)
  else $error("atomic answer and a pipeline answer in one slot");

  // an atomic reads its sector, unless it runs on fill data carried down the pipeline
  a_amo_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5_amo_valid |-> (s5_amo_fill ? (s5_rd_mask == 4'd0) : (s5_rd_mask != 4'd0)))
  else $error("atomic read does not match its data source");

  a_amo_wbb_alone :
  assert property (@(posedge clk) disable iff (!rst_n) amo_wbb_valid |-> !s6_wbb_valid)
  else $error("atomic write-back push beside a pipeline push");

  // the registered push and answer selects match the result of the alu
  a_push_foreseen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid == (s6_wbb_valid || amo_wbb_valid)) && (push_amo == amo_wbb_valid) &&
          (rsp_amo == amo_rsp_valid))
  else $error("registered push or answer select differs from the alu result");

  a_push_tenant :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> (push_tenant == (amo_wbb_valid ? amo_result_tenant : s6_wbb_tenant)))
  else $error("registered push tenant differs from the pushed entry");

  // the atomic unit holds one element's fields from its read to its result
  a_amo_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) s6_amo_valid |=> !s6_amo_valid [* 3])
  else $error("atomic read while the previous atomic is in the alu");

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_push_valid) && (!m_push_valid || !$isunknown(m_push_two)))
  else $error("unknown egress push");

endmodule

bind wbl_l2_resp wbl_l2_resp_chk u_wbl_l2_resp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s5_w6_mask  (s5_w6_mask),
    .s5_rd_mask  (s5_rd_mask),
    .s5_wr_mask  (s5_wr_mask),
    .m_push_valid(m_push_valid),
    .m_push_two  (m_push_two),
    .s5_amo_valid (s5_amo_valid),
    .s5_amo_fill  (s5_amo_fill),
    .s5_wbb_valid (s5_wbb_valid),
    .s5_wbb_tenant(s5_wbb_tenant),
    .amo_wbb_valid(u_amo.result_valid && u_amo.wbb_reg),
    .s6_rsp_valid (s6_rsp_valid),
    .s6_amo_valid (s6_amo_valid),
    .amo_write    (amo_write),
    .amo_rsp_valid(u_amo.result_valid),
    .amo_ram      (u_amo.ram_reg),
    .amo_write_set(amo_write_set),
    .amo_write_way(amo_write_way),
    .amo_write_sector(amo_write_sector),
    .port_amo     (sector_amo_reg[0]),
    .port_addr    (port_addr_reg[0]),
    .sector_way   (sector_way_reg),
    .sector_on    (sector_on_reg),
    .push_valid   (push_valid_reg),
    .push_amo     (push_amo_reg),
    .push_tenant  (push_tenant_reg),
    .amo_result_tenant(u_amo.result_tag[u_amo.TAG_W-`WBL_ATAG_W-1-:`WBL_TENANT_W]),
    .rsp_amo      (rsp_amo_reg)
);
