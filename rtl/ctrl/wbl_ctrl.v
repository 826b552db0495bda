`include "wbl_defs.vh"

module wbl_ctrl (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // apb4 slave
    input  wire                                      s_apb_psel,
    input  wire                                      s_apb_penable,
    input  wire                                      s_apb_pwrite,
    input  wire [                              11:0] s_apb_paddr,
    input  wire [                              31:0] s_apb_pwdata,
    input  wire [                               3:0] s_apb_pstrb,
    input  wire [                               2:0] s_apb_pprot,
    output wire                                      s_apb_pready,
    output wire [                              31:0] s_apb_prdata,
    output wire                                      s_apb_pslverr,
    // l1 fault records
    input  wire [                   `WBL_NUM_SM-1:0] s_fault_valid,
    output wire [                   `WBL_NUM_SM-1:0] s_fault_ready,
    input  wire [  `WBL_NUM_SM*`WBL_FAULT_REC_W-1:0] s_fault_rec,
    // configuration
    output wire [               `WBL_AXI_ADDR_W-1:0] cfg_tag_base,
    output wire [   `WBL_NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode,
    output wire [   `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_base,
    output wire [   `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_limit,
    output wire [  `WBL_NUM_TENANT*`WBL_WAYS_L2-1:0] cfg_way_mask,
    output wire [ `WBL_NUM_TENANT*`WBL_WEIGHT_W-1:0] cfg_weight,
    output wire [  `WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,
    output wire [               `WBL_NUM_TENANT-1:0] cfg_tenant_hold,
    input  wire [   `WBL_NUM_SM*`WBL_NUM_TENANT-1:0] l1_tenant_idle,
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] slice_tenant_idle,
    // maintenance
    output wire                                      m_maint_start,
    output wire                                      m_maint_op,
    output wire [                `WBL_MAINT_SEL_W-1:0] m_maint_select,
    output wire [                 `WBL_TENANT_W-1:0] m_maint_tenant,
    output wire [                   `WBL_LINE_W-1:0] m_maint_base,
    output wire [                   `WBL_LINE_W-1:0] m_maint_limit,
    output wire [                 `WBL_WEIGHT_W-1:0] cfg_maint_weight,
    input  wire [                `WBL_NUM_SLICE-1:0] s_maint_done,
    // slice events
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] hit_event,
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] miss_event,
    input  wire [                `WBL_NUM_SLICE-1:0] error_valid,
    input  wire [`WBL_NUM_SLICE*`WBL_AXI_ADDR_W-1:0] error_addr,
    // interrupts
    output wire [               `WBL_NUM_TENANT-1:0] irq_fault,
    output wire                                      irq_error
);

  wire                                      fq_read_valid;
  wire                                      fq_read_ready;
  wire [                 `WBL_TENANT_W-1:0] fq_read_tenant;
  wire                                      fq_data_valid;
  wire                                      fq_data_empty;
  wire [`WBL_FAULT_REC_W-`WBL_TENANT_W-1:0] fq_data_rec;
  wire                                      fq_pop_valid;
  wire                                      fq_pop_ready;
  wire [                 `WBL_TENANT_W-1:0] fq_pop_tenant;
  wire [               `WBL_NUM_TENANT-1:0] fq_clear;
  wire [             `WBL_NUM_TENANT*6-1:0] fq_count;
  wire [            `WBL_NUM_TENANT*16-1:0] fq_overflow;
  wire [               `WBL_NUM_TENANT-1:0] fault_event;

  wbl_tenant_mgr u_tenant_mgr (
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
      .m_maint_start    (m_maint_start),
      .m_maint_op       (m_maint_op),
      .m_maint_select   (m_maint_select),
      .m_maint_tenant   (m_maint_tenant),
      .m_maint_base     (m_maint_base),
      .m_maint_limit    (m_maint_limit),
      .cfg_maint_weight  (cfg_maint_weight),
      .s_maint_done     (s_maint_done),
      .hit_event        (hit_event),
      .miss_event       (miss_event),
      .fault_event      (fault_event),
      .error_valid      (error_valid),
      .error_addr       (error_addr),
      .irq_error        (irq_error),
      .m_fq_read_valid  (fq_read_valid),
      .m_fq_read_ready  (fq_read_ready),
      .m_fq_read_tenant (fq_read_tenant),
      .s_fq_data_valid  (fq_data_valid),
      .s_fq_data_empty  (fq_data_empty),
      .s_fq_data_rec    (fq_data_rec),
      .m_fq_pop_valid   (fq_pop_valid),
      .m_fq_pop_ready   (fq_pop_ready),
      .m_fq_pop_tenant  (fq_pop_tenant),
      .m_fq_clear       (fq_clear),
      .fq_count         (fq_count),
      .fq_overflow      (fq_overflow)
  );

  wbl_fault_unit u_fault_unit (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_fault_valid (s_fault_valid),
      .s_fault_ready (s_fault_ready),
      .s_fault_rec   (s_fault_rec),
      .s_read_valid  (fq_read_valid),
      .s_read_ready  (fq_read_ready),
      .s_read_tenant (fq_read_tenant),
      .m_data_valid  (fq_data_valid),
      .m_data_empty  (fq_data_empty),
      .m_data_rec    (fq_data_rec),
      .s_pop_valid   (fq_pop_valid),
      .s_pop_ready   (fq_pop_ready),
      .s_pop_tenant  (fq_pop_tenant),
      .s_clear       (fq_clear),
      .queue_count   (fq_count),
      .overflow_count(fq_overflow),
      .fault_event   (fault_event),
      .irq_fault     (irq_fault)
  );

endmodule
