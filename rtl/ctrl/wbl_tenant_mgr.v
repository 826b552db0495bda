`include "wbl_defs.vh"

module wbl_tenant_mgr (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // apb4 slave
    input  wire                                      s_apb_psel,
    input  wire                                      s_apb_penable,
    input  wire                                      s_apb_pwrite,
    // registers are word aligned, so paddr[1:0] is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              11:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                              31:0] s_apb_pwdata,
    input  wire [                               3:0] s_apb_pstrb,
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                      s_apb_pready,
    output wire [                              31:0] s_apb_prdata,
    output wire                                      s_apb_pslverr,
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
    // events
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] hit_event,
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] miss_event,
    input  wire [               `WBL_NUM_TENANT-1:0] fault_event,
    input  wire [                `WBL_NUM_SLICE-1:0] error_valid,
    input  wire [`WBL_NUM_SLICE*`WBL_AXI_ADDR_W-1:0] error_addr,
    output wire                                      irq_error,
    // fault queue access
    output wire                                      m_fq_read_valid,
    input  wire                                      m_fq_read_ready,
    output wire [                 `WBL_TENANT_W-1:0] m_fq_read_tenant,
    input  wire                                      s_fq_data_valid,
    input  wire                                      s_fq_data_empty,
    input  wire [`WBL_FAULT_REC_W-`WBL_TENANT_W-1:0] s_fq_data_rec,
    output wire                                      m_fq_pop_valid,
    input  wire                                      m_fq_pop_ready,
    output wire [                 `WBL_TENANT_W-1:0] m_fq_pop_tenant,
    output wire [               `WBL_NUM_TENANT-1:0] m_fq_clear,
    input  wire [             `WBL_NUM_TENANT*6-1:0] fq_count,
    input  wire [            `WBL_NUM_TENANT*16-1:0] fq_overflow
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam SLICES = `WBL_NUM_SLICE;
  localparam MODE_W = `WBL_MODE_W;
  localparam LINE_W = `WBL_LINE_W;
  localparam WAYS = `WBL_WAYS_L2;
  localparam WEIGHT_W = `WBL_WEIGHT_W;
  localparam QUOTA_W = `WBL_QUOTA_W;
  localparam AXI_W = `WBL_AXI_ADDR_W;
  localparam TENANT_W = `WBL_TENANT_W;

  // identification
  localparam [31:0] BLOCK_ID = 32'h5742_4c32;
  localparam [31:0] BLOCK_VERSION = 32'h0001_0000;
  localparam [31:0] BLOCK_PARAMS = {8'd32, 8'd8, 8'd8, 8'd16};

  // global word offsets
  localparam [9:0] REG_ID = 10'h000;
  localparam [9:0] REG_VERSION = 10'h001;
  localparam [9:0] REG_PARAMS = 10'h002;
  localparam [9:0] REG_TAG_BASE_LO = 10'h004;
  localparam [9:0] REG_TAG_BASE_HI = 10'h005;
  localparam [9:0] REG_ERR_STATUS = 10'h008;
  localparam [9:0] REG_ERR_ADDR_LO = 10'h009;
  localparam [9:0] REG_ERR_ADDR_HI = 10'h00a;
  localparam [9:0] REG_FAULT_PENDING = 10'h00c;
  localparam [9:0] REG_APPLY = 10'h010;
  localparam [9:0] REG_APPLY_DONE = 10'h011;

  // per-tenant word offsets
  localparam [4:0] TR_CHECK_MODE = 5'd0;
  localparam [4:0] TR_SYS_BASE_LO = 5'd2;
  localparam [4:0] TR_SYS_BASE_HI = 5'd3;
  localparam [4:0] TR_SYS_LIMIT_LO = 5'd4;
  localparam [4:0] TR_SYS_LIMIT_HI = 5'd5;
  localparam [4:0] TR_WAY_MASK = 5'd8;
  localparam [4:0] TR_WEIGHT = 5'd9;
  localparam [4:0] TR_QUOTA = 5'd10;
  localparam [4:0] TR_HIT_LO = 5'd12;
  localparam [4:0] TR_HIT_HI = 5'd13;
  localparam [4:0] TR_MISS_LO = 5'd14;
  localparam [4:0] TR_MISS_HI = 5'd15;
  localparam [4:0] TR_FAULT_LO = 5'd16;
  localparam [4:0] TR_FAULT_HI = 5'd17;
  localparam [4:0] TR_FQ_STATUS = 5'd20;
  localparam [4:0] TR_FQ_OVERFLOW = 5'd21;
  localparam [4:0] TR_FQ_HEAD_ADDR_LO = 5'd22;
  localparam [4:0] TR_FQ_HEAD_ADDR_HI = 5'd23;
  localparam [4:0] TR_FQ_HEAD_INFO = 5'd24;
  localparam [4:0] TR_FQ_POP = 5'd25;
  localparam [4:0] TR_SHADOW_WAY_MASK = 5'd28;
  localparam [4:0] TR_SHADOW_WEIGHT = 5'd29;
  localparam [4:0] TR_SHADOW_QUOTA = 5'd30;

  // counter kinds
  localparam [1:0] KIND_HIT = 2'd0;
  localparam [1:0] KIND_MISS = 2'd1;
  localparam [1:0] KIND_FAULT = 2'd2;

  // apb states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ACCESS = 3'd1;
  localparam [2:0] ST_FQ_READ = 3'd2;
  localparam [2:0] ST_FQ_DATA = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;
  localparam [2:0] ST_FQ_POP = 3'd5;

  // field limits and reset values
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 8'd16;
  localparam [QUOTA_W-1:0] QUOTA_MIN = 7'd4;
  localparam [QUOTA_W-1:0] QUOTA_MAX = `WBL_QUOTA_MAX;
  localparam [MODE_W-1:0] MODE_RESERVED = 2'd3;

  integer s, t;

  // apb transfer
  reg  [               2:0] state_reg;
  reg  [               2:0] state_next;
  reg  [              11:2] addr_reg;
  reg                       write_reg;
  reg  [              31:0] wdata_reg;
  reg  [               3:0] strb_reg;
  reg  [              31:0] prdata_reg;
  reg  [              31:0] prdata_next;
  reg                       pslverr_reg;
  reg                       pslverr_next;

  // configuration registers
  reg  [         AXI_W-1:6] tag_base_reg;
  reg  [        MODE_W-1:0] mode_reg         [ 0:TENANTS-1];
  reg  [        LINE_W-1:0] sys_base_reg     [ 0:TENANTS-1];
  reg  [        LINE_W-1:0] sys_limit_reg    [ 0:TENANTS-1];
  reg  [          WAYS-1:0] way_mask_reg     [ 0:TENANTS-1];
  reg  [      WEIGHT_W-1:0] weight_reg       [ 0:TENANTS-1];
  reg  [       QUOTA_W-1:0] quota_reg        [ 0:TENANTS-1];
  reg  [          WAYS-1:0] shadow_way_reg   [ 0:TENANTS-1];
  reg  [      WEIGHT_W-1:0] shadow_weight_reg[ 0:TENANTS-1];
  reg  [       QUOTA_W-1:0] shadow_quota_reg [ 0:TENANTS-1];

  // shadow apply
  wire [       TENANTS-1:0] apply_start;
  wire [       TENANTS-1:0] apply_busy;
  wire [       TENANTS-1:0] apply_copy;
  reg  [       TENANTS-1:0] apply_done_reg;

  // write error status
  reg                       pick_valid_reg;
  reg                       pick_multi_reg;
  reg  [               2:0] pick_slice_reg;
  reg  [         AXI_W-1:0] pick_addr_reg;
  reg                       pick_valid;
  reg                       pick_multi;
  reg  [               2:0] pick_slice;
  reg  [         AXI_W-1:0] pick_addr;
  reg                       err_valid_reg;
  reg                       err_multi_reg;
  reg  [               2:0] err_slice_reg;
  reg  [         AXI_W-1:0] err_addr_reg;
  reg                       err_valid_kept;
  reg                       err_multi_kept;

  // event counters
  wire [              31:0] counter_word;
  wire [              31:0] snap_word;

  // access decode
  wire                      global_area;
  wire                      maint_area;
  wire [              31:0] maint_value;
  wire                      maint_mapped;
  wire                      tenant_area;
  wire [      TENANT_W-1:0] tenant;
  wire [               4:0] offset;
  wire [              31:0] strb_mask;
  reg                       mapped;
  reg                       fq_head;
  reg                       counter_lo;
  wire [               1:0] counter_kind;
  reg  [              31:0] read_value;
  wire [              31:0] merged;
  wire [               1:0] clear_bits;
  wire                      do_write;
  wire                      do_read;
  wire                      fq_pop;
  wire [               4:0] counter_index;
  reg  [              31:0] head_value;
  wire [       TENANTS-1:0] fq_pending;

  // apb setup phase capture
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && s_apb_psel && !s_apb_penable) begin
      addr_reg  <= s_apb_paddr[11:2];
      write_reg <= s_apb_pwrite;
      wdata_reg <= s_apb_pwdata;
      strb_reg  <= s_apb_pstrb;
    end
  end

  assign global_area   = (addr_reg[11:8] == 4'h0);
  assign maint_area    = (addr_reg[11:8] == 4'h1);
  assign tenant_area   = (addr_reg[11:10] == 2'b01);
  assign tenant        = addr_reg[9:7];
  assign offset        = addr_reg[6:2];
  assign strb_mask     = {{8{strb_reg[3]}}, {8{strb_reg[2]}}, {8{strb_reg[1]}}, {8{strb_reg[0]}}};
  assign merged        = (read_value & ~strb_mask) | (wdata_reg & strb_mask);
  assign clear_bits    = wdata_reg[1:0] & strb_mask[1:0];
  assign do_write      = (state_reg == ST_ACCESS) && write_reg && mapped;
  assign do_read       = (state_reg == ST_ACCESS) && !write_reg && mapped;
  assign fq_pop        = do_write && tenant_area && (offset == TR_FQ_POP);
  assign counter_kind  = (offset == TR_MISS_LO) ? KIND_MISS : (offset == TR_FAULT_LO) ? KIND_FAULT : KIND_HIT;
  assign counter_index = {counter_kind, tenant};

  generate
    genvar g;
    for (g = 0; g < TENANTS; g = g + 1) begin : g_pending
      assign fq_pending[g] = (fq_count[g*6+:6] != 6'd0);
    end
  endgenerate

  // register read view
  always @(*) begin
    mapped       = 1'b0;
    fq_head      = 1'b0;
    counter_lo   = 1'b0;
    read_value   = 32'd0;
    if (global_area) begin
      mapped = 1'b1;
      case (addr_reg)
        REG_ID:            read_value = BLOCK_ID;
        REG_VERSION:       read_value = BLOCK_VERSION;
        REG_PARAMS:        read_value = BLOCK_PARAMS;
        REG_TAG_BASE_LO:   read_value = {tag_base_reg[31:6], 6'd0};
        REG_TAG_BASE_HI:   read_value = {27'd0, tag_base_reg[AXI_W-1:32]};
        REG_ERR_STATUS:    read_value = {25'd0, err_slice_reg, 2'd0, err_multi_reg, err_valid_reg};
        REG_ERR_ADDR_LO:   read_value = err_addr_reg[31:0];
        REG_ERR_ADDR_HI:   read_value = {27'd0, err_addr_reg[AXI_W-1:32]};
        REG_FAULT_PENDING: read_value = {24'd0, fq_pending};
        REG_APPLY:         read_value = {24'd0, apply_busy};
        REG_APPLY_DONE:    read_value = {24'd0, apply_done_reg};
        default:           mapped = 1'b0;
      endcase
    end else if (maint_area) begin
      mapped     = maint_mapped;
      read_value = maint_value;
    end else if (tenant_area) begin
      mapped = 1'b1;
      case (offset)
        TR_CHECK_MODE: read_value = {30'd0, mode_reg[tenant]};
        TR_SYS_BASE_LO: read_value = {sys_base_reg[tenant][24:0], 7'd0};
        TR_SYS_BASE_HI: read_value = {24'd0, sys_base_reg[tenant][LINE_W-1:25]};
        TR_SYS_LIMIT_LO: read_value = {sys_limit_reg[tenant][24:0], 7'd0};
        TR_SYS_LIMIT_HI: read_value = {24'd0, sys_limit_reg[tenant][LINE_W-1:25]};
        TR_WAY_MASK: read_value = {16'd0, way_mask_reg[tenant]};
        TR_WEIGHT: read_value = {24'd0, weight_reg[tenant]};
        TR_QUOTA: read_value = {25'd0, quota_reg[tenant]};
        TR_HIT_LO, TR_MISS_LO, TR_FAULT_LO: begin
          counter_lo = 1'b1;
          read_value = counter_word;
        end
        TR_HIT_HI, TR_MISS_HI, TR_FAULT_HI: read_value = snap_word;
        TR_FQ_STATUS: read_value = {26'd0, fq_count[tenant*6+:6]};
        TR_FQ_OVERFLOW: read_value = {16'd0, fq_overflow[{tenant, 4'b0000}+:16]};
        TR_FQ_HEAD_ADDR_LO, TR_FQ_HEAD_ADDR_HI, TR_FQ_HEAD_INFO: fq_head = 1'b1;
        TR_FQ_POP: read_value = 32'd0;
        TR_SHADOW_WAY_MASK: read_value = {16'd0, shadow_way_reg[tenant]};
        TR_SHADOW_WEIGHT: read_value = {24'd0, shadow_weight_reg[tenant]};
        TR_SHADOW_QUOTA: read_value = {25'd0, shadow_quota_reg[tenant]};
        default: mapped = 1'b0;
      endcase
    end
  end

  // head record fields, taken from the fault unit one cycle after its read
  always @(*) begin
    head_value = 32'd0;
    case (offset)
      TR_FQ_HEAD_ADDR_LO: head_value = s_fq_data_rec[`WBL_FR_ADDR_LSB+:32];
      TR_FQ_HEAD_ADDR_HI: head_value = {24'd0, s_fq_data_rec[`WBL_FR_ADDR_MSB:`WBL_FR_ADDR_LSB+32]};
      default: begin
        head_value[31]    = s_fq_data_rec[`WBL_FR_ASYNC];
        head_value[30:28] = s_fq_data_rec[`WBL_FR_OP_MSB:`WBL_FR_OP_LSB];
        head_value[27:24] = s_fq_data_rec[`WBL_FR_ATAG_MSB:`WBL_FR_ATAG_LSB];
        head_value[23:20] = s_fq_data_rec[`WBL_FR_PTAG_MSB:`WBL_FR_PTAG_LSB];
        head_value[17:16] = s_fq_data_rec[`WBL_FR_SCOPE_MSB:`WBL_FR_SCOPE_LSB];
        head_value[13:8]  = s_fq_data_rec[`WBL_FR_WARP_MSB:`WBL_FR_WARP_LSB];
        head_value[7]     = !s_fq_data_empty;
        head_value[3:0]   = s_fq_data_rec[`WBL_FR_SM_MSB:`WBL_FR_SM_LSB];
      end
    endcase
  end

  // apb sequencing
  always @(*) begin
    state_next   = state_reg;
    prdata_next  = prdata_reg;
    pslverr_next = pslverr_reg;
    case (state_reg)
      ST_IDLE: begin
        if (s_apb_psel && !s_apb_penable) begin
          state_next = ST_ACCESS;
        end
      end
      ST_ACCESS: begin
        prdata_next  = (do_read && !fq_head) ? read_value : 32'd0;
        pslverr_next = !mapped;
        if (do_read && fq_head) begin
          state_next = ST_FQ_READ;
        end else if (fq_pop) begin
          state_next = ST_FQ_POP;
        end else begin
          state_next = ST_DONE;
        end
      end
      ST_FQ_READ: begin
        if (m_fq_read_ready) begin
          state_next = ST_FQ_DATA;
        end
      end
      ST_FQ_POP: begin
        if (m_fq_pop_ready) begin
          state_next = ST_DONE;
        end
      end
      ST_FQ_DATA: begin
        if (s_fq_data_valid) begin
          prdata_next = head_value;
          state_next  = ST_DONE;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end else begin
      state_reg   <= state_next;
      prdata_reg  <= prdata_next;
      pslverr_reg <= pslverr_next;
    end
  end

  assign s_apb_pready = (state_reg == ST_DONE);
  assign s_apb_prdata = s_apb_pready ? prdata_reg : 32'd0;
  assign s_apb_pslverr = s_apb_pready && pslverr_reg;

  // fault queue requests
  assign m_fq_read_valid = (state_reg == ST_FQ_READ);
  assign m_fq_read_tenant = tenant;
  assign m_fq_pop_valid = (state_reg == ST_FQ_POP);
  assign m_fq_pop_tenant = tenant;

  generate
    for (g = 0; g < TENANTS; g = g + 1) begin : g_clear
      assign m_fq_clear[g] = do_write && tenant_area && (offset == TR_FQ_OVERFLOW) && (tenant == g);
    end
  endgenerate

  // configuration writes
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_base_reg <= {(AXI_W - 6) {1'b0}};
      for (t = 0; t < TENANTS; t = t + 1) begin
        mode_reg[t]      <= `WBL_MODE_OFF;
        sys_base_reg[t]  <= {LINE_W{1'b1}};
        sys_limit_reg[t] <= {LINE_W{1'b0}};
      end
    end else if (do_write) begin
      if (global_area) begin
        case (addr_reg)
          REG_TAG_BASE_LO: tag_base_reg[31:6] <= merged[31:6];
          REG_TAG_BASE_HI: tag_base_reg[AXI_W-1:32] <= merged[AXI_W-33:0];
          default: ;
        endcase
      end else if (tenant_area) begin
        case (offset)
          TR_CHECK_MODE: begin
            if (merged[MODE_W-1:0] != MODE_RESERVED) begin
              mode_reg[tenant] <= merged[MODE_W-1:0];
            end
          end
          TR_SYS_BASE_LO:  sys_base_reg[tenant][24:0] <= merged[31:7];
          TR_SYS_BASE_HI:  sys_base_reg[tenant][LINE_W-1:25] <= merged[7:0];
          TR_SYS_LIMIT_LO: sys_limit_reg[tenant][24:0] <= merged[31:7];
          TR_SYS_LIMIT_HI: sys_limit_reg[tenant][LINE_W-1:25] <= merged[7:0];
          default:         ;
        endcase
      end
    end
  end

  // shadow way mask, weight and quota
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        shadow_way_reg[t]    <= {WAYS{1'b1}};
        shadow_weight_reg[t] <= WEIGHT_RESET;
        shadow_quota_reg[t]  <= QUOTA_MAX;
      end
    end else if (do_write && tenant_area) begin
      case (offset)
        TR_SHADOW_WAY_MASK: shadow_way_reg[tenant] <= merged[WAYS-1:0];
        TR_SHADOW_WEIGHT: begin
          shadow_weight_reg[tenant] <= (merged[WEIGHT_W-1:0] == {WEIGHT_W{1'b0}}) ?
              {{(WEIGHT_W - 1) {1'b0}}, 1'b1} : merged[WEIGHT_W-1:0];
        end
        TR_SHADOW_QUOTA: begin
          if (merged[QUOTA_W-1:0] < QUOTA_MIN) begin
            shadow_quota_reg[tenant] <= QUOTA_MIN;
          end else if (merged[QUOTA_W-1:0] > QUOTA_MAX) begin
            shadow_quota_reg[tenant] <= QUOTA_MAX;
          end else begin
            shadow_quota_reg[tenant] <= merged[QUOTA_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // active set, loaded from the shadows when the tenant's apply completes
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        way_mask_reg[t] <= {WAYS{1'b1}};
        weight_reg[t]   <= WEIGHT_RESET;
        quota_reg[t]    <= QUOTA_MAX;
      end
    end else begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        if (apply_copy[t]) begin
          way_mask_reg[t] <= shadow_way_reg[t];
          weight_reg[t]   <= shadow_weight_reg[t];
          quota_reg[t]    <= shadow_quota_reg[t];
        end
      end
    end
  end

  assign apply_start = (do_write && global_area && (addr_reg == REG_APPLY)) ?
      (wdata_reg[TENANTS-1:0] & strb_mask[TENANTS-1:0]) : {TENANTS{1'b0}};

  wbl_tenant_apply u_apply (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (apply_start),
      .l1_tenant_idle   (l1_tenant_idle),
      .slice_tenant_idle(slice_tenant_idle),
      .busy             (apply_busy),
      .copy             (apply_copy)
  );

  wbl_maint_regs u_maint_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_index      (addr_reg[7:2]),
      .reg_write      (do_write && maint_area),
      .reg_wdata      (merged),
      .reg_rdata      (maint_value),
      .reg_mapped     (maint_mapped),
      .m_start        (m_maint_start),
      .m_op           (m_maint_op),
      .m_select       (m_maint_select),
      .m_tenant       (m_maint_tenant),
      .m_base         (m_maint_base),
      .m_limit        (m_maint_limit),
      .cfg_maint_weight(cfg_maint_weight),
      .s_slice_done   (s_maint_done)
  );

  // done is set by the copy, cleared by a write of one or by a new apply
  always @(posedge clk) begin
    if (!rst_n) begin
      apply_done_reg <= {TENANTS{1'b0}};
    end else begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        if (apply_copy[t]) begin
          apply_done_reg[t] <= 1'b1;
        end else if (apply_start[t] && !apply_busy[t]) begin
          apply_done_reg[t] <= 1'b0;
        end else if (do_write && global_area && (addr_reg == REG_APPLY_DONE) &&
                     wdata_reg[t] && strb_reg[0]) begin
          apply_done_reg[t] <= 1'b0;
        end
      end
    end
  end

  // first error among the slices this cycle
  always @(*) begin
    pick_valid = 1'b0;
    pick_multi = 1'b0;
    pick_slice = 3'd0;
    pick_addr  = {AXI_W{1'b0}};
    for (s = SLICES - 1; s >= 0; s = s - 1) begin
      if (error_valid[s]) begin
        pick_multi = pick_valid;
        pick_valid = 1'b1;
        pick_slice = s[2:0];
        pick_addr  = error_addr[s*AXI_W+:AXI_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_multi_reg <= 1'b0;
    end else begin
      pick_valid_reg <= pick_valid;
      pick_multi_reg <= pick_multi;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      pick_slice_reg <= pick_slice;
      pick_addr_reg  <= pick_addr;
    end
  end

  // sticky status, write one to clear; a new error in the clearing cycle is kept
  always @(*) begin
    err_valid_kept = err_valid_reg;
    err_multi_kept = err_multi_reg;
    if (do_write && global_area && (addr_reg == REG_ERR_STATUS)) begin
      err_valid_kept = err_valid_reg && !clear_bits[0];
      err_multi_kept = err_multi_reg && !clear_bits[1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_multi_reg <= 1'b0;
      err_slice_reg <= 3'd0;
      err_addr_reg  <= {AXI_W{1'b0}};
    end else begin
      err_valid_reg <= err_valid_kept || pick_valid_reg;
      err_multi_reg <= err_multi_kept || (pick_valid_reg && (err_valid_kept || pick_multi_reg));
      if (pick_valid_reg && !err_valid_kept) begin
        err_slice_reg <= pick_slice_reg;
        err_addr_reg  <= pick_addr_reg;
      end
    end
  end

  assign irq_error = err_valid_reg;

  wbl_tenant_counters u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .hit_event  (hit_event),
      .miss_event (miss_event),
      .fault_event(fault_event),
      .read_index (counter_index),
      .read_lo    (do_read && counter_lo),
      .count_lo   (counter_word),
      .snap       (snap_word)
  );

  // configuration buses
  generate
    for (g = 0; g < TENANTS; g = g + 1) begin : g_cfg
      assign cfg_check_mode[g*MODE_W+:MODE_W] = mode_reg[g];
      assign cfg_sys_base[g*LINE_W+:LINE_W]   = sys_base_reg[g];
      assign cfg_sys_limit[g*LINE_W+:LINE_W]  = sys_limit_reg[g];
      assign cfg_way_mask[g*WAYS+:WAYS]       = way_mask_reg[g];
      assign cfg_weight[g*WEIGHT_W+:WEIGHT_W] = weight_reg[g];
      assign cfg_quota[g*QUOTA_W+:QUOTA_W]    = quota_reg[g];
    end
  endgenerate

  assign cfg_tag_base    = {tag_base_reg, 6'd0};
  assign cfg_tenant_hold = apply_busy;

endmodule
