`include "wbl_defs.vh"

module wbl_l1_chk (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        enable,
    input wire                        s_req_valid,
    input wire                        s_req_ready,
    input wire [       `WBL_ID_W-1:0] s_req_id,
    input wire [   `WBL_TENANT_W-1:0] s_req_tenant,
    input wire                        m_rsp_valid,
    input wire [       `WBL_ID_W-1:0] m_rsp_id,
    input wire                        m_xreq_valid,
    input wire                        m_xreq_ready,
    input wire [ `WBL_REQ_FLIT_W-1:0] m_xreq_flit,
    input wire                        s_xrsp_valid,
    input wire [ `WBL_RSP_FLIT_W-1:0] s_xrsp_flit,
    input wire                        m_fault_valid,
    input wire                        m_fault_ready,
    input wire [`WBL_FAULT_REC_W-1:0] m_fault_rec,
    input wire [ `WBL_NUM_TENANT-1:0] cfg_tenant_hold,
    input wire [ `WBL_NUM_TENANT-1:0] tenant_idle,
    input wire [   `WBL_TENANT_W-1:0] tenant_reg,
    input wire                        stall,
    input wire                        flash,
    input wire                        tag_rd_en,
    input wire                        tag_wr_en,
    input wire                        commit_valid,
    input wire [                 3:0] commit_present,
    input wire                        install_waits,
    input wire                        data_rd_en,
    input wire                        data_wr_en,
    input wire [                31:0] ent_valid,
    input wire [                31:0] ent_open,
    input wire [                31:0] ent_stale,
    input wire [                31:0] ent_idle,
    input wire [  32*`WBL_LINE_W-1:0] ent_line,
    input wire                        alloc_valid,
    input wire [                 4:0] alloc_entry,
    input wire                        merge_valid,
    input wire [                 3:0] merge_sectors,
    input wire                        copy_valid,
    input wire                        push_valid,
    input wire                        queue_ready,
    input wire [                31:0] ack_busy,
    input wire [                31:0] ack_done,
    input wire [                15:0] mark_wait,
    input wire                        mark_go,
    input wire                        acquire_taken,
    input wire                        acquire_done,
    input wire                        switch_tenant
);

  localparam LINE_W = `WBL_LINE_W;

  // request and response ports
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready)
  else $error("request port ready in reset");

  a_ready_enable :
  assert property (@(posedge clk) !enable |-> !s_req_ready)
  else $error("request port ready while enable is low");

  a_no_response_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_rsp_valid && !m_xreq_valid && !m_fault_valid)
  else $error("output valid right after reset");

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_rsp_valid
  ) && !$isunknown(
      s_req_ready
  ))
  else $error("response valid or request ready unknown");

  wbl_handshake_chk #(
      .WIDTH(`WBL_REQ_FLIT_W)
  ) u_xreq_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_xreq_valid),
      .ready(m_xreq_ready),
      .data (m_xreq_flit)
  );

  wbl_handshake_chk #(
      .WIDTH(`WBL_FAULT_REC_W)
  ) u_fault_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_fault_valid),
      .ready(m_fault_ready),
      .data (m_fault_rec)
  );

  // one response per request, counted per id because ids may repeat
  int unsigned id_open[256];
  int unsigned open_total;
  wire accept = s_req_valid && s_req_ready;
  wire rsp_orphan = m_rsp_valid && (id_open[m_rsp_id] == 0);
  wire rsp_counted = m_rsp_valid && !rsp_orphan;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 256; k++) id_open[k] <= 0;
      open_total <= 0;
    end else begin
      if (rsp_counted) id_open[m_rsp_id] <= id_open[m_rsp_id] - 1;
      if (accept) begin
        id_open[s_req_id] <= id_open[s_req_id] + 1 - int'(rsp_counted && (m_rsp_id == s_req_id));
      end
      open_total <= open_total + int'(accept) - int'(rsp_counted);
    end
  end

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_orphan)
  else $error("response for id %0d that has no request outstanding", m_rsp_id);

  // a switch waits until every request has been answered
  a_switch_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_tenant |-> (open_total == int'(rsp_counted)))
  else $error("tenant switch with %0d requests unanswered", open_total);

  // two-flit stores travel back to back
  wire first_half_sent = m_xreq_valid && m_xreq_ready && m_xreq_flit[`WBL_RQ_TWO] &&
      !m_xreq_flit[`WBL_RQ_HALF];

  a_store_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_half_sent |=> m_xreq_valid && m_xreq_flit[`WBL_RQ_TWO] && m_xreq_flit[`WBL_RQ_HALF] &&
      (m_xreq_flit[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB] == $past(
      m_xreq_flit[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB]
  )))
  else $error("second store flit not next");

  // no new request of a held tenant
  wire new_flit = m_xreq_valid && !(m_xreq_flit[`WBL_RQ_TWO] && m_xreq_flit[`WBL_RQ_HALF]);
  reg  shown_reg;
  reg  held_reg;

  always @(posedge clk) begin
    shown_reg <= rst_n && m_xreq_valid && !m_xreq_ready;
    held_reg  <= cfg_tenant_hold[tenant_reg];
  end

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) new_flit && !shown_reg |-> !held_reg)
  else $error("request flit launched while its tenant is held");

  // only the current tenant can be busy
  a_idle_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tenant_idle | (`WBL_NUM_TENANT'(1) << tenant_reg)) == {`WBL_NUM_TENANT{1'b1}})
  else $error("a tenant other than the current one is not idle");

  a_switch_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_tenant |-> (ent_valid == 32'd0) && (ack_busy == 32'd0) && !m_fault_valid)
  else $error("tenant switch before the l1 drained");

  // fills and acknowledgments always land in a reserved place
  wire [6:0] rsp_rid = s_xrsp_flit[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB];
  wire fill_lost = s_xrsp_valid && (rsp_rid[6:5] == 2'b00) &&
      !(ent_valid[rsp_rid[4:0]] && !ent_idle[rsp_rid[4:0]]);
  wire ack_lost = s_xrsp_valid && (rsp_rid[6:5] == 2'b01) &&
      !(ack_busy[rsp_rid[4:0]] && !ack_done[rsp_rid[4:0]]);

  a_fill_sinks :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_lost)
  else $error("fill flit for entry %0d with nothing pending", rsp_rid[4:0]);

  wire mark_lost = s_xrsp_valid && (rsp_rid[6:5] == 2'b10) &&
      !(!rsp_rid[4] && mark_wait[rsp_rid[3:0]]);

  a_ack_sinks :
  assert property (@(posedge clk) disable iff (!rst_n) !ack_lost && (rsp_rid[6:5] != 2'b11 || !s_xrsp_valid))
  else $error("acknowledgment for slot %0d with no write", rsp_rid[4:0]);

  a_marker_sinks :
  assert property (@(posedge clk) disable iff (!rst_n) !mark_lost)
  else $error("marker acknowledgment from slice %0d with no marker", rsp_rid[2:0]);

  // an answered system acquire is held until its eight markers are acknowledged
  a_acquire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acquire_taken |-> acquire_done)
  else $error("system acquire answered before its markers were acknowledged");

  // a marker is injected only into an empty first stage, while its release waits at the port
  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mark_go |-> !(s_req_valid && s_req_ready))
  else $error("marker injected in the cycle of a request");

  // one live entry per line
  logic dup_open;

  always @(*) begin
    dup_open = 1'b0;
    for (int i = 0; i < 32; i++) begin
      for (int j = i + 1; j < 32; j++) begin
        if (ent_open[i] && ent_open[j] && ent_line[i*LINE_W+:LINE_W] == ent_line[j*LINE_W+:LINE_W]) begin
          dup_open = 1'b1;
        end
      end
    end
  end

  a_one_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_open)
  else $error("two live miss entries for one line");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !ent_valid[alloc_entry])
  else $error("entry %0d allocated while in use", alloc_entry);

  a_flash_stales :
  assert property (@(posedge clk) disable iff (!rst_n) flash |=> ((ent_valid & ~ent_stale) == 32'd0))
  else $error("live entry left after a flash invalidate");

  // array ports
  a_tag_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_rd_en && tag_wr_en))
  else $error("tag array read and written in one cycle");

  // installs write their tag word ahead of their valid row, so check that a line never shows
  // in two ways
  a_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> $onehot0(commit_present))
  else $error("line present in two ways");

  a_data_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(data_rd_en && data_wr_en))
  else $error("data array read and written in one cycle");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_ready)
  else $error("outgoing queue overflow");

  // the fault unit drains a record within sixteen cycles, so a stall is short
  a_stall_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) stall [* 20] |-> 1'b0)
  else $error("pipeline stalled for twenty cycles");

  c_flash_fill :
  cover property (@(posedge clk) disable iff (!rst_n) flash && s_xrsp_valid && (rsp_rid[6:5] == 2'b00));
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall);
  cp_install_holds_request :
  cover property (@(posedge clk) disable iff (!rst_n) install_waits);
  cp_merge_new_sectors :
  cover property (@(posedge clk) disable iff (!rst_n) merge_valid && (merge_sectors != 4'd0));
  cp_write_stales_live_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      (ent_valid & $past(ent_valid) & ent_stale & ~$past(ent_stale) & ~ent_idle) != 32'd0);
  cp_flash_live_entry :
  cover property (@(posedge clk) disable iff (!rst_n) flash && (ent_valid != 32'd0));
  cp_fill_stale_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_xrsp_valid && (rsp_rid[6:5] == 2'b00) && ent_stale[rsp_rid[4:0]]);
  cp_entries_full :
  cover property (@(posedge clk) disable iff (!rst_n) ent_valid == 32'hffff_ffff);
  cp_switch_waits_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_req_valid && (s_req_tenant != tenant_reg) && m_fault_valid);
  cp_apply_holds_request :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cfg_tenant_hold != '0) && s_req_valid && !s_req_ready);
  c_partial_copy :
  cover property (@(posedge clk) disable iff (!rst_n) copy_valid);
  c_switch :
  cover property (@(posedge clk) disable iff (!rst_n) switch_tenant);

endmodule

bind wbl_l1 wbl_l1_chk u_wbl_l1_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (enable),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req_id       (s_req_id),
    .s_req_tenant   (s_req_tenant),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_id       (m_rsp_id),
    .m_xreq_valid   (m_xreq_valid),
    .m_xreq_ready   (m_xreq_ready),
    .m_xreq_flit    (m_xreq_flit),
    .s_xrsp_valid   (s_xrsp_valid),
    .s_xrsp_flit    (s_xrsp_flit),
    .m_fault_valid  (m_fault_valid),
    .m_fault_ready  (m_fault_ready),
    .m_fault_rec    (m_fault_rec),
    .cfg_tenant_hold(cfg_tenant_hold),
    .tenant_idle    (tenant_idle),
    .tenant_reg     (tenant_reg),
    .stall          (u_lookup.stall),
    .flash          (flash),
    .tag_rd_en      (u_lookup.tag_rd_en),
    .tag_wr_en      (tag_wr_en),
    .commit_valid   (u_lookup.u_pipe.p3_valid_reg && !u_lookup.u_pipe.u_commit.is_install),
    .commit_present (u_lookup.u_pipe.u_commit.present),
    .install_waits  (u_lookup.inst_want && u_lookup.s_req_valid && u_lookup.tenant_ok),
    .data_rd_en     (u_lookup.data_rd_en),
    .data_wr_en     (u_lookup.data_wr_en),
    .ent_valid      (ent_valid),
    .ent_open       (ent_open),
    .ent_stale      (ent_stale),
    .ent_idle       (u_return.ent_idle),
    .ent_line       (ent_line),
    .alloc_valid    (alloc_valid),
    .alloc_entry    (alloc_entry),
    .merge_valid    (merge_valid),
    .merge_sectors  (merge_sectors),
    .copy_valid     (copy_valid),
    .push_valid     (push_valid),
    .queue_ready    (u_out.queue_ready),
    .ack_busy       (u_return.u_rsp.u_ack.busy_reg),
    .ack_done       (u_return.u_rsp.u_ack.done_reg),
    .mark_wait      ({u_scope.u_acquire_marks.wait_reg, u_scope.u_port_marks.wait_reg}),
    .mark_go        (mark_go),
    .acquire_taken  (acquire_taken),
    .acquire_done   (acquire_done),
    .switch_tenant  (switch_tenant)
);
