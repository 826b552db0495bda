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
    apply_waiting[t] = 1'b1;
    do begin
      apb_read(REG_APPLY, v);
      polls++;
      if (polls > limit) begin
        fail($sformatf("apply of tenant %0d not done after %0d polls", t, limit));
        apply_waiting[t] = 1'b0;
        return;
      end
    end while (v[t]);
    apply_waiting[t] = 1'b0;
    last_progress_cycle = cycle;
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

  // host probe checks: when a checked probe is answered, no write of its line is outstanding at
  // the axi port and memory holds the line as the reference model expects
  logic [32:0] probe_line_of[256];
  bit probe_checked[256];
  longint probe_sent_at[256];
  longint probe_answered_at[256];

  function automatic bit line_write_pending(input logic [32:0] line);
    logic [36:0] a;
    a = data_addr_of(line);
    case (slice_of(line))
      0: return g_mem[0].u_mem.write_outstanding(a, 1);
      1: return g_mem[1].u_mem.write_outstanding(a, 1);
      2: return g_mem[2].u_mem.write_outstanding(a, 1);
      3: return g_mem[3].u_mem.write_outstanding(a, 1);
      4: return g_mem[4].u_mem.write_outstanding(a, 1);
      5: return g_mem[5].u_mem.write_outstanding(a, 1);
      6: return g_mem[6].u_mem.write_outstanding(a, 1);
      default: return g_mem[7].u_mem.write_outstanding(a, 1);
    endcase
  endfunction

  logic [32:0] probe_check_line;

  always @(posedge clk) begin
    if (rst_n && probe_rsp_valid && probe_rsp_ready) begin
      probe_answered_at[probe_rsp_id] = cycle;
      if (probe_checked[probe_rsp_id]) begin
        probe_check_line = probe_line_of[probe_rsp_id];
        if (line_write_pending(probe_check_line))
          fail($sformatf("probe %0d of line 0x%h answered with a write of the line outstanding", probe_rsp_id,
                         probe_check_line));
        if (probe_rsp_status == ST_OKAY && mem_line(probe_check_line) !== model.probe_expected_memory(probe_check_line))
          fail($sformatf("probe %0d of line 0x%h answered before memory holds the line", probe_rsp_id,
                         probe_check_line));
        probe_checked[probe_rsp_id] = 0;
      end
    end
  end

  // reset is synchronous, so the port is quiet from the first reset edge on
  int probe_reset_edges = 0;
  always @(posedge clk) begin
    probe_reset_edges <= rst_n ? 0 : probe_reset_edges + 1;
    if (!rst_n && probe_reset_edges >= 1 && (probe_req_ready || probe_rsp_valid)) fail("probe port active in reset");
  end

  task automatic probe_send(input logic [7:0] id, input logic [32:0] line, input bit check);
    probe_line_of[id] = line;
    probe_checked[id] = check;
    probe_answered_at[id] = -1;
    probe_sent_at[id] = cycle;
    u_probe.probe(id, line);
  endtask

  task automatic probe_expect(input logic [7:0] id, input logic [1:0] expected, input int limit = 20000);
    logic [1:0] st;
    bit got;
    got = 0;
    fork
      begin
        u_probe.wait_done(id, st);
        got = 1;
      end
      begin
        repeat (limit) @(posedge clk);
      end
    join_any
    disable fork;
    if (!got) fail($sformatf("probe %0d of line 0x%h not answered within %0d cycles", id, probe_line_of[id], limit));
    else if (st != expected)
      fail($sformatf("probe %0d of line 0x%h answered %0d, expected %0d", id, probe_line_of[id], st, expected));
  endtask

  task automatic probe_line(input logic [7:0] id, input logic [32:0] line, input logic [1:0] expected);
    probe_send(id, line, 1);
    probe_expect(id, expected);
  endtask

  // absent, clean and dirty lines; a load after the probe reads memory again
  task automatic t_host_probe();
    wbl_rsp_t rsp;
    longint worst_absent;
    worst_absent = 0;
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] absent = stim.ln(k, REGION + 30'hF200 + 30'(k));
      automatic logic [32:0] clean = stim.ln(k, REGION + 30'hF300 + 30'(k));
      automatic logic [32:0] dirty = stim.ln(k, REGION + 30'hF400 + 30'(k));
      automatic longint reads;
      probe_line(8'(3 * k), absent, ST_OKAY);
      if (probe_answered_at[3 * k] - probe_sent_at[3 * k] > worst_absent)
        worst_absent = probe_answered_at[3 * k] - probe_sent_at[3 * k];
      do_req(k, stim.rq_load(0, 0, clean), rsp);
      probe_line(8'(3 * k + 1), clean, ST_OKAY);
      do_req(k, stim.rq_store(0, 1, dirty, '1, stim.random_line()), rsp);
      do_req(k, stim.rq_store(0, 1, dirty, stim.sector_be(4'b0100), stim.random_line()), rsp);
      wait_idle();
      probe_line(8'(3 * k + 2), dirty, ST_OKAY);
      reads = axi_rd_data_bursts[k];
      do_req(8 + k, stim.rq_load(0, 2, dirty), rsp);
      do_req(8 + k, stim.rq_load(0, 3, clean), rsp);
      if (axi_rd_data_bursts[k] - reads != 2)
        fail($sformatf("slice %0d: %0d line reads after the probes, expected 2", k, axi_rd_data_bursts[k] - reads));
    end
    $display("FIGURE probe_absent_latency_cycles %0d", worst_absent);
    wait_idle();
  endtask

  // the probe meets the pending fill of a load, and a later load of the line misses again
  task automatic t_cc_probe_fill_pending();
    mem_set_latency(600, 600, 600);

    // both ports open together after the tag RAM clear, and the probe would overtake the load
    wait (probe_req_ready);
    repeat (4) @(posedge clk);
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] x = stim.ln(k, REGION + 30'hF800 + 30'(k));
      automatic longint reads = axi_rd_data_bursts[k];
      automatic longint issued = cycle;
      push(k, stim.rq_load(0, 0, x));
      repeat (100) @(posedge clk);
      probe_send(8'(k), x, 1);
      repeat (20) @(posedge clk);
      push(8 + k, stim.rq_load(0, 0, x));
      probe_expect(8'(k), ST_OKAY);
      if (probe_answered_at[k] - issued < 600)
        fail($sformatf("probe of line 0x%h answered %0d cycles after the load, before its fill", x,
                       probe_answered_at[k] - issued));
      wait_idle();
      if (axi_rd_data_bursts[k] - reads != 2)
        fail($sformatf("line 0x%h read %0d times, expected 2 (the load after the probe must miss)", x,
                       axi_rd_data_bursts[k] - reads));
    end
    mem_set_latency(40, 120, 0);
  endtask

  // writes of the line still in flight when the probe arrives: a write-around, the probe's own
  // write-back, and dirty evictions from a full set
  task automatic t_pm_probe_write_around();
    wbl_rsp_t rsp;
    mem_set_write_delay(1500);
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] x = stim.ln(k, REGION + 30'hFA00 + 30'(k));
      automatic logic [127:0] be = '0;
      for (int b = 5; b < 21; b++) be[b + 32 * (k % 4)] = 1'b1;
      do_req(k, stim.rq_store(0, 0, x, be, stim.random_line()), rsp);
      probe_line(8'(k), x, ST_OKAY);
      if (probe_answered_at[k] - probe_sent_at[k] < 1500)
        fail($sformatf("probe of line 0x%h answered after %0d cycles, before the write response", x,
                       probe_answered_at[k] - probe_sent_at[k]));
    end
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] x = stim.ln(k, REGION + 30'hFB00 + 30'(k));
      do_req(k, stim.rq_store(0, 0, x, '1, stim.random_line()), rsp);
      probe_line(8'(16 + k), x, ST_OKAY);
    end
    // seventeen dirty lines of one set, so one is evicted with its write-back delayed
    for (int k = 0; k < 17; k++)
      push(k % NSM, stim.rq_store(0, k % 48, stim.ln(5, REGION + 30'h4_8000 + 30'(k * 256)), '1, stim.random_line()));
    wait_idle();
    for (int k = 0; k < 17; k++) probe_send(8'(32 + k), stim.ln(5, REGION + 30'h4_8000 + 30'(k * 256)), 1);
    for (int k = 0; k < 17; k++) probe_expect(8'(32 + k), ST_OKAY);
    mem_set_write_delay(0);
    wait_idle();
  endtask

  // a failed write-back or write-around answers BUS_ERROR; a failed fill does not
  task automatic t_probe_errors();
    wbl_rsp_t rsp;
    logic [36:0] lo;
    logic [36:0] hi;
    logic [31:0] v;
    logic [32:0] x;
    logic [32:0] y;
    logic [32:0] z;
    logic [127:0] be;
    mem_set_write_delay(600);
    x = stim.ln(3, REGION + 30'hFC00);
    y = stim.ln(3, REGION + 30'hFC01);
    lo = data_addr_of(x);
    hi = data_addr_of(y) + 37'd127;
    mem_set_write_error(3, lo, hi);
    do_req(0, stim.rq_store(0, 0, x, '1, stim.random_line()), rsp);
    probe_line(8'd1, x, model.probe_expected_status(x, 1, lo, hi));
    be = '0;
    for (int b = 40; b < 50; b++) be[b] = 1'b1;
    do_req(0, stim.rq_store(0, 0, y, be, stim.random_line()), rsp);
    probe_line(8'd2, y, model.probe_expected_status(y, 1, lo, hi));
    mem_set_write_error(3, '1, '0);
    mem_set_write_delay(0);
    for (int k = 0; k < 2000 && !irq_error; k++) @(posedge clk);
    if (!irq_error) fail("irq_error not raised after the failed write-back");
    apb_write(REG_ERR_STATUS, 32'h3);

    // the fill fails, the parked load gets BUS_ERROR and the probe has nothing to write
    z = stim.ln(4, REGION + 30'hFC10);
    lo = data_addr_of(z);
    mem_set_latency(400, 400, 400);
    mem_set_read_error(4, lo, lo + 37'd127);
    push(1, stim.rq_load(0, 0, z));
    repeat (50) @(posedge clk);
    probe_line(8'd3, z, model.probe_expected_status(z, 0, '1, '0));
    wait_idle();
    mem_set_read_error(4, '1, '0);
    mem_set_latency(40, 120, 0);
    do_req(2, stim.rq_load(0, 0, z), rsp);
    if (rsp.status != ST_OKAY) fail($sformatf("load after the failed fill: status %0d", rsp.status));
    wait_idle();
    // the data of the failed writes is lost, so x and y are not read again
    apb_read(REG_ERR_STATUS, v);
    if (v[1:0] != 2'b00) apb_write(REG_ERR_STATUS, 32'h3);
  endtask

  // several probes outstanding to one slice and to one line, then probes under traffic
  task automatic t_probe_outstanding();
    wbl_rsp_t rsp;
    int tenant_of[NSM];
    mem_set_write_delay(300);
    for (int k = 0; k < 6; k++) begin
      automatic logic [32:0] l = stim.ln(2, REGION + 30'hFD00 + 30'(k));
      if (k % 2 == 0) do_req(k, stim.rq_store(0, 0, l, '1, stim.random_line()), rsp);
    end
    for (int k = 0; k < 6; k++) probe_send(8'(10 + k), stim.ln(2, REGION + 30'hFD00 + 30'(k)), 1);
    for (int k = 0; k < 6; k++) probe_expect(8'(10 + k), ST_OKAY);
    do_req(0, stim.rq_store(0, 0, stim.ln(6, REGION + 30'hFD10), '1, stim.random_line()), rsp);
    for (int k = 0; k < 3; k++) probe_send(8'(20 + k), stim.ln(6, REGION + 30'hFD10), 1);
    for (int k = 0; k < 3; k++) probe_expect(8'(20 + k), ST_OKAY);

    // slice 2 holds four probes of dirty lines and a fifth waits for it, then slice 5 is probed
    mem_set_write_delay(1500);
    for (int k = 0; k < 5; k++) begin
      do_req(k, stim.rq_store(0, 0, stim.ln(2, REGION + 30'hFD20 + 30'(k)), '1, stim.random_line()), rsp);
    end
    for (int k = 0; k < 5; k++) probe_send(8'(30 + k), stim.ln(2, REGION + 30'hFD20 + 30'(k)), 1);
    probe_send(8'd40, stim.ln(5, REGION + 30'hFD30), 1);
    probe_expect(8'd40, ST_OKAY, 1000);
    for (int k = 0; k < 5; k++) begin
      if (probe_answered_at[30 + k] >= 0)
        fail($sformatf("probe %0d to the full slice answered before the probe to the free slice", 30 + k));
    end
    $display("INFO probe to a free slice beside a full one answered after %0d cycles",
             probe_answered_at[40] - probe_sent_at[40]);
    for (int k = 0; k < 5; k++) probe_expect(8'(30 + k), ST_OKAY);
    mem_set_write_delay(0);

    // responses held back by the host, and probes racing sm traffic on the same lines
    u_probe.ready_pct = 30;
    foreach (tenant_of[s]) tenant_of[s] = s % 4;
    fork
      traffic_private(120, 16, tenant_of, REGION + 30'h50_0000, 1);
      begin
        for (int r = 0; r < 96; r++) begin
          automatic int s = stim.urand(NSM);
          automatic int slot = stim.urand(16);
          automatic logic [7:0] id = 8'(64 + r);
          probe_send(id, stim.ln(slot % 8, REGION + 30'h50_0000 + 30'(s * 4096 + slot)), 0);
          repeat (stim.urand(40)) @(posedge clk);
        end
      end
    join
    for (int r = 0; r < 96; r++) probe_expect(8'(64 + r), ST_OKAY);
    u_probe.ready_pct = 100;
    wait_idle();
  endtask

  // a reset lands while probes wait, and a probe is presented in the first cycle after reset
  task automatic t_probe_reset();
    wbl_rsp_t rsp;
    logic [32:0] x;
    logic [32:0] y;
    x = stim.ln(1, REGION + 30'hFE00);
    y = stim.ln(1, REGION + 30'hFE01);
    mem_set_write_delay(1500);
    do_req(0, stim.rq_store(0, 0, x, '1, stim.random_line()), rsp);
    probe_send(8'd1, x, 0);
    probe_send(8'd2, stim.ln(4, REGION + 30'hFE02), 0);
    repeat (100) @(posedge clk);
    if (u_probe.done_of[1]) fail("probe of a dirty line answered before its write response");
    fork
      reset_block(8, 0);
      begin
        wait (rst_n === 1'b0);
        u_probe.flush();
        u_probe.hold_in_reset = 1;
        repeat (7) @(posedge clk);
        probe_send(8'd3, y, 1);
        u_probe.hold_in_reset = 0;
      end
    join
    probe_expect(8'd3, ST_OKAY);
    if (probe_answered_at[3] < 0) fail("probe after reset not answered");
    mem_set_write_delay(0);
    wait_idle();
    repeat (2000) @(posedge clk);
    probe_send(8'd4, x, 0);
    probe_expect(8'd4, ST_OKAY);
  endtask

  function automatic bit probe_test_known(input string name);
    return name == "shadow_apply_traffic" || name == "reset_mid_apply" || name == "host_probe" ||
        name == "cc_probe_fill_pending" || name == "pm_probe_write_around" || name == "probe_errors" ||
        name == "probe_outstanding" || name == "probe_reset";
  endfunction

  task automatic run_probe_test(input string name);
    case (name)
      "shadow_apply_traffic": t_shadow_apply_traffic();
      "reset_mid_apply": t_reset_mid_apply();
      "host_probe": t_host_probe();
      "cc_probe_fill_pending": t_cc_probe_fill_pending();
      "pm_probe_write_around": t_pm_probe_write_around();
      "probe_errors": t_probe_errors();
      "probe_outstanding": t_probe_outstanding();
      "probe_reset": t_probe_reset();
      default: ;
    endcase
  endtask
