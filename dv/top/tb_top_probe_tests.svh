  // shadow apply, host probe and maintenance tests

  localparam logic [11:0] REG_APPLY = 12'h040;
  localparam logic [11:0] REG_APPLY_DONE = 12'h044;
  localparam logic [11:0] TREG_SHADOW_WAY_MASK = 12'h70;
  localparam logic [11:0] TREG_SHADOW_WEIGHT = 12'h74;
  localparam logic [11:0] TREG_SHADOW_QUOTA = 12'h78;

  // the active values of a tenant may change only while every l1 and slice
  // reports it idle
  int apply_copies[8];
  logic [127:0] way_seen;
  logic [63:0] weight_seen;
  logic [55:0] quota_seen;
  always @(posedge clk) begin
    way_seen    <= u_dut.cfg_way_mask;
    weight_seen <= u_dut.cfg_weight;
    quota_seen  <= u_dut.cfg_quota;
    if (rst_n) begin
      for (int t = 0; t < 8; t++) begin
        if (way_seen[16*t+:16] !== u_dut.cfg_way_mask[16*t+:16] ||
            weight_seen[8*t+:8] !== u_dut.cfg_weight[8*t+:8] ||
            quota_seen[7*t+:7] !== u_dut.cfg_quota[7*t+:7]) begin
          apply_copies[t]++;
          for (int u = 0; u < NSM; u++)
            if (!u_dut.l1_tenant_idle[u*8+t]) fail($sformatf("tenant %0d applied while l1 %0d busy", t, u));
          for (int u = 0; u < NSLICE; u++)
            if (!u_dut.slice_tenant_idle[u*8+t])
              fail($sformatf("tenant %0d applied while slice %0d busy", t, u));
        end
      end
    end
  end

  task automatic wait_apply(input int t, input int limit);
    logic [31:0] v;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_APPLY, v);
      polls++;
      if (polls > limit) begin
        fail($sformatf("apply of tenant %0d not done after %0d polls", t, limit));
        return;
      end
    end while (v[t]);
    apb_read(REG_APPLY_DONE, v);
    if (!v[t]) fail($sformatf("APPLY_DONE bit %0d not set", t));
  endtask

  task automatic t_shadow_apply_traffic();
    int tenant_of[NSM];
    logic [31:0] v;
    int copies_before;
    foreach (tenant_of[s]) tenant_of[s] = (s < 8) ? 1 : 2;
    mem_set_latency(40, 120, 0);

    // shadows alone change nothing
    apb_write(treg(1, TREG_SHADOW_WAY_MASK), 32'h0000_00FF);
    apb_write(treg(1, TREG_SHADOW_WEIGHT), 32'd4);
    apb_write(treg(1, TREG_SHADOW_QUOTA), 32'd8);
    traffic_private(120, 24, tenant_of, REGION + 30'h40_0000, 1);
    repeat (400) @(posedge clk);
    expect_reg(treg(1, TREG_WAY_MASK), 32'h0000_FFFF, "WAY_MASK before the apply");
    expect_reg(treg(1, TREG_WEIGHT), 32'd16, "WEIGHT before the apply");
    expect_reg(treg(1, TREG_QUOTA), 32'd68, "QUOTA before the apply");
    if (u_dut.cfg_quota[7*1+:7] !== 7'd68) fail("quota changed by a shadow write");

    // apply under traffic; the held tenant's requests all complete first
    copies_before = apply_copies[1];
    apb_write(REG_APPLY, 32'h0000_0002);
    repeat (3) @(posedge clk);
    if (!u_dut.cfg_tenant_hold[1]) fail("no hold after the apply write");
    if (u_dut.cfg_tenant_hold[2]) fail("tenant 2 held by tenant 1's apply");
    wait_apply(1, 20000);
    if (apply_copies[1] != copies_before + 1)
      fail($sformatf("%0d copies for one apply", apply_copies[1] - copies_before));
    expect_reg(treg(1, TREG_WAY_MASK), 32'h0000_00FF, "WAY_MASK after the apply");
    expect_reg(treg(1, TREG_WEIGHT), 32'd4, "WEIGHT after the apply");
    expect_reg(treg(1, TREG_QUOTA), 32'd8, "QUOTA after the apply");
    if (u_dut.cfg_quota[7*1+:7] !== 7'd8) fail("active quota not taken from the shadow");
    if (u_dut.cfg_weight[8*1+:8] !== 8'd4) fail("active weight not taken from the shadow");
    apb_write(REG_APPLY_DONE, 32'h0000_0002);
    expect_reg(REG_APPLY_DONE, 32'h0, "APPLY_DONE after the clear");

    // traffic goes on under the new values, then a second apply restores them
    traffic_private(80, 24, tenant_of, REGION + 30'h44_0000, 1);
    repeat (200) @(posedge clk);
    apb_write(treg(1, TREG_SHADOW_WAY_MASK), 32'h0000_FFFF);
    apb_write(treg(1, TREG_SHADOW_WEIGHT), 32'd16);
    apb_write(treg(1, TREG_SHADOW_QUOTA), 32'd68);
    apb_write(REG_APPLY, 32'h0000_0006);
    wait_apply(1, 20000);
    wait_apply(2, 20000);
    wait_idle();
    expect_reg(treg(1, TREG_QUOTA), 32'd68, "QUOTA after the second apply");
  endtask

  // reset lands while an apply waits for a busy tenant; the first cycle after
  // reset carries an sm request and an apb access
  task automatic t_reset_mid_apply();
    int tenant_of[NSM];
    logic [31:0] v;
    bit err;
    int copies_before;
    foreach (tenant_of[s]) tenant_of[s] = 3;
    mem_set_latency(200, 300, 0);
    apb_write(treg(3, TREG_SHADOW_QUOTA), 32'd6);
    traffic_private(40, 16, tenant_of, REGION + 30'h48_0000, 0);
    repeat (300) @(posedge clk);
    apb_write(REG_APPLY, 32'h0000_0008);
    repeat (2) @(posedge clk);
    if (!u_dut.cfg_tenant_hold[3]) fail("no hold after the apply write");
    fork
      reset_block(8, 1);
      begin
        // the setup phase is presented in the last reset cycle, so the access
        // phase falls in the first cycle after reset
        wait (rst_n === 1'b0);
        repeat (8) @(posedge clk);
        u_apb.read(REG_APPLY, v, err);
        if (err || v !== 32'h0) fail($sformatf("APPLY read %h err %0d in the first cycle after reset", v, err));
      end
    join
    if (u_dut.cfg_tenant_hold !== 8'h0) fail("hold survived the reset");
    expect_reg(treg(3, TREG_QUOTA), 32'd68, "QUOTA after reset");
    expect_reg(treg(3, TREG_SHADOW_QUOTA), 32'd68, "SHADOW_QUOTA after reset");
    expect_reg(REG_APPLY_DONE, 32'h0, "APPLY_DONE after reset");
    mem_set_latency(40, 120, 0);
    wait_idle();

    // an apply after reset completes normally; a shadow write during it is taken, and a second
    // write of the apply bit while it is in progress has no effect
    mem_set_latency(200, 300, 0);
    traffic_private(40, 16, tenant_of, REGION + 30'h4C_0000, 0);
    repeat (200) @(posedge clk);
    copies_before = apply_copies[3];
    apb_write(treg(3, TREG_SHADOW_QUOTA), 32'd6);
    apb_write(REG_APPLY, 32'h0000_0008);
    expect_reg(REG_APPLY, 32'h0000_0008, "APPLY while the tenant is busy");
    apb_write(treg(3, TREG_SHADOW_QUOTA), 32'd7);
    apb_write(REG_APPLY, 32'h0000_0008);
    wait_apply(3, 20000);
    if (apply_copies[3] != copies_before + 1)
      fail($sformatf("%0d copies for an apply written twice", apply_copies[3] - copies_before));
    expect_reg(treg(3, TREG_QUOTA), 32'd7, "QUOTA after the apply");
    wait_idle();
  endtask

  function automatic bit probe_test_known(input string name);
    return name == "shadow_apply_traffic" || name == "reset_mid_apply";
  endfunction

  task automatic run_probe_test(input string name);
    case (name)
      "shadow_apply_traffic": t_shadow_apply_traffic();
      "reset_mid_apply": t_reset_mid_apply();
      default: ;
    endcase
  endtask
