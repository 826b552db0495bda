module wbl_probe_router_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       enable,
    input wire       s_probe_req_valid,
    input wire       s_probe_req_ready,
    input wire       m_probe_rsp_valid,
    input wire       m_probe_rsp_ready,
    input wire [7:0] m_probe_rsp_id,
    input wire [1:0] m_probe_rsp_status,
    input wire [7:0] m_slice_valid,
    input wire [7:0] s_slice_ready,
    input wire [63:0] m_slice_id,
    input wire [239:0] m_slice_local,
    input wire [7:0] s_done_valid,
    input wire [7:0] m_done_ready,
    input wire       port_held
);

  wbl_handshake_chk #(
      .WIDTH(10)
  ) u_rsp_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_probe_rsp_valid),
      .ready(m_probe_rsp_ready),
      .data ({m_probe_rsp_id, m_probe_rsp_status})
  );

  // every response answers a probe taken at the host port
  int open_probes;
  always @(posedge clk) begin
    if (!rst_n) begin
      open_probes <= 0;
    end else begin
      open_probes <= open_probes + int'(s_probe_req_valid && s_probe_req_ready) -
          int'(m_probe_rsp_valid && m_probe_rsp_ready);
    end
  end

  a_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_probes >= 0 && open_probes <= 65)
  else $error("probe responses out of balance (%0d open)", open_probes);

  // the port stops only for a probe whose slice has all four router places taken
  a_port_stops_for_full_slice :
  assert property (@(posedge clk) disable iff (!rst_n) enable && !s_probe_req_ready |-> port_held)
  else $error("probe port stopped while the waiting probe's slice has a free place");

  a_ready_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) s_probe_req_ready |-> enable)
  else $error("probe port ready before the slices");

  // every slice has its own handshake
  genvar s;
  generate
    for (s = 0; s < 8; s = s + 1) begin : g_slice
      wbl_handshake_chk #(
          .WIDTH(38)
      ) u_slice_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(m_slice_valid[s]),
          .ready(s_slice_ready[s]),
          .data ({m_slice_id[s*8+:8], m_slice_local[s*30+:30]})
      );
    end
  endgenerate

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_done_ready) && ((m_done_ready & ~s_done_valid) == 8'd0))
  else $error("probe answer taken from a slice that offers none, or from two");

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n) m_probe_rsp_valid |-> m_probe_rsp_status == 2'd0 || m_probe_rsp_status == 2'd2)
  else $error("probe response status %0d", m_probe_rsp_status);

endmodule

bind wbl_probe_router wbl_probe_router_chk u_wbl_probe_router_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .enable            (enable),
    .s_probe_req_valid (s_probe_req_valid),
    .s_probe_req_ready (s_probe_req_ready),
    .m_probe_rsp_valid (m_probe_rsp_valid),
    .m_probe_rsp_ready (m_probe_rsp_ready),
    .m_probe_rsp_id    (m_probe_rsp_id),
    .m_probe_rsp_status(m_probe_rsp_status),
    .m_slice_valid     (m_slice_valid),
    .s_slice_ready     (s_slice_ready),
    .m_slice_id        (m_slice_id),
    .m_slice_local     (m_slice_local),
    .s_done_valid      (s_done_valid),
    .m_done_ready      (m_done_ready),
    .port_held         (req_valid_reg && !place_ready[req_slice_reg])
);
