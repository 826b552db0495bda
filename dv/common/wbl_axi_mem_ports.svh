`ifndef WBL_AXI_MEM_PORTS_SVH
`define WBL_AXI_MEM_PORTS_SVH

// the net of a whole port, redefined around an instance that takes one lane of a wider bus
`define WBL_AXI_MEM_NET(name) name

// wbl_axi_mem port map onto the nets <prefix>awvalid to <prefix>rlast
`define WBL_AXI_MEM_PORTS(prefix) \
      .clk          (clk), \
      .rst_n        (rst_n), \
      .s_axi_awvalid(`WBL_AXI_MEM_NET(prefix``awvalid)), \
      .s_axi_awready(`WBL_AXI_MEM_NET(prefix``awready)), \
      .s_axi_awid   (`WBL_AXI_MEM_NET(prefix``awid)), \
      .s_axi_awaddr (`WBL_AXI_MEM_NET(prefix``awaddr)), \
      .s_axi_awlen  (`WBL_AXI_MEM_NET(prefix``awlen)), \
      .s_axi_awsize (`WBL_AXI_MEM_NET(prefix``awsize)), \
      .s_axi_awburst(`WBL_AXI_MEM_NET(prefix``awburst)), \
      .s_axi_awcache(`WBL_AXI_MEM_NET(prefix``awcache)), \
      .s_axi_awprot (`WBL_AXI_MEM_NET(prefix``awprot)), \
      .s_axi_wvalid (`WBL_AXI_MEM_NET(prefix``wvalid)), \
      .s_axi_wready (`WBL_AXI_MEM_NET(prefix``wready)), \
      .s_axi_wdata  (`WBL_AXI_MEM_NET(prefix``wdata)), \
      .s_axi_wstrb  (`WBL_AXI_MEM_NET(prefix``wstrb)), \
      .s_axi_wlast  (`WBL_AXI_MEM_NET(prefix``wlast)), \
      .s_axi_bvalid (`WBL_AXI_MEM_NET(prefix``bvalid)), \
      .s_axi_bready (`WBL_AXI_MEM_NET(prefix``bready)), \
      .s_axi_bid    (`WBL_AXI_MEM_NET(prefix``bid)), \
      .s_axi_bresp  (`WBL_AXI_MEM_NET(prefix``bresp)), \
      .s_axi_arvalid(`WBL_AXI_MEM_NET(prefix``arvalid)), \
      .s_axi_arready(`WBL_AXI_MEM_NET(prefix``arready)), \
      .s_axi_arid   (`WBL_AXI_MEM_NET(prefix``arid)), \
      .s_axi_araddr (`WBL_AXI_MEM_NET(prefix``araddr)), \
      .s_axi_arlen  (`WBL_AXI_MEM_NET(prefix``arlen)), \
      .s_axi_arsize (`WBL_AXI_MEM_NET(prefix``arsize)), \
      .s_axi_arburst(`WBL_AXI_MEM_NET(prefix``arburst)), \
      .s_axi_arcache(`WBL_AXI_MEM_NET(prefix``arcache)), \
      .s_axi_arprot (`WBL_AXI_MEM_NET(prefix``arprot)), \
      .s_axi_rvalid (`WBL_AXI_MEM_NET(prefix``rvalid)), \
      .s_axi_rready (`WBL_AXI_MEM_NET(prefix``rready)), \
      .s_axi_rid    (`WBL_AXI_MEM_NET(prefix``rid)), \
      .s_axi_rdata  (`WBL_AXI_MEM_NET(prefix``rdata)), \
      .s_axi_rresp  (`WBL_AXI_MEM_NET(prefix``rresp)), \
      .s_axi_rlast  (`WBL_AXI_MEM_NET(prefix``rlast))

`endif
