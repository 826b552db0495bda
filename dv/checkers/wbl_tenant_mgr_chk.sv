module wbl_tenant_mgr_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,
    input wire [15:0] cfg_check_mode,
    input wire [127:0] cfg_way_mask,
    input wire [ 7:0] cfg_tenant_hold,
    input wire [ 7:0] apply_copy,
    input wire [63:0] cfg_weight,
    input wire [55:0] cfg_quota,
    input wire        m_fq_read_valid,
    input wire        m_fq_read_ready,
    input wire        m_fq_pop_valid,
    input wire        m_fq_pop_ready,
    input wire        s_fq_data_valid,
    input wire        irq_error,
    input wire        err_valid_reg
);

  wire  access = s_apb_psel && s_apb_penable;
  logic setup_seen;
  always @(posedge clk) setup_seen <= s_apb_psel && !s_apb_penable;
  wire first_access = access && setup_seen;

  // slave side of the apb protocol
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> access)
  else $error("pready outside an access phase");

  a_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |-> !s_apb_pready)
  else $error("pready in the first access cycle");

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else $error("pslverr without pready");

  // manager side, checked so a broken testbench is caught here
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      access
  ) |-> $past(
      s_apb_psel && !s_apb_penable
  ))
  else $error("access phase without setup phase");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) access && !s_apb_pready |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_psel
  ))
  else $error("apb address, direction or select changed during access");

  // write data and strobes are driven only in write transfers
  a_wdata_stable_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready && s_apb_pwrite |=> $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else $error("apb write data or strobes changed during a write access");

  // fault queue read: data exactly one cycle after the read is taken
  a_fq_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fq_read_valid && !m_fq_read_ready |=> m_fq_read_valid)
  else $error("fault queue read dropped");

  a_fq_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fq_pop_valid && !m_fq_pop_ready |=> m_fq_pop_valid)
  else $error("fault queue pop dropped");

  a_fq_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n) s_fq_data_valid == $past(
      m_fq_read_valid && m_fq_read_ready
  ))
  else $error("fault queue data not one cycle after the read");

  // configuration field invariants
  genvar t;
  generate
    for (t = 0; t < 8; t = t + 1) begin : g_cfg
      a_mode_legal :
      assert property (@(posedge clk) disable iff (!rst_n) cfg_check_mode[2*t+:2] != 2'd3)
      else $error("tenant %0d check mode 3", t);

      a_weight_nonzero :
      assert property (@(posedge clk) disable iff (!rst_n) cfg_weight[8*t+:8] != 8'd0)
      else $error("tenant %0d weight 0", t);

      // active values move only with the apply copy, and a hold ends only there
      a_active_at_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          !$stable({cfg_way_mask[16*t+:16], cfg_weight[8*t+:8], cfg_quota[7*t+:7]}) |->
          $past(apply_copy[t]))
      else $error("tenant %0d active values changed without an apply", t);

      a_hold_ends_at_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          $fell(cfg_tenant_hold[t]) |-> $past(apply_copy[t]))
      else $error("tenant %0d hold dropped without a copy", t);

      a_copy_under_hold :
      assert property (@(posedge clk) disable iff (!rst_n) apply_copy[t] |-> cfg_tenant_hold[t])
      else $error("tenant %0d copied without a hold", t);

      a_quota_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          cfg_quota[7*t+:7] >= 7'd4 && cfg_quota[7*t+:7] <= 7'd68)
      else $error("tenant %0d quota %0d out of range", t, cfg_quota[7*t+:7]);
    end
  endgenerate

  a_irq_error :
  assert property (@(posedge clk) disable iff (!rst_n) irq_error == err_valid_reg)
  else $error("irq_error differs from the status bit");

  // every transfer ends within a bounded time; a fault-queue head read or pop can
  // wait until the queues stop taking records, at most 256 ram writes
  int unsigned wait_cycles;
  always @(posedge clk) begin
    if (!rst_n || !access || s_apb_pready) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  a_transfer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < 320)
  else $error("apb transfer stalled for %0d cycles", wait_cycles);

endmodule

bind wbl_tenant_mgr wbl_tenant_mgr_chk u_wbl_tenant_mgr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_pwdata   (s_apb_pwdata),
    .s_apb_pstrb    (s_apb_pstrb),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .cfg_check_mode (cfg_check_mode),
    .cfg_way_mask   (cfg_way_mask),
    .cfg_tenant_hold(cfg_tenant_hold),
    .apply_copy     (apply_copy),
    .cfg_weight     (cfg_weight),
    .cfg_quota      (cfg_quota),
    .m_fq_read_valid(m_fq_read_valid),
    .m_fq_read_ready(m_fq_read_ready),
    .m_fq_pop_valid (m_fq_pop_valid),
    .m_fq_pop_ready (m_fq_pop_ready),
    .s_fq_data_valid(s_fq_data_valid),
    .irq_error      (irq_error),
    .err_valid_reg  (err_valid_reg)
);
