`include "wbl_defs.vh"

module wbl_top (
    input  wire                             clk,
    input  wire                             rst_n,

    // sm request, one per sm
    input  wire [16-1:0]                    s_sm_req_valid,
    output wire [16-1:0]                    s_sm_req_ready,
    input  wire [16*`WBL_ID_W-1:0]          s_sm_req_id,
    input  wire [16*`WBL_WARP_W-1:0]        s_sm_req_warp,
    input  wire [16*`WBL_TENANT_W-1:0]      s_sm_req_tenant,
    input  wire [16*`WBL_OP_W-1:0]          s_sm_req_op,
    input  wire [16*`WBL_SEM_W-1:0]         s_sm_req_sem,
    input  wire [16*`WBL_SCOPE_W-1:0]       s_sm_req_scope,
    input  wire [16*`WBL_AMO_W-1:0]         s_sm_req_amo_op,
    input  wire [16-1:0]                    s_sm_req_amo_wide,
    input  wire [16*`WBL_LINE_W-1:0]        s_sm_req_line,
    input  wire [16*4-1:0]                  s_sm_req_sectors,
    input  wire [16*128-1:0]                s_sm_req_be,
    input  wire [16*1024-1:0]               s_sm_req_data,
    input  wire [16*`WBL_ATAG_W-1:0]        s_sm_req_ptag,

    // sm response, no ready
    output wire [16-1:0]                    m_sm_rsp_valid,
    output wire [16*`WBL_ID_W-1:0]          m_sm_rsp_id,
    output wire [16*`WBL_WARP_W-1:0]        m_sm_rsp_warp,
    output wire [16*`WBL_STATUS_W-1:0]      m_sm_rsp_status,
    output wire [16*4-1:0]                  m_sm_rsp_sectors,
    output wire [16*1024-1:0]               m_sm_rsp_data,
    output wire [16*16-1:0]                 m_sm_rsp_atags,
    output wire [16*`WBL_ADDR_W-1:0]        m_sm_rsp_fault_addr,
    output wire [16*`WBL_SCOPE_W-1:0]       m_sm_rsp_fault_scope,
    output wire [16*`WBL_ATAG_W-1:0]        m_sm_rsp_fault_ptag,
    output wire [16*`WBL_ATAG_W-1:0]        m_sm_rsp_fault_atag,

    // axi4 manager, one per slice, channel-local addresses
    output wire [8-1:0]                     m_axi_awvalid,
    input  wire [8-1:0]                     m_axi_awready,
    output wire [8*`WBL_AXI_ID_W-1:0]       m_axi_awid,
    output wire [8*`WBL_AXI_ADDR_W-1:0]     m_axi_awaddr,
    output wire [8*8-1:0]                   m_axi_awlen,
    output wire [8*3-1:0]                   m_axi_awsize,
    output wire [8*2-1:0]                   m_axi_awburst,
    output wire [8*4-1:0]                   m_axi_awcache,
    output wire [8*3-1:0]                   m_axi_awprot,
    output wire [8-1:0]                     m_axi_wvalid,
    input  wire [8-1:0]                     m_axi_wready,
    output wire [8*512-1:0]                 m_axi_wdata,
    output wire [8*64-1:0]                  m_axi_wstrb,
    output wire [8-1:0]                     m_axi_wlast,
    input  wire [8-1:0]                     m_axi_bvalid,
    output wire [8-1:0]                     m_axi_bready,
    input  wire [8*`WBL_AXI_ID_W-1:0]       m_axi_bid,
    input  wire [8*2-1:0]                   m_axi_bresp,
    output wire [8-1:0]                     m_axi_arvalid,
    input  wire [8-1:0]                     m_axi_arready,
    output wire [8*`WBL_AXI_ID_W-1:0]       m_axi_arid,
    output wire [8*`WBL_AXI_ADDR_W-1:0]     m_axi_araddr,
    output wire [8*8-1:0]                   m_axi_arlen,
    output wire [8*3-1:0]                   m_axi_arsize,
    output wire [8*2-1:0]                   m_axi_arburst,
    output wire [8*4-1:0]                   m_axi_arcache,
    output wire [8*3-1:0]                   m_axi_arprot,
    input  wire [8-1:0]                     m_axi_rvalid,
    output wire [8-1:0]                     m_axi_rready,
    input  wire [8*`WBL_AXI_ID_W-1:0]       m_axi_rid,
    input  wire [8*512-1:0]                 m_axi_rdata,
    input  wire [8*2-1:0]                   m_axi_rresp,
    input  wire [8-1:0]                     m_axi_rlast,

    // host probe
    input  wire                             s_probe_req_valid,
    output wire                             s_probe_req_ready,
    input  wire [`WBL_PROBE_ID_W-1:0]       s_probe_req_id,
    input  wire [`WBL_LINE_W-1:0]           s_probe_req_line,
    output wire                             m_probe_rsp_valid,
    input  wire                             m_probe_rsp_ready,
    output wire [`WBL_PROBE_ID_W-1:0]       m_probe_rsp_id,
    output wire [`WBL_STATUS_W-1:0]         m_probe_rsp_status,

    // apb4 registers
    input  wire                             s_apb_psel,
    input  wire                             s_apb_penable,
    input  wire                             s_apb_pwrite,
    input  wire [11:0]                      s_apb_paddr,
    input  wire [31:0]                      s_apb_pwdata,
    input  wire [3:0]                       s_apb_pstrb,
    input  wire [2:0]                       s_apb_pprot,
    output wire                             s_apb_pready,
    output wire [31:0]                      s_apb_prdata,
    output wire                             s_apb_pslverr,

    // interrupts
    output wire [8-1:0]                     irq_fault,
    output wire                             irq_error
);

  localparam NUM_SM = `WBL_NUM_SM;
  localparam NUM_SLICE = `WBL_NUM_SLICE;
  localparam NUM_TENANT = `WBL_NUM_TENANT;
  localparam REQ_FLIT_W = `WBL_REQ_FLIT_W;
  localparam RSP_FLIT_W = `WBL_RSP_FLIT_W;
  localparam FAULT_REC_W = `WBL_FAULT_REC_W;

  // configuration
  wire [`WBL_AXI_ADDR_W-1:0] cfg_tag_base;
  wire [NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode;
  wire [NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_base;
  wire [NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_limit;
  wire [NUM_TENANT*`WBL_WAYS_L2-1:0] cfg_way_mask;
  wire [NUM_TENANT*`WBL_WEIGHT_W-1:0] cfg_weight;
  wire [NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota;
  wire [NUM_TENANT-1:0] cfg_tenant_hold;
  wire [`WBL_WEIGHT_W-1:0] cfg_maint_weight;

  // maintenance command
  wire maint_start;
  wire maint_op;
  wire [`WBL_MAINT_SEL_W-1:0] maint_select;
  wire [`WBL_TENANT_W-1:0] maint_tenant;
  wire [`WBL_LINE_W-1:0] maint_base;
  wire [`WBL_LINE_W-1:0] maint_limit;
  wire [NUM_SLICE-1:0] maint_done;

  // l1 to request crossbar
  wire [NUM_SM-1:0] l1_xreq_valid;
  wire [NUM_SM-1:0] l1_xreq_ready;
  wire [NUM_SM*REQ_FLIT_W-1:0] l1_xreq_flit;

  // response crossbar to l1
  wire [NUM_SM-1:0] l1_xrsp_valid;
  wire [NUM_SM*RSP_FLIT_W-1:0] l1_xrsp_flit;

  // l1 fault records
  wire [NUM_SM-1:0] l1_fault_valid;
  wire [NUM_SM-1:0] l1_fault_ready;
  wire [NUM_SM*FAULT_REC_W-1:0] l1_fault_rec;
  wire [NUM_SM*NUM_TENANT-1:0] l1_tenant_idle;

  // request crossbar to slices
  wire [NUM_SLICE-1:0] slice_req_valid;
  wire [NUM_SLICE*REQ_FLIT_W-1:0] slice_req_flit;
  wire [NUM_SLICE-1:0] slice_credit_valid;
  wire [NUM_SLICE*`WBL_TENANT_W-1:0] slice_credit_tenant;
  wire [NUM_SLICE*2-1:0] slice_credit_count;

  // slices to response crossbar
  wire [NUM_SLICE*NUM_SM-1:0] egress_nonempty;
  wire [NUM_SLICE*NUM_SM-1:0] egress_multiple;
  wire [NUM_SLICE-1:0] egress_grant_valid;
  wire [NUM_SLICE*`WBL_SM_W-1:0] egress_grant_dst;
  wire [NUM_SLICE-1:0] egress_flit_valid;
  wire [NUM_SLICE*RSP_FLIT_W-1:0] egress_flit;

  // slice status
  wire [NUM_SLICE-1:0] slice_ready;
  wire [NUM_SLICE*NUM_TENANT-1:0] slice_tenant_idle;
  wire [NUM_SLICE*NUM_TENANT-1:0] slice_hit_event;
  wire [NUM_SLICE*NUM_TENANT-1:0] slice_miss_event;
  wire [NUM_SLICE-1:0] slice_error_valid;
  wire [NUM_SLICE*`WBL_AXI_ADDR_W-1:0] slice_error_addr;

  // host probe
  wire [NUM_SLICE-1:0] slice_probe_valid;
  wire [NUM_SLICE-1:0] slice_probe_ready;
  wire [NUM_SLICE*`WBL_PROBE_ID_W-1:0] slice_probe_id;
  wire [NUM_SLICE*`WBL_LOCAL_LINE_W-1:0] slice_probe_local;
  wire [NUM_SLICE-1:0] slice_probe_done_valid;
  wire [NUM_SLICE-1:0] slice_probe_done_ready;
  wire [NUM_SLICE*`WBL_PROBE_ID_W-1:0] slice_probe_done_id;
  wire [NUM_SLICE*`WBL_STATUS_W-1:0] slice_probe_done_status;

  wire all_slices_ready = &slice_ready;

  // l1 caches
  genvar sm;
  generate
    for (sm = 0; sm < NUM_SM; sm = sm + 1) begin : g_l1
      localparam [`WBL_SM_W-1:0] SM_INDEX = sm;

      wbl_l1 u_l1 (
          .clk               (clk),
          .rst_n             (rst_n),
          .enable            (all_slices_ready),
          .cfg_sm_index      (SM_INDEX),
          .s_req_valid       (s_sm_req_valid[sm]),
          .s_req_ready       (s_sm_req_ready[sm]),
          .s_req_id          (s_sm_req_id[sm*`WBL_ID_W+:`WBL_ID_W]),
          .s_req_warp        (s_sm_req_warp[sm*`WBL_WARP_W+:`WBL_WARP_W]),
          .s_req_tenant      (s_sm_req_tenant[sm*`WBL_TENANT_W+:`WBL_TENANT_W]),
          .s_req_op          (s_sm_req_op[sm*`WBL_OP_W+:`WBL_OP_W]),
          .s_req_sem         (s_sm_req_sem[sm*`WBL_SEM_W+:`WBL_SEM_W]),
          .s_req_scope       (s_sm_req_scope[sm*`WBL_SCOPE_W+:`WBL_SCOPE_W]),
          .s_req_amo_op      (s_sm_req_amo_op[sm*`WBL_AMO_W+:`WBL_AMO_W]),
          .s_req_amo_wide    (s_sm_req_amo_wide[sm]),
          .s_req_line        (s_sm_req_line[sm*`WBL_LINE_W+:`WBL_LINE_W]),
          .s_req_sectors     (s_sm_req_sectors[sm*4+:4]),
          .s_req_be          (s_sm_req_be[sm*128+:128]),
          .s_req_data        (s_sm_req_data[sm*1024+:1024]),
          .s_req_ptag        (s_sm_req_ptag[sm*`WBL_ATAG_W+:`WBL_ATAG_W]),
          .m_rsp_valid       (m_sm_rsp_valid[sm]),
          .m_rsp_id          (m_sm_rsp_id[sm*`WBL_ID_W+:`WBL_ID_W]),
          .m_rsp_warp        (m_sm_rsp_warp[sm*`WBL_WARP_W+:`WBL_WARP_W]),
          .m_rsp_status      (m_sm_rsp_status[sm*`WBL_STATUS_W+:`WBL_STATUS_W]),
          .m_rsp_sectors     (m_sm_rsp_sectors[sm*4+:4]),
          .m_rsp_data        (m_sm_rsp_data[sm*1024+:1024]),
          .m_rsp_atags       (m_sm_rsp_atags[sm*16+:16]),
          .m_rsp_fault_addr  (m_sm_rsp_fault_addr[sm*`WBL_ADDR_W+:`WBL_ADDR_W]),
          .m_rsp_fault_scope (m_sm_rsp_fault_scope[sm*`WBL_SCOPE_W+:`WBL_SCOPE_W]),
          .m_rsp_fault_ptag  (m_sm_rsp_fault_ptag[sm*`WBL_ATAG_W+:`WBL_ATAG_W]),
          .m_rsp_fault_atag  (m_sm_rsp_fault_atag[sm*`WBL_ATAG_W+:`WBL_ATAG_W]),
          .m_xreq_valid      (l1_xreq_valid[sm]),
          .m_xreq_ready      (l1_xreq_ready[sm]),
          .m_xreq_flit       (l1_xreq_flit[sm*REQ_FLIT_W+:REQ_FLIT_W]),
          .s_xrsp_valid      (l1_xrsp_valid[sm]),
          .s_xrsp_flit       (l1_xrsp_flit[sm*RSP_FLIT_W+:RSP_FLIT_W]),
          .m_fault_valid     (l1_fault_valid[sm]),
          .m_fault_ready     (l1_fault_ready[sm]),
          .m_fault_rec       (l1_fault_rec[sm*FAULT_REC_W+:FAULT_REC_W]),
          .cfg_check_mode    (cfg_check_mode),
          .cfg_tenant_hold   (cfg_tenant_hold),
          .tenant_idle       (l1_tenant_idle[sm*NUM_TENANT+:NUM_TENANT])
      );
    end
  endgenerate

  // request crossbar
  wbl_xbar_req u_xbar_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_flit_valid  (l1_xreq_valid),
      .s_flit_ready  (l1_xreq_ready),
      .s_flit        (l1_xreq_flit),
      .m_flit_valid  (slice_req_valid),
      .m_flit        (slice_req_flit),
      .s_credit_valid (slice_credit_valid),
      .s_credit_tenant(slice_credit_tenant),
      .s_credit_count (slice_credit_count),
      .cfg_weight    (cfg_weight)
  );

  // response crossbar
  wbl_xbar_rsp u_xbar_rsp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_egress_nonempty   (egress_nonempty),
      .s_egress_multiple   (egress_multiple),
      .m_egress_grant_valid(egress_grant_valid),
      .m_egress_grant_dst  (egress_grant_dst),
      .s_egress_flit_valid (egress_flit_valid),
      .s_egress_flit       (egress_flit),
      .m_flit_valid        (l1_xrsp_valid),
      .m_flit              (l1_xrsp_flit)
  );

  // l2 slices
  genvar sl;
  generate
    for (sl = 0; sl < NUM_SLICE; sl = sl + 1) begin : g_slice
      localparam [`WBL_SLICE_W-1:0] SLICE_INDEX = sl;

      wbl_slice u_slice (
          .clk                 (clk),
          .rst_n               (rst_n),
          .cfg_slice_index     (SLICE_INDEX),
          .ready               (slice_ready[sl]),
          .s_req_flit_valid    (slice_req_valid[sl]),
          .s_req_flit          (slice_req_flit[sl*REQ_FLIT_W+:REQ_FLIT_W]),
          .m_req_credit_valid  (slice_credit_valid[sl]),
          .m_req_credit_tenant (slice_credit_tenant[sl*`WBL_TENANT_W+:`WBL_TENANT_W]),
          .m_req_credit_count  (slice_credit_count[sl*2+:2]),
          .m_egress_nonempty   (egress_nonempty[sl*NUM_SM+:NUM_SM]),
          .m_egress_multiple   (egress_multiple[sl*NUM_SM+:NUM_SM]),
          .s_egress_grant_valid(egress_grant_valid[sl]),
          .s_egress_grant_dst  (egress_grant_dst[sl*`WBL_SM_W+:`WBL_SM_W]),
          .m_egress_flit_valid (egress_flit_valid[sl]),
          .m_egress_flit       (egress_flit[sl*RSP_FLIT_W+:RSP_FLIT_W]),
          .m_axi_awvalid       (m_axi_awvalid[sl]),
          .m_axi_awready       (m_axi_awready[sl]),
          .m_axi_awid          (m_axi_awid[sl*`WBL_AXI_ID_W+:`WBL_AXI_ID_W]),
          .m_axi_awaddr        (m_axi_awaddr[sl*`WBL_AXI_ADDR_W+:`WBL_AXI_ADDR_W]),
          .m_axi_awlen         (m_axi_awlen[sl*8+:8]),
          .m_axi_awsize        (m_axi_awsize[sl*3+:3]),
          .m_axi_awburst       (m_axi_awburst[sl*2+:2]),
          .m_axi_awcache       (m_axi_awcache[sl*4+:4]),
          .m_axi_awprot        (m_axi_awprot[sl*3+:3]),
          .m_axi_wvalid        (m_axi_wvalid[sl]),
          .m_axi_wready        (m_axi_wready[sl]),
          .m_axi_wdata         (m_axi_wdata[sl*512+:512]),
          .m_axi_wstrb         (m_axi_wstrb[sl*64+:64]),
          .m_axi_wlast         (m_axi_wlast[sl]),
          .m_axi_bvalid        (m_axi_bvalid[sl]),
          .m_axi_bready        (m_axi_bready[sl]),
          .m_axi_bid           (m_axi_bid[sl*`WBL_AXI_ID_W+:`WBL_AXI_ID_W]),
          .m_axi_bresp         (m_axi_bresp[sl*2+:2]),
          .m_axi_arvalid       (m_axi_arvalid[sl]),
          .m_axi_arready       (m_axi_arready[sl]),
          .m_axi_arid          (m_axi_arid[sl*`WBL_AXI_ID_W+:`WBL_AXI_ID_W]),
          .m_axi_araddr        (m_axi_araddr[sl*`WBL_AXI_ADDR_W+:`WBL_AXI_ADDR_W]),
          .m_axi_arlen         (m_axi_arlen[sl*8+:8]),
          .m_axi_arsize        (m_axi_arsize[sl*3+:3]),
          .m_axi_arburst       (m_axi_arburst[sl*2+:2]),
          .m_axi_arcache       (m_axi_arcache[sl*4+:4]),
          .m_axi_arprot        (m_axi_arprot[sl*3+:3]),
          .m_axi_rvalid        (m_axi_rvalid[sl]),
          .m_axi_rready        (m_axi_rready[sl]),
          .m_axi_rid           (m_axi_rid[sl*`WBL_AXI_ID_W+:`WBL_AXI_ID_W]),
          .m_axi_rdata         (m_axi_rdata[sl*512+:512]),
          .m_axi_rresp         (m_axi_rresp[sl*2+:2]),
          .m_axi_rlast         (m_axi_rlast[sl]),
          .cfg_tag_base        (cfg_tag_base),
          .cfg_check_mode      (cfg_check_mode),
          .cfg_sys_base        (cfg_sys_base),
          .cfg_sys_limit       (cfg_sys_limit),
          .cfg_way_mask        (cfg_way_mask),
          .cfg_weight          (cfg_weight),
          .cfg_quota           (cfg_quota),
          .cfg_maint_weight     (cfg_maint_weight),
          .s_maint_start       (maint_start),
          .s_maint_op          (maint_op),
          .s_maint_select      (maint_select),
          .s_maint_tenant      (maint_tenant),
          .s_maint_base        (maint_base),
          .s_maint_limit       (maint_limit),
          .m_maint_done        (maint_done[sl]),
          .tenant_idle         (slice_tenant_idle[sl*NUM_TENANT+:NUM_TENANT]),
          .hit_event           (slice_hit_event[sl*NUM_TENANT+:NUM_TENANT]),
          .miss_event          (slice_miss_event[sl*NUM_TENANT+:NUM_TENANT]),
          .m_error_valid       (slice_error_valid[sl]),
          .m_error_addr        (slice_error_addr[sl*`WBL_AXI_ADDR_W+:`WBL_AXI_ADDR_W]),
          .s_probe_valid       (slice_probe_valid[sl]),
          .s_probe_ready       (slice_probe_ready[sl]),
          .s_probe_id          (slice_probe_id[sl*`WBL_PROBE_ID_W+:`WBL_PROBE_ID_W]),
          .s_probe_local       (slice_probe_local[sl*`WBL_LOCAL_LINE_W+:`WBL_LOCAL_LINE_W]),
          .m_probe_done_valid  (slice_probe_done_valid[sl]),
          .m_probe_done_ready  (slice_probe_done_ready[sl]),
          .m_probe_done_id     (slice_probe_done_id[sl*`WBL_PROBE_ID_W+:`WBL_PROBE_ID_W]),
          .m_probe_done_status (slice_probe_done_status[sl*`WBL_STATUS_W+:`WBL_STATUS_W])
      );
    end
  endgenerate

  // tenant manager and fault unit
  wbl_ctrl u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_fault_valid    (l1_fault_valid),
      .s_fault_ready    (l1_fault_ready),
      .s_fault_rec      (l1_fault_rec),
      .cfg_tag_base     (cfg_tag_base),
      .cfg_check_mode   (cfg_check_mode),
      .cfg_sys_base     (cfg_sys_base),
      .cfg_sys_limit    (cfg_sys_limit),
      .cfg_way_mask     (cfg_way_mask),
      .cfg_weight       (cfg_weight),
      .cfg_quota        (cfg_quota),
      .cfg_tenant_hold  (cfg_tenant_hold),
      .l1_tenant_idle   (l1_tenant_idle),
      .slice_tenant_idle(slice_tenant_idle),
      .m_maint_start    (maint_start),
      .m_maint_op       (maint_op),
      .m_maint_select   (maint_select),
      .m_maint_tenant   (maint_tenant),
      .m_maint_base     (maint_base),
      .m_maint_limit    (maint_limit),
      .cfg_maint_weight  (cfg_maint_weight),
      .s_maint_done     (maint_done),
      .hit_event        (slice_hit_event),
      .miss_event       (slice_miss_event),
      .error_valid      (slice_error_valid),
      .error_addr       (slice_error_addr),
      .irq_fault        (irq_fault),
      .irq_error        (irq_error)
  );

  wbl_probe_router u_probe_router (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (all_slices_ready),
      .s_probe_req_valid (s_probe_req_valid),
      .s_probe_req_ready (s_probe_req_ready),
      .s_probe_req_id    (s_probe_req_id),
      .s_probe_req_line  (s_probe_req_line),
      .m_probe_rsp_valid (m_probe_rsp_valid),
      .m_probe_rsp_ready (m_probe_rsp_ready),
      .m_probe_rsp_id    (m_probe_rsp_id),
      .m_probe_rsp_status(m_probe_rsp_status),
      .m_slice_valid     (slice_probe_valid),
      .s_slice_ready     (slice_probe_ready),
      .m_slice_id        (slice_probe_id),
      .m_slice_local     (slice_probe_local),
      .s_done_valid      (slice_probe_done_valid),
      .m_done_ready      (slice_probe_done_ready),
      .s_done_id         (slice_probe_done_id),
      .s_done_status     (slice_probe_done_status)
  );

endmodule
