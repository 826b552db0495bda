module wbl_l2_mem_chk (
    input wire         clk,
    input wire         rst_n,
    input wire [  7:0] m_wbb_space_ok,
    input wire         s_wbb_reserve_valid,
    input wire [  2:0] s_wbb_reserve_tenant,
    input wire         s_rd_valid,
    input wire         s_rd_ready,
    input wire [  1:0] s_rd_halves,
    input wire         m_fill_valid,
    input wire         m_fill_half,
    input wire         m_fill_last,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [  7:0] m_axi_awid,
    input wire [ 36:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [511:0] m_axi_wdata,
    input wire [ 63:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire [  7:0] m_axi_bid,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [  7:0] m_axi_arid,
    input wire [ 36:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready,
    input wire [  7:0] m_axi_rid,
    input wire         m_axi_rlast
);

  // handshakes: valid held until ready, payload stable while waiting
  wbl_handshake_chk #(
      .WIDTH(8 + 37 + 8 + 3 + 2)
  ) u_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  wbl_handshake_chk #(
      .WIDTH(512 + 64 + 1)
  ) u_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  wbl_handshake_chk #(
      .WIDTH(8 + 37 + 8 + 3 + 2)
  ) u_ar_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst})
  );

  // bursts of one or two 64 B beats that stay inside their 128 B line
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && m_axi_awlen <= 8'd1
      && (m_axi_awlen == 8'd0 || m_axi_awaddr[6:0] == 7'd0) && m_axi_awaddr[5:0] == 6'd0)
  else $error("bad write burst");

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arlen <= 8'd1
      && (m_axi_arlen == 8'd0 || m_axi_araddr[6:0] == 7'd0) && m_axi_araddr[5:0] == 6'd0)
  else $error("bad read burst");

  // rready and bready never wait once reset is over
  reg [1:0] since_reset;
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 2'd0;
    end else if (since_reset != 2'd3) begin
      since_reset <= since_reset + 2'd1;
    end
  end

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == 2'd3 |-> m_axi_rready)
  else $error("rready low");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == 2'd3 |-> m_axi_bready)
  else $error("bready low");

  // no valid or ready from the second cycle of reset
  reg in_reset_reg = 1'b0;
  always @(posedge clk) in_reset_reg <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_reg |-> !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_arvalid && !m_axi_rready && !m_axi_bready)
  else $error("axi active in reset");

  // pipeline side of the contract
  a_reserve_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wbb_reserve_valid |-> m_wbb_space_ok[s_wbb_reserve_tenant])
  else $error("reserve without space");

  a_read_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_valid && s_rd_ready |-> s_rd_halves != 2'b00)
  else $error("line read without halves");

  a_fill_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_fill_valid && m_fill_half |-> m_fill_last)
  else $error("half 1 fill not last");

  // wlast on the last beat of each burst, in address order; one outstanding burst per id,
  // except the per-tenant system write ids
  integer aw_lens     [    $];
  integer w_lens      [    $];
  integer w_count = 0;
  bit     read_busy   [0:255];
  bit     write_busy  [0:255];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_count = 0;
      for (int k = 0; k < 256; k++) begin
        read_busy[k]  = 1'b0;
        write_busy[k] = 1'b0;
      end
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        // w may run ahead of its address
        if (w_lens.size() > 0) begin
          if (w_lens[0] != int'(m_axi_awlen))
            $error("w burst of %0d beats for awlen %0d", w_lens[0] + 1, m_axi_awlen);
          void'(w_lens.pop_front());
        end else begin
          aw_lens.push_back(int'(m_axi_awlen));
        end
        if (!m_axi_awid[7]) begin
          if (write_busy[m_axi_awid]) $error("write id %h reused while outstanding", m_axi_awid);
          write_busy[m_axi_awid] = 1'b1;
        end
      end
      if (m_axi_bvalid && m_axi_bready && !m_axi_bid[7]) begin
        if (!write_busy[m_axi_bid]) $error("write response for idle id %h", m_axi_bid);
        write_busy[m_axi_bid] = 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (read_busy[m_axi_arid]) $error("read id %h reused while outstanding", m_axi_arid);
        read_busy[m_axi_arid] = 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        if (!read_busy[m_axi_rid]) $error("read data for idle id %h", m_axi_rid);
        read_busy[m_axi_rid] = 1'b0;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_lens.size() > 0) begin
          if (m_axi_wlast != (w_count == aw_lens[0])) $error("wlast on beat %0d", w_count);
        end
        if (m_axi_wlast) begin
          if (aw_lens.size() > 0) void'(aw_lens.pop_front());
          else w_lens.push_back(w_count);
          w_count = 0;
        end else begin
          w_count++;
        end
      end
    end
  end

endmodule

bind wbl_l2_mem wbl_l2_mem_chk u_wbl_l2_mem_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_wbb_space_ok      (m_wbb_space_ok),
    .s_wbb_reserve_valid (s_wbb_reserve_valid),
    .s_wbb_reserve_tenant(s_wbb_reserve_tenant),
    .s_rd_valid          (s_rd_valid),
    .s_rd_ready          (s_rd_ready),
    .s_rd_halves         (s_rd_halves),
    .m_fill_valid        (m_fill_valid),
    .m_fill_half         (m_fill_half),
    .m_fill_last         (m_fill_last),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rlast         (m_axi_rlast)
);
