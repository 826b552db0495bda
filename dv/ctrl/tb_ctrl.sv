module tb_ctrl;

  localparam int TENANTS = 8;
  localparam int SMS = 16;
  localparam int REC_W = 67;
  localparam int WATCHDOG = 400000;

  // register map
  localparam bit [11:0] A_ID = 12'h000;
  localparam bit [11:0] A_VERSION = 12'h004;
  localparam bit [11:0] A_PARAMS = 12'h008;
  localparam bit [11:0] A_TAG_BASE_LO = 12'h010;
  localparam bit [11:0] A_TAG_BASE_HI = 12'h014;
  localparam bit [11:0] A_ERR_STATUS = 12'h020;
  localparam bit [11:0] A_ERR_ADDR_LO = 12'h024;
  localparam bit [11:0] A_ERR_ADDR_HI = 12'h028;
  localparam bit [11:0] A_FAULT_PENDING = 12'h030;
  localparam bit [11:0] A_APPLY = 12'h040;
  localparam bit [11:0] A_APPLY_DONE = 12'h044;
  localparam bit [11:0] A_MAINT_CMD = 12'h100;
  localparam bit [11:0] A_MAINT_BASE_LO = 12'h104;
  localparam bit [11:0] A_MAINT_BASE_HI = 12'h108;
  localparam bit [11:0] A_MAINT_LIMIT_LO = 12'h10c;
  localparam bit [11:0] A_MAINT_LIMIT_HI = 12'h110;
  localparam bit [11:0] A_MAINT_START = 12'h114;
  localparam bit [11:0] A_MAINT_DONE = 12'h118;
  localparam bit [11:0] A_TENANT = 12'h400;
  localparam int TENANT_STRIDE = 'h80;
  localparam bit [6:0] T_CHECK_MODE = 7'h00;
  localparam bit [6:0] T_SYS_BASE_LO = 7'h08;
  localparam bit [6:0] T_SYS_BASE_HI = 7'h0c;
  localparam bit [6:0] T_SYS_LIMIT_LO = 7'h10;
  localparam bit [6:0] T_SYS_LIMIT_HI = 7'h14;
  localparam bit [6:0] T_WAY_MASK = 7'h20;
  localparam bit [6:0] T_WEIGHT = 7'h24;
  localparam bit [6:0] T_QUOTA = 7'h28;
  localparam bit [6:0] T_HIT_LO = 7'h30;
  localparam bit [6:0] T_HIT_HI = 7'h34;
  localparam bit [6:0] T_MISS_LO = 7'h38;
  localparam bit [6:0] T_MISS_HI = 7'h3c;
  localparam bit [6:0] T_FAULT_LO = 7'h40;
  localparam bit [6:0] T_FAULT_HI = 7'h44;
  localparam bit [6:0] T_FQ_STATUS = 7'h50;
  localparam bit [6:0] T_FQ_OVERFLOW = 7'h54;
  localparam bit [6:0] T_FQ_HEAD_ADDR_LO = 7'h58;
  localparam bit [6:0] T_FQ_HEAD_ADDR_HI = 7'h5c;
  localparam bit [6:0] T_FQ_HEAD_INFO = 7'h60;
  localparam bit [6:0] T_FQ_POP = 7'h64;
  localparam bit [6:0] T_SHADOW_WAY_MASK = 7'h70;
  localparam bit [6:0] T_SHADOW_WEIGHT = 7'h74;
  localparam bit [6:0] T_SHADOW_QUOTA = 7'h78;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [         11:0] paddr;
  logic [         31:0] pwdata;
  logic [          3:0] pstrb;
  logic [          2:0] pprot;
  wire                  pready;
  wire  [         31:0] prdata;
  wire                  pslverr;
  logic [      SMS-1:0] fault_valid;
  wire  [      SMS-1:0] fault_ready;
  logic [SMS*REC_W-1:0] fault_rec;
  wire  [         36:0] cfg_tag_base;
  wire  [         15:0] cfg_check_mode;
  wire  [        263:0] cfg_sys_base;
  wire  [        263:0] cfg_sys_limit;
  wire  [        127:0] cfg_way_mask;
  wire  [         63:0] cfg_weight;
  wire  [         55:0] cfg_quota;
  wire  [          7:0] cfg_tenant_hold;
  logic [        127:0] l1_idle;
  logic [         63:0] slice_idle;
  logic [         63:0] hit_event;
  logic [         63:0] miss_event;
  logic [          7:0] error_valid;
  logic [     8*37-1:0] error_addr;
  wire  [          7:0] irq_fault;
  wire                  irq_error;
  wire                  maint_start;
  wire                  maint_op;
  wire  [          1:0] maint_select;
  wire  [          2:0] maint_tenant;
  wire  [         32:0] maint_base;
  wire  [         32:0] maint_limit;
  wire  [          7:0] maint_weight;
  logic [          7:0] maint_done;

  wbl_ctrl u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (pprot),
      .s_apb_pready   (pready),
      .s_apb_prdata   (prdata),
      .s_apb_pslverr  (pslverr),
      .s_fault_valid  (fault_valid),
      .s_fault_ready  (fault_ready),
      .s_fault_rec    (fault_rec),
      .cfg_tag_base   (cfg_tag_base),
      .cfg_check_mode (cfg_check_mode),
      .cfg_sys_base   (cfg_sys_base),
      .cfg_sys_limit  (cfg_sys_limit),
      .cfg_way_mask   (cfg_way_mask),
      .cfg_weight     (cfg_weight),
      .cfg_quota      (cfg_quota),
      .cfg_tenant_hold(cfg_tenant_hold),
      .l1_tenant_idle (l1_idle),
      .slice_tenant_idle(slice_idle),
      .m_maint_start  (maint_start),
      .m_maint_op     (maint_op),
      .m_maint_select (maint_select),
      .m_maint_tenant (maint_tenant),
      .m_maint_base   (maint_base),
      .m_maint_limit  (maint_limit),
      .cfg_maint_weight(maint_weight),
      .s_maint_done   (maint_done),
      .hit_event      (hit_event),
      .miss_event     (miss_event),
      .error_valid    (error_valid),
      .error_addr     (error_addr),
      .irq_fault      (irq_fault),
      .irq_error      (irq_error)
  );

  // slice models for maintenance: slice s reports done maint_delay[s] cycles after the start, or
  // never while maint_stall[s] is set
  int maint_delay[8];
  bit maint_stall[8];
  int maint_count[8];
  int maint_starts;
  bit maint_running[8];
  initial begin
    foreach (maint_delay[s]) maint_delay[s] = 5 + 3 * s;
    maint_starts = 0;
  end
  always @(posedge clk) begin
    for (int s = 0; s < 8; s++) begin
      maint_done[s] <= 1'b0;
      if (!rst_n) begin
        maint_running[s] <= 0;
      end else if (maint_start) begin
        if (maint_running[s]) fail($sformatf("maintenance start while slice %0d still walks", s));
        maint_running[s] <= 1;
        maint_count[s] <= 0;
      end else if (maint_running[s] && !maint_stall[s]) begin
        maint_count[s] <= maint_count[s] + 1;
        if (maint_count[s] + 1 >= maint_delay[s]) begin
          maint_done[s] <= 1'b1;
          maint_running[s] <= 0;
        end
      end
    end
    if (rst_n && maint_start) maint_starts++;
  end

  int errors = 0;
  bit verbose = 0;
  int checks = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%0t] %s", $time, msg);
  endtask

  task automatic expect32(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %08h want %08h", what, got, want));
  endtask

  // reference register model, written from the register map
  bit [36:0] m_tag_base;
  bit [ 1:0] m_mode      [TENANTS];
  bit [32:0] m_sys_base  [TENANTS];
  bit [32:0] m_sys_limit [TENANTS];
  bit [15:0] m_way_mask  [TENANTS];
  bit [ 7:0] m_weight    [TENANTS];
  bit [ 6:0] m_quota     [TENANTS];
  bit [15:0] m_sh_way    [TENANTS];
  bit [ 7:0] m_sh_weight [TENANTS];
  bit [ 6:0] m_sh_quota  [TENANTS];
  bit [ 7:0] m_apply_busy;
  bit [ 7:0] m_apply_done;
  bit [63:0] m_hit       [TENANTS];
  bit [63:0] m_miss      [TENANTS];
  bit [63:0] m_fault     [TENANTS];
  bit [31:0] m_snap;
  bit        m_err_valid;
  bit        m_err_multi;
  bit [ 2:0] m_err_slice;
  bit [36:0] m_err_addr;
  bit [63:0] m_queue     [TENANTS] [$];
  bit [15:0] m_overflow  [TENANTS];
  bit        m_mnt_op;
  bit [ 1:0] m_mnt_select;
  bit [ 2:0] m_mnt_tenant;
  bit [ 7:0] m_mnt_weight;
  bit [32:0] m_mnt_base;
  bit [32:0] m_mnt_limit;
  bit        m_mnt_busy;
  bit        m_mnt_done;

  function automatic void model_reset();
    m_tag_base  = '0;
    m_snap      = '0;
    m_err_valid = 0;
    m_err_multi = 0;
    m_err_slice = '0;
    m_err_addr  = '0;
    m_apply_busy = '0;
    m_apply_done = '0;
    m_mnt_op     = 0;
    m_mnt_select = 2'd0;
    m_mnt_tenant = 3'd0;
    m_mnt_weight = 8'd16;
    m_mnt_base   = '1;
    m_mnt_limit  = '0;
    m_mnt_busy   = 0;
    m_mnt_done   = 0;
    for (int t = 0; t < TENANTS; t++) begin
      m_mode[t]      = 2'd0;
      m_sys_base[t]  = '1;
      m_sys_limit[t] = '0;
      m_way_mask[t]  = 16'hffff;
      m_weight[t]    = 8'd16;
      m_quota[t]     = 7'd68;
      m_sh_way[t]    = 16'hffff;
      m_sh_weight[t] = 8'd16;
      m_sh_quota[t]  = 7'd68;
      m_hit[t]       = '0;
      m_miss[t]      = '0;
      m_fault[t]     = '0;
      m_overflow[t]  = '0;
      m_queue[t].delete();
    end
  endfunction

  // 0: unmapped, 1: mapped; value for a read
  function automatic bit model_read(input bit [11:0] addr, output bit [31:0] value);
    bit [11:0] a = {addr[11:2], 2'b00};
    int t;
    bit [6:0] off;
    value = '0;
    if (a < 12'h100) begin
      case (a)
        A_ID: value = 32'h5742_4c32;
        A_VERSION: value = 32'h0001_0000;
        A_PARAMS: value = 32'h2008_0810;
        A_TAG_BASE_LO: value = {m_tag_base[31:6], 6'd0};
        A_TAG_BASE_HI: value = {27'd0, m_tag_base[36:32]};
        A_ERR_STATUS: value = {25'd0, m_err_slice, 2'd0, m_err_multi, m_err_valid};
        A_ERR_ADDR_LO: value = m_err_addr[31:0];
        A_ERR_ADDR_HI: value = {27'd0, m_err_addr[36:32]};
        A_FAULT_PENDING: for (int i = 0; i < TENANTS; i++) value[i] = (m_queue[i].size() != 0);
        A_APPLY: value = {24'd0, m_apply_busy};
        A_APPLY_DONE: value = {24'd0, m_apply_done};
        default: return 0;
      endcase
      return 1;
    end
    if (a < 12'h400) begin
      case (a)
        A_MAINT_CMD: value = {8'd0, m_mnt_weight, 5'd0, m_mnt_tenant, 2'd0, m_mnt_select, 3'd0, m_mnt_op};
        A_MAINT_BASE_LO: value = {m_mnt_base[24:0], 7'd0};
        A_MAINT_BASE_HI: value = {24'd0, m_mnt_base[32:25]};
        A_MAINT_LIMIT_LO: value = {m_mnt_limit[24:0], 7'd0};
        A_MAINT_LIMIT_HI: value = {24'd0, m_mnt_limit[32:25]};
        A_MAINT_START: value = {31'd0, m_mnt_busy};
        A_MAINT_DONE: value = {31'd0, m_mnt_done};
        default: return 0;
      endcase
      return 1;
    end
    if (a >= 12'h800) return 0;
    t   = (a - 12'h400) / TENANT_STRIDE;
    off = a[6:0];
    case (off)
      T_CHECK_MODE: value = {30'd0, m_mode[t]};
      T_SYS_BASE_LO: value = {m_sys_base[t][24:0], 7'd0};
      T_SYS_BASE_HI: value = {24'd0, m_sys_base[t][32:25]};
      T_SYS_LIMIT_LO: value = {m_sys_limit[t][24:0], 7'd0};
      T_SYS_LIMIT_HI: value = {24'd0, m_sys_limit[t][32:25]};
      T_WAY_MASK: value = {16'd0, m_way_mask[t]};
      T_WEIGHT: value = {24'd0, m_weight[t]};
      T_QUOTA: value = {25'd0, m_quota[t]};
      T_HIT_LO: begin
        value  = m_hit[t][31:0];
        m_snap = m_hit[t][63:32];
      end
      T_MISS_LO: begin
        value  = m_miss[t][31:0];
        m_snap = m_miss[t][63:32];
      end
      T_FAULT_LO: begin
        value  = m_fault[t][31:0];
        m_snap = m_fault[t][63:32];
      end
      T_HIT_HI, T_MISS_HI, T_FAULT_HI: value = m_snap;
      T_FQ_STATUS: value = m_queue[t].size();
      T_FQ_OVERFLOW: value = {16'd0, m_overflow[t]};
      T_FQ_HEAD_ADDR_LO: if (m_queue[t].size() != 0) value = m_queue[t][0][45:14];
      T_FQ_HEAD_ADDR_HI: if (m_queue[t].size() != 0) value = {24'd0, m_queue[t][0][53:46]};
      T_FQ_HEAD_INFO:
      if (m_queue[t].size() != 0) begin
        value[31]    = m_queue[t][0][0];
        value[30:28] = m_queue[t][0][3:1];
        value[27:24] = m_queue[t][0][7:4];
        value[23:20] = m_queue[t][0][11:8];
        value[17:16] = m_queue[t][0][13:12];
        value[13:8]  = m_queue[t][0][59:54];
        value[7]     = 1'b1;
        value[3:0]   = m_queue[t][0][63:60];
      end
      T_FQ_POP: value = '0;
      T_SHADOW_WAY_MASK: value = {16'd0, m_sh_way[t]};
      T_SHADOW_WEIGHT: value = {24'd0, m_sh_weight[t]};
      T_SHADOW_QUOTA: value = {25'd0, m_sh_quota[t]};
      default: return 0;
    endcase
    return 1;
  endfunction

  function automatic bit model_write(input bit [11:0] addr, input bit [31:0] data,
                                     input bit [3:0] strb);
    bit [11:0] a = {addr[11:2], 2'b00};
    bit [31:0] old;
    bit [31:0] mask;
    bit [31:0] v;
    bit [31:0] snap_keep = m_snap;
    int t;
    bit [6:0] off;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    if (!model_read(addr, old)) return 0;
    m_snap = snap_keep;
    v = (old & ~mask) | (data & mask);
    if (a < 12'h100) begin
      case (a)
        A_TAG_BASE_LO: m_tag_base[31:6] = v[31:6];
        A_TAG_BASE_HI: m_tag_base[36:32] = v[4:0];
        A_ERR_STATUS: begin
          if (data[0] && strb[0]) m_err_valid = 0;
          if (data[1] && strb[0]) m_err_multi = 0;
        end
        A_APPLY: begin
          for (int i = 0; i < TENANTS; i++) begin
            if (data[i] && strb[0] && !m_apply_busy[i]) begin
              m_apply_busy[i] = 1;
              m_apply_done[i] = 0;
            end
          end
        end
        A_APPLY_DONE: m_apply_done &= ~(data[7:0] & {8{strb[0]}});
        default: ;
      endcase
      return 1;
    end
    if (a < 12'h400) begin
      case (a)
        A_MAINT_CMD: begin
          m_mnt_op = v[0];
          if (v[5:4] != 2'd3) m_mnt_select = v[5:4];
          m_mnt_tenant = v[10:8];
          m_mnt_weight = (v[23:16] == 0) ? 8'd1 : v[23:16];
        end
        A_MAINT_BASE_LO: m_mnt_base[24:0] = v[31:7];
        A_MAINT_BASE_HI: m_mnt_base[32:25] = v[7:0];
        A_MAINT_LIMIT_LO: m_mnt_limit[24:0] = v[31:7];
        A_MAINT_LIMIT_HI: m_mnt_limit[32:25] = v[7:0];
        A_MAINT_START:
        if (v[0] && !m_mnt_busy) begin
          m_mnt_busy = 1;
          m_mnt_done = 0;
        end
        A_MAINT_DONE: if (data[0] && strb[0]) m_mnt_done = 0;
        default: ;
      endcase
      return 1;
    end
    t   = (a - 12'h400) / TENANT_STRIDE;
    off = a[6:0];
    case (off)
      T_CHECK_MODE: if (v[1:0] != 2'd3) m_mode[t] = v[1:0];
      T_SYS_BASE_LO: m_sys_base[t][24:0] = v[31:7];
      T_SYS_BASE_HI: m_sys_base[t][32:25] = v[7:0];
      T_SYS_LIMIT_LO: m_sys_limit[t][24:0] = v[31:7];
      T_SYS_LIMIT_HI: m_sys_limit[t][32:25] = v[7:0];
      T_SHADOW_WAY_MASK: m_sh_way[t] = v[15:0];
      T_SHADOW_WEIGHT: m_sh_weight[t] = (v[7:0] == 0) ? 8'd1 : v[7:0];
      T_SHADOW_QUOTA: m_sh_quota[t] = (v[6:0] < 4) ? 7'd4 : (v[6:0] > 68) ? 7'd68 : v[6:0];
      T_FQ_OVERFLOW: m_overflow[t] = '0;
      T_FQ_POP: if (m_queue[t].size() != 0) void'(m_queue[t].pop_front());
      default: ;
    endcase
    return 1;
  endfunction

  // apb manager, driven and sampled at the falling edge
  task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] data,
                            input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    int waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strb : 4'd0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    // pready seen at a falling edge is what the next rising edge samples
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    if (verbose) begin
      $display("[%0t] apb %s %03h data %08h strb %h err %0b", $time, write ? "wr" : "rd", addr,
               write ? data : rdata, strb, err);
    end
    if (waits < 1) fail($sformatf("apb access to %03h had no wait state", addr));
    // the transfer ends at the next rising edge; the next one may follow at once
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    if ($urandom_range(0, 1)) @(posedge clk);
  endtask

  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hf);
    bit [31:0] rdata;
    bit err;
    bit mapped;
    apb_access(1'b1, addr, data, strb, rdata, err);
    mapped = model_write(addr, data, strb);
    checks++;
    if (err !== !mapped)
      fail($sformatf("write %03h: pslverr %0b, expected %0b", addr, err, !mapped));
  endtask

  task automatic reg_check(input bit [11:0] addr);
    bit [31:0] rdata;
    bit [31:0] want;
    bit err;
    bit mapped;
    apb_access(1'b0, addr, '0, '0, rdata, err);
    mapped = model_read(addr, want);
    checks++;
    if (err !== !mapped)
      fail($sformatf("read %03h: pslverr %0b, expected %0b", addr, err, !mapped));
    expect32($sformatf("read %03h", addr), rdata, want);
  endtask

  function automatic bit [11:0] taddr(input int t, input bit [6:0] off);
    return A_TENANT + 12'(t * TENANT_STRIDE) + {5'd0, off};
  endfunction

  task automatic check_cfg();
    checks++;
    if (cfg_tag_base !== m_tag_base)
      fail($sformatf("cfg_tag_base %h want %h", cfg_tag_base, m_tag_base));
    if (cfg_tenant_hold !== m_apply_busy)
      fail($sformatf("cfg_tenant_hold %h want %h", cfg_tenant_hold, m_apply_busy));
    for (int t = 0; t < TENANTS; t++) begin
      if (cfg_check_mode[2*t+:2] !== m_mode[t]) fail($sformatf("cfg_check_mode[%0d]", t));
      if (cfg_sys_base[33*t+:33] !== m_sys_base[t]) fail($sformatf("cfg_sys_base[%0d]", t));
      if (cfg_sys_limit[33*t+:33] !== m_sys_limit[t]) fail($sformatf("cfg_sys_limit[%0d]", t));
      if (cfg_way_mask[16*t+:16] !== m_way_mask[t]) fail($sformatf("cfg_way_mask[%0d]", t));
      if (cfg_weight[8*t+:8] !== m_weight[t]) fail($sformatf("cfg_weight[%0d]", t));
      if (cfg_quota[7*t+:7] !== m_quota[t]) fail($sformatf("cfg_quota[%0d]", t));
    end
  endtask

  task automatic check_all_registers();
    for (int a = 0; a < 12'h100; a += 4) reg_check(12'(a));
    for (int t = 0; t < TENANTS; t++) begin
      for (int off = 0; off < TENANT_STRIDE; off += 4) begin
        // head and counter reads are checked by their own tests
        if (off == T_HIT_HI || off == T_MISS_HI || off == T_FAULT_HI) continue;
        reg_check(taddr(t, 7'(off)));
      end
    end
  endtask

  // fault record sources, one per l1
  int sent[TENANTS];
  bit l1_enable = 0;
  int l1_tenant_limit = TENANTS - 1;
  int l1_remaining = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= '0;
    end else begin
      for (int p = 0; p < SMS; p++) begin
        if (fault_valid[p] && fault_ready[p]) begin
          fault_valid[p] <= 1'b0;
        end
        if ((!fault_valid[p] || fault_ready[p]) && l1_enable && l1_remaining > 0 && $urandom_range(
                0, 3
            ) == 0) begin
          bit [REC_W-1:0] rec;
          rec = {$urandom, $urandom, $urandom};
          rec[66:64] = $urandom_range(0, l1_tenant_limit);
          rec[63:60] = p;
          fault_rec[p*REC_W+:REC_W] <= rec;
          fault_valid[p] <= 1'b1;
          l1_remaining--;
        end
      end
    end
  end

  // model intake, in the order the dut takes the records
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < SMS; p++) begin
        if (fault_valid[p] && fault_ready[p]) begin
          bit [REC_W-1:0] rec;
          int t;
          rec = fault_rec[p*REC_W+:REC_W];
          t   = int'(rec[66:64]);
          sent[t]++;
          m_fault[t]++;
          if (m_queue[t].size() < 32) m_queue[t].push_back(rec[63:0]);
          else if (m_overflow[t] != 16'hffff) m_overflow[t]++;
        end
      end
    end
  end

  // slice event sources
  bit events_on = 0;
  always @(posedge clk) begin
    if (!rst_n || !events_on) begin
      hit_event  <= '0;
      miss_event <= '0;
    end else begin
      hit_event  <= {$urandom, $urandom} & {$urandom, $urandom};
      miss_event <= {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 8; s++) begin
        for (int t = 0; t < TENANTS; t++) begin
          m_hit[t] += hit_event[s*8+t];
          m_miss[t] += miss_event[s*8+t];
        end
      end
    end
  end

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  // tests
  task automatic test_regs();
    bit [11:0] a;
    check_all_registers();
    check_cfg();
    for (int i = 0; i < 600; i++) begin
      int t = $urandom_range(0, TENANTS - 1);
      bit [6:0] offs[$] = '{
          T_CHECK_MODE,
          T_SYS_BASE_LO,
          T_SYS_BASE_HI,
          T_SYS_LIMIT_LO,
          T_SYS_LIMIT_HI,
          T_WAY_MASK,
          T_WEIGHT,
          T_QUOTA,
          T_FQ_STATUS,
          T_SHADOW_WAY_MASK,
          T_SHADOW_WEIGHT,
          T_SHADOW_QUOTA
      };
      bit [31:0] data = $urandom;
      bit [3:0] strb = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hf;
      case ($urandom_range(
          0, 9
      ))
        0: a = A_TAG_BASE_LO;
        1: a = A_TAG_BASE_HI;
        2: a = 12'($urandom_range(0, 'hfff)) & 12'hffc;
        default: a = taddr(t, offs[$urandom_range(0, offs.size()-1)]);
      endcase
      if ($urandom_range(0, 3) == 0) data = $urandom_range(0, 3);
      if ($urandom_range(0, 5) == 0) data = $urandom_range(60, 80);
      // pop, overflow clear and error clear are covered by their own tests
      if (a[6:0] == T_FQ_POP && a >= 12'h400) continue;
      // applies and maintenance commands have their own tests
      if (a == A_APPLY || a == A_MAINT_START) continue;
      reg_write(a, data, strb);
      reg_check(a);
      check_cfg();
    end
    check_all_registers();
    check_cfg();
  endtask

  // force keeps following its right-hand side, so the values live in a static array
  bit [63:0] preload[24];

  task automatic force_counter(input int i, input bit [63:0] v);
    preload[i] = v;
    case (i)
      0: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[0] = preload[0][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[0] = preload[0][63:32];
      end
      1: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[1] = preload[1][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[1] = preload[1][63:32];
      end
      2: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[2] = preload[2][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[2] = preload[2][63:32];
      end
      3: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[3] = preload[3][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[3] = preload[3][63:32];
      end
      4: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[4] = preload[4][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[4] = preload[4][63:32];
      end
      5: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[5] = preload[5][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[5] = preload[5][63:32];
      end
      6: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[6] = preload[6][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[6] = preload[6][63:32];
      end
      7: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[7] = preload[7][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[7] = preload[7][63:32];
      end
      8: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[8] = preload[8][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[8] = preload[8][63:32];
      end
      9: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[9] = preload[9][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[9] = preload[9][63:32];
      end
      10: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[10] = preload[10][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[10] = preload[10][63:32];
      end
      11: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[11] = preload[11][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[11] = preload[11][63:32];
      end
      12: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[12] = preload[12][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[12] = preload[12][63:32];
      end
      13: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[13] = preload[13][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[13] = preload[13][63:32];
      end
      14: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[14] = preload[14][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[14] = preload[14][63:32];
      end
      15: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[15] = preload[15][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[15] = preload[15][63:32];
      end
      16: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[16] = preload[16][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[16] = preload[16][63:32];
      end
      17: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[17] = preload[17][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[17] = preload[17][63:32];
      end
      18: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[18] = preload[18][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[18] = preload[18][63:32];
      end
      19: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[19] = preload[19][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[19] = preload[19][63:32];
      end
      20: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[20] = preload[20][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[20] = preload[20][63:32];
      end
      21: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[21] = preload[21][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[21] = preload[21][63:32];
      end
      22: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[22] = preload[22][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[22] = preload[22][63:32];
      end
      23: begin
        force u_dut.u_tenant_mgr.u_counters.count_lo_reg[23] = preload[23][31:0];
        force u_dut.u_tenant_mgr.u_counters.count_hi_reg[23] = preload[23][63:32];
      end
      default: ;
    endcase
  endtask

  task automatic release_counter(input int i);
    case (i)
      0: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[0];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[0];
      end
      1: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[1];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[1];
      end
      2: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[2];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[2];
      end
      3: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[3];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[3];
      end
      4: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[4];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[4];
      end
      5: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[5];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[5];
      end
      6: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[6];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[6];
      end
      7: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[7];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[7];
      end
      8: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[8];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[8];
      end
      9: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[9];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[9];
      end
      10: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[10];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[10];
      end
      11: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[11];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[11];
      end
      12: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[12];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[12];
      end
      13: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[13];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[13];
      end
      14: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[14];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[14];
      end
      15: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[15];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[15];
      end
      16: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[16];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[16];
      end
      17: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[17];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[17];
      end
      18: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[18];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[18];
      end
      19: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[19];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[19];
      end
      20: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[20];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[20];
      end
      21: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[21];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[21];
      end
      22: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[22];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[22];
      end
      23: begin
        release u_dut.u_tenant_mgr.u_counters.count_lo_reg[23];
        release u_dut.u_tenant_mgr.u_counters.count_hi_reg[23];
      end
      default: ;
    endcase
  endtask

  // start every counter just below a low-word wrap; the counters are loaded by force
  // because 2^32 events cannot be simulated
  task automatic preload_counters();
    for (int k = 0; k < 3; k++) begin
      for (int t = 0; t < TENANTS; t++) begin
        bit [63:0] v = {
          32'($urandom_range(0, 3)) | (k == 2 ? 32'hffff_fffe : 32'd0),
          32'hffff_ff00 | 32'($urandom_range(0, 255))
        };
        case (k)
          0: m_hit[t] = v;
          1: m_miss[t] = v;
          default: m_fault[t] = v;
        endcase
      end
    end
    @(negedge clk);
    for (int t = 0; t < TENANTS; t++) begin
      force_counter(t, m_hit[t]);
      force_counter(8 + t, m_miss[t]);
      force_counter(16 + t, m_fault[t]);
    end
    @(negedge clk);
    for (int i = 0; i < 24; i++) release_counter(i);
  endtask

  task automatic test_counters();
    bit [31:0] lo;
    preload_counters();
    events_on = 1;
    for (int round = 0; round < 4; round++) begin
      idle($urandom_range(200, 2000));
      events_on = 0;
      idle(8);
      for (int t = 0; t < TENANTS; t++) begin
        reg_check(taddr(t, T_HIT_LO));
        reg_check(taddr(t, T_HIT_HI));
        reg_check(taddr(t, T_MISS_LO));
        reg_check(taddr(t, T_MISS_HI));
        reg_check(taddr(t, T_FAULT_LO));
        reg_check(taddr(t, T_FAULT_HI));
      end
      events_on = 1;
    end
    events_on = 0;
    idle(8);
    // counters keep counting while read, so only the order of lo and hi words is checked
    events_on = 1;
    for (int i = 0; i < 40; i++) begin
      bit [31:0] first;
      bit [31:0] second;
      bit err;
      int t = $urandom_range(0, TENANTS - 1);
      apb_access(1'b0, taddr(t, T_HIT_LO), '0, '0, first, err);
      apb_access(1'b0, taddr(t, T_HIT_LO), '0, '0, second, err);
      checks++;
      if (second < first) fail("hit counter low word went back");
    end
    events_on = 0;
    idle(8);
  endtask

  task automatic test_errors();
    // single error
    for (int i = 0; i < 60; i++) begin
      int n = $urandom_range(1, 3);
      for (int k = 0; k < n; k++) begin
        bit [7:0] v = 8'($urandom) & 8'($urandom);
        if (v == 0) v = 8'(1 << $urandom_range(0, 7));
        @(posedge clk);
        for (int s = 0; s < 8; s++) error_addr[s*37+:37] <= {$urandom, $urandom};
        error_valid <= v;
        @(posedge clk);
        // model: the lowest slice of the first erroring cycle is kept
        for (int s = 0; s < 8; s++) begin
          if (v[s]) begin
            if (!m_err_valid) begin
              m_err_valid = 1;
              m_err_slice = s;
              m_err_addr  = error_addr[s*37+:37];
            end else begin
              m_err_multi = 1;
            end
          end
        end
        error_valid <= '0;
        idle($urandom_range(0, 3));
      end
      idle(4);
      checks++;
      if (irq_error !== m_err_valid) fail("irq_error level");
      reg_check(A_ERR_STATUS);
      reg_check(A_ERR_ADDR_LO);
      reg_check(A_ERR_ADDR_HI);
      // clear one or both bits
      reg_write(A_ERR_STATUS, $urandom_range(0, 3));
      idle(2);
      reg_check(A_ERR_STATUS);
      checks++;
      if (irq_error !== m_err_valid) fail("irq_error after clear");
      if ($urandom_range(0, 1)) begin
        reg_write(A_ERR_STATUS, 32'h3);
        idle(2);
      end
    end
  endtask

  task automatic drain_and_check(input int tenant_limit);
    for (int t = 0; t <= tenant_limit; t++) begin
      reg_check(taddr(t, T_FQ_STATUS));
      reg_check(taddr(t, T_FQ_OVERFLOW));
    end
    reg_check(A_FAULT_PENDING);
    for (int pass = 0; pass < 40; pass++) begin
      for (int t = 0; t <= tenant_limit; t++) begin
        reg_check(taddr(t, T_FQ_HEAD_ADDR_LO));
        reg_check(taddr(t, T_FQ_HEAD_ADDR_HI));
        reg_check(taddr(t, T_FQ_HEAD_INFO));
        checks++;
        if (irq_fault[t] !== (m_queue[t].size() != 0)) fail($sformatf("irq_fault[%0d] level", t));
        reg_write(taddr(t, T_FQ_POP), $urandom);
        reg_check(taddr(t, T_FQ_STATUS));
      end
    end
  endtask

  task automatic test_faults();
    // burst into few tenants so queues overflow, then drain
    l1_tenant_limit = 1;
    l1_remaining = 200;
    l1_enable = 1;
    wait (l1_remaining == 0 && fault_valid == '0);
    idle(10);
    drain_and_check(TENANTS - 1);
    for (int t = 0; t < TENANTS; t++) begin
      reg_check(taddr(t, T_FAULT_LO));
      reg_check(taddr(t, T_FAULT_HI));
      reg_write(taddr(t, T_FQ_OVERFLOW), $urandom);
      reg_check(taddr(t, T_FQ_OVERFLOW));
    end

    // all tenants, with head reads while records arrive
    l1_tenant_limit = TENANTS - 1;
    l1_remaining = 600;
    while (l1_remaining > 0 || fault_valid != '0) begin
      bit [31:0] rdata;
      bit err;
      int t = $urandom_range(0, TENANTS - 1);
      apb_access(1'b0, taddr(t, T_FQ_HEAD_INFO), '0, '0, rdata, err);
      checks++;
      if (err) fail("head read error");
    end
    idle(10);
    drain_and_check(TENANTS - 1);
    for (int t = 0; t < TENANTS; t++) begin
      reg_check(taddr(t, T_FAULT_LO));
      reg_check(taddr(t, T_FAULT_HI));
    end

    // pops while records arrive; 31 records cannot fill any queue, and a pop is
    // only issued once the model has held a record long enough for the dut to have it
    for (int round = 0; round < 4; round++) begin
      l1_remaining = 31;
      while (l1_remaining > 0 || fault_valid != '0) begin
        int t = $urandom_range(0, TENANTS - 1);
        if (m_queue[t].size() != 0) begin
          idle(3);
          reg_check(taddr(t, T_FQ_HEAD_INFO));
          reg_check(taddr(t, T_FQ_HEAD_ADDR_LO));
          reg_write(taddr(t, T_FQ_POP), $urandom);
        end else begin
          idle(1);
        end
      end
    end
    idle(10);
    drain_and_check(TENANTS - 1);
    check_all_registers();
  endtask

  // every active value changes only in the cycle its tenant's hold drops
  logic [7:0] hold_q = '0;
  logic [127:0] way_q;
  logic [63:0] weight_q;
  logic [55:0] quota_q;
  always @(posedge clk) begin
    hold_q   <= cfg_tenant_hold;
    way_q    <= cfg_way_mask;
    weight_q <= cfg_weight;
    quota_q  <= cfg_quota;
    if (rst_n && hold_q === cfg_tenant_hold) begin
      for (int t = 0; t < TENANTS; t++) begin
        if (way_q[16*t+:16] !== cfg_way_mask[16*t+:16] || weight_q[8*t+:8] !== cfg_weight[8*t+:8] ||
            quota_q[7*t+:7] !== cfg_quota[7*t+:7])
          fail($sformatf("tenant %0d active values changed outside an apply", t));
      end
    end
  end

  // waits for the holds in mask to drop and moves the model's shadows to the active set
  task automatic finish_apply(input bit [7:0] mask, input int limit, output int cycles);
    cycles = 0;
    while ((cfg_tenant_hold & mask) != 8'd0) begin
      @(negedge clk);
      cycles++;
      if (cycles > limit) begin
        fail($sformatf("apply of %h not done after %0d cycles", mask, limit));
        return;
      end
    end
    for (int t = 0; t < TENANTS; t++) begin
      if (mask[t]) begin
        m_way_mask[t]   = m_sh_way[t];
        m_weight[t]     = m_sh_weight[t];
        m_quota[t]      = m_sh_quota[t];
        m_apply_busy[t] = 0;
        m_apply_done[t] = 1;
      end
    end
  endtask

  task automatic random_shadows(input int t);
    reg_write(taddr(t, T_SHADOW_WAY_MASK), $urandom);
    reg_write(taddr(t, T_SHADOW_WEIGHT), ($urandom_range(0, 3) == 0) ? 0 : $urandom);
    reg_write(taddr(t, T_SHADOW_QUOTA), $urandom_range(0, 127));
  endtask

  task automatic test_apply();
    int cycles;
    check_all_registers();
    check_cfg();

    // active values are read-only views
    for (int t = 0; t < TENANTS; t++) begin
      reg_write(taddr(t, T_WAY_MASK), $urandom);
      reg_write(taddr(t, T_WEIGHT), $urandom);
      reg_write(taddr(t, T_QUOTA), $urandom);
      random_shadows(t);
      check_cfg();
    end
    check_all_registers();

    // an apply waits for every l1 and slice report of its tenant
    for (int round = 0; round < 24; round++) begin
      int t = $urandom_range(0, TENANTS - 1);
      int l1 = $urandom_range(0, SMS - 1);
      int sl = $urandom_range(0, 7);
      random_shadows(t);
      @(negedge clk);
      l1_idle[l1*8+t] = 1'b0;
      slice_idle[sl*8+t] = 1'b0;
      // another tenant's report never matters
      l1_idle[((l1 + 1) % SMS)*8+((t + 1) % TENANTS)] = 1'b0;
      reg_write(A_APPLY, 32'h1 << t);
      check_cfg();
      reg_check(A_APPLY);
      reg_check(A_APPLY_DONE);

      // a shadow written during the hold is part of the apply, a second apply is ignored
      random_shadows(t);
      reg_write(A_APPLY, 32'h1 << t);
      idle($urandom_range(5, 40));
      check_cfg();
      @(negedge clk);
      if (round % 2) l1_idle[l1*8+t] = 1'b1;
      else slice_idle[sl*8+t] = 1'b1;
      idle(20);
      check_cfg();
      @(negedge clk);
      l1_idle = '1;
      slice_idle = '1;
      finish_apply(8'h1 << t, 8, cycles);
      if (round == 0) $display("INFO apply done %0d cycles after the last idle report", cycles);
      check_cfg();
      reg_check(A_APPLY);
      reg_check(A_APPLY_DONE);
      reg_check(taddr(t, T_WAY_MASK));
      reg_check(taddr(t, T_WEIGHT));
      reg_check(taddr(t, T_QUOTA));
    end

    // overlapping applies, reserved bits and strobes
    for (int round = 0; round < 16; round++) begin
      bit [7:0] first = 8'($urandom) | 8'h1;
      bit [7:0] second = 8'($urandom);
      for (int t = 0; t < TENANTS; t++) if (first[t] || second[t]) random_shadows(t);
      @(negedge clk);
      for (int t = 0; t < TENANTS; t++) if (first[t]) slice_idle[t] = 1'b0;
      reg_write(A_APPLY, {24'($urandom), first}, 4'hf);
      reg_write(A_APPLY, {24'($urandom), second}, 4'he);
      reg_write(A_APPLY, {24'($urandom), second}, 4'h1);
      finish_apply(second & ~first, 8, cycles);
      check_cfg();
      reg_check(A_APPLY);
      reg_check(A_APPLY_DONE);
      @(negedge clk);
      slice_idle = '1;
      finish_apply(first, 8, cycles);
      check_cfg();
      reg_check(A_APPLY);
      reg_check(A_APPLY_DONE);
      reg_write(A_APPLY_DONE, $urandom, 4'($urandom));
      reg_check(A_APPLY_DONE);
      reg_write(A_APPLY_DONE, 32'hffff_ffff);
      reg_check(A_APPLY_DONE);
    end

    // unmapped words of the apply block and the tenant blocks
    for (int a = 'h48; a < 'h100; a += 4) reg_check(12'(a));
    for (int t = 0; t < TENANTS; t++) reg_check(taddr(t, 7'h7c));
    check_all_registers();
    check_cfg();
  endtask

  // maintenance command registers, start, completion over eight slices
  bit [32:0] seen_base;
  bit [32:0] seen_limit;
  bit [ 1:0] seen_select;
  bit [ 2:0] seen_tenant;
  bit        seen_op;
  always @(posedge clk) begin
    if (maint_start) begin
      seen_base   <= maint_base;
      seen_limit  <= maint_limit;
      seen_select <= maint_select;
      seen_tenant <= maint_tenant;
      seen_op     <= maint_op;
    end
  end

  task automatic check_maint_cfg();
    checks++;
    if (maint_weight !== m_mnt_weight) fail($sformatf("cfg_maint_weight %0d want %0d", maint_weight, m_mnt_weight));
    if (!maint_start && (maint_op !== m_mnt_op || maint_select !== m_mnt_select ||
                         maint_tenant !== m_mnt_tenant || maint_base !== m_mnt_base ||
                         maint_limit !== m_mnt_limit))
      fail("maintenance command outputs differ from the registers");
  endtask

  task automatic wait_maint(input int limit);
    int cycles = 0;
    while (u_dut.u_tenant_mgr.u_maint_regs.busy_reg) begin
      @(negedge clk);
      cycles++;
      if (cycles > limit) begin
        fail($sformatf("maintenance command not done after %0d cycles", limit));
        return;
      end
    end
    m_mnt_busy = 0;
    m_mnt_done = 1;
  endtask

  task automatic test_maint();
    bit [11:0] regs[$] = '{A_MAINT_CMD, A_MAINT_BASE_LO, A_MAINT_BASE_HI, A_MAINT_LIMIT_LO,
                           A_MAINT_LIMIT_HI, A_MAINT_DONE};
    int starts;
    for (int a = 'h100; a < 'h400; a += 4) reg_check(12'(a));
    check_maint_cfg();

    // fields, reserved bits and strobes
    for (int i = 0; i < 200; i++) begin
      bit [11:0] a = regs[$urandom_range(0, regs.size() - 1)];
      bit [31:0] data = $urandom;
      bit [3:0] strb = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hf;
      if ($urandom_range(0, 4) == 0) data[23:16] = 8'd0;
      if ($urandom_range(0, 3) == 0) data[5:4] = 2'd3;
      reg_write(a, data, strb);
      reg_check(a);
      check_maint_cfg();
    end

    // commands: the slices take the fields of the start, a second start is ignored, and done
    // waits for the last slice
    for (int round = 0; round < 12; round++) begin
      bit [7:0] stall = 8'($urandom) | 8'(1 << (round % 8));
      for (int i = 0; i < 3; i++) reg_write(regs[$urandom_range(0, 4)], $urandom);
      for (int s = 0; s < 8; s++) begin
        maint_stall[s] = stall[s];
        maint_delay[s] = $urandom_range(1, 40);
      end
      starts = maint_starts;
      reg_write(A_MAINT_START, 32'h1, ($urandom_range(0, 3) == 0) ? 4'h1 : 4'hf);
      idle(2);
      if (maint_starts != starts + 1) fail("no start pulse for a command");
      if (seen_op !== m_mnt_op || seen_select !== m_mnt_select || seen_tenant !== m_mnt_tenant ||
          seen_base !== m_mnt_base || seen_limit !== m_mnt_limit)
        fail("slices did not take the command fields of the start");
      reg_check(A_MAINT_START);
      reg_check(A_MAINT_DONE);
      reg_write(A_MAINT_START, 32'hffff_ffff);
      reg_write(A_MAINT_CMD, $urandom);
      idle(60);
      if (maint_starts != starts + 1) fail("a start while busy reached the slices");
      reg_check(A_MAINT_START);
      reg_check(A_MAINT_DONE);
      for (int s = 0; s < 8; s++) begin
        if (!stall[s]) continue;
        @(negedge clk);
        maint_stall[s] = 0;
        if (s != 7 && (stall >> (s + 1)) != 0) begin
          idle(45);
          reg_check(A_MAINT_START);
        end
      end
      wait_maint(60);
      reg_check(A_MAINT_START);
      reg_check(A_MAINT_DONE);
      check_maint_cfg();
      if (round % 3 == 0) begin
        reg_write(A_MAINT_DONE, 32'h1);
        reg_check(A_MAINT_DONE);
      end
    end
    reg_write(A_MAINT_DONE, 32'h0);
    reg_check(A_MAINT_DONE);
    for (int a = 'h100; a < 'h400; a += 4) reg_check(12'(a));
  endtask

  initial begin
    string test;
    int seed;
    psel        = 0;
    penable     = 0;
    pwrite      = 0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    fault_rec   = '0;
    error_valid = '0;
    error_addr  = '0;
    l1_idle     = '1;
    slice_idle  = '1;
    model_reset();
    if (!$value$plusargs("test=%s", test)) test = "regs";
    verbose = $test$plusargs("verbose");
    idle(5);
    rst_n <= 1'b1;
    idle(2);
    case (test)
      "regs": test_regs();
      "counters": test_counters();
      "errors": test_errors();
      "faults": test_faults();
      "apply": test_apply();
      "maint": test_maint();
      "all": begin
        test_regs();
        test_counters();
        test_errors();
        test_faults();
        test_apply();
        test_maint();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    idle(5);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
