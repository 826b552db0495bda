  localparam logic [29:0] MODEL_REGION = REGION + 30'hF0_0000;

  // reads and writes of up to two watched lines, each on its own channel
  logic [36:0] pm_line_addr[2] = '{'1, '1};
  int pm_channel[2] = '{0, 0};
  longint pm_ar_at[2];
  longint pm_r_at[2];
  longint pm_aw_at[2];
  longint pm_b_at[2];
  int pm_writes_open[2];
  logic [AXI_ID_W-1:0] pm_read_id[2];
  logic [AXI_ID_W-1:0] pm_write_id[2];

  function automatic void pm_watch(input int w, input logic [32:0] line);
    pm_line_addr[w] = data_addr_of(line);
    pm_channel[w] = int'(slice_of(line));
    pm_ar_at[w] = -1;
    pm_r_at[w] = -1;
    pm_aw_at[w] = -1;
    pm_b_at[w] = -1;
    pm_writes_open[w] = 0;
  endfunction

  function automatic bit pm_in_line(input int w, input logic [36:0] a);
    return a >= pm_line_addr[w] && a < pm_line_addr[w] + 37'd128;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < 2; w++) begin
        automatic int c = pm_channel[w];
        automatic logic [AXI_ID_W-1:0] ar_id = axi_arid[AXI_ID_W*c+:AXI_ID_W];
        automatic logic [AXI_ID_W-1:0] r_id = axi_rid[AXI_ID_W*c+:AXI_ID_W];
        automatic logic [AXI_ID_W-1:0] aw_id = axi_awid[AXI_ID_W*c+:AXI_ID_W];
        automatic logic [AXI_ID_W-1:0] b_id = axi_bid[AXI_ID_W*c+:AXI_ID_W];
        if (pm_line_addr[w] == '1) continue;

        // first data read of the line, and its last beat
        if (pm_ar_at[w] < 0 && axi_arvalid[c] && axi_arready[c] && !ar_id[AXI_ID_W-1] &&
            pm_in_line(w, axi_araddr[37*c+:37])) begin
          pm_ar_at[w] = cycle;
          pm_read_id[w] = ar_id;
        end else if (pm_ar_at[w] >= 0 && pm_r_at[w] < 0 && axi_rvalid[c] && axi_rready[c] &&
                     axi_rlast[c] && r_id == pm_read_id[w]) begin
          pm_r_at[w] = cycle;
        end

        // writes of the line, and the last write response
        if (axi_awvalid[c] && axi_awready[c] && pm_in_line(w, axi_awaddr[37*c+:37])) begin
          if (pm_aw_at[w] < 0) pm_aw_at[w] = cycle;
          pm_write_id[w] = aw_id;
          pm_writes_open[w]++;
        end
        if (pm_writes_open[w] > 0 && axi_bvalid[c] && axi_bready[c] && b_id == pm_write_id[w]) begin
          pm_writes_open[w]--;
          pm_b_at[w] = cycle;
        end
      end
    end
  end

  // the host writes a line through the backdoor in the cycle its probe is answered
  bit pm_host_armed = 0;
  logic [7:0] pm_host_probe;
  logic [32:0] pm_host_line;
  logic [1023:0] pm_host_data;
  longint pm_host_at = -1;

  always @(posedge clk) begin
    if (rst_n && pm_host_armed && probe_rsp_valid && probe_rsp_ready && probe_rsp_id == pm_host_probe) begin
      host_write(pm_host_line, '1, pm_host_data);
      pm_host_at = cycle;
      pm_host_armed = 0;
    end
  end

  task automatic pm_wait_taken(input int s, input logic [32:0] line, output longint taken);
    do @(posedge clk); while (!(sm_req_valid[s] && sm_req_ready[s] && sm_req_line[33*s+:33] == line));
    taken = cycle;
  endtask

  // A load of X waits in the ingress of slice 5 behind tenant 0's quota of four MSHRs, and the
  // host probes X meanwhile. The probe must wait for the load, and the host write made when the
  // probe is answered must not reach the load.
  localparam int PM_PROBE_SLICE = 5;
  localparam int PM_READ_CYCLES = 600;
  localparam logic [7:0] PM_PROBE_ID = 8'h40;

  // the l1 hands a miss to the crossbar about six cycles after the sm handshake
  localparam int PM_PROBE_AFTER_LOAD = 26;

  task automatic t_pm_probe_load_order();
    logic [32:0] x;
    logic [1023:0] original;
    longint taken;
    wbl_rsp_t rsp;
    x = stim.ln(PM_PROBE_SLICE, MODEL_REGION + 30'h100);
    apb_write(treg(0, TREG_SHADOW_QUOTA), 32'd4);
    apply_tenants(8'h01);
    expect_reg(treg(0, TREG_QUOTA), 32'd4, "QUOTA of tenant 0");
    mem_set_latency(PM_READ_CYCLES, PM_READ_CYCLES, PM_READ_CYCLES);
    wait (probe_req_ready);
    repeat (4) @(posedge clk);

    original = mem_line(x);
    pm_watch(0, x);
    pm_host_line = x;
    pm_host_data = ~original;
    pm_host_probe = PM_PROBE_ID;
    pm_host_at = -1;
    pm_host_armed = 1;
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] other = stim.ln(PM_PROBE_SLICE, MODEL_REGION + 30'h200 + 30'(k));
      push(0, stim.rq_load(0, k, other));
      pm_wait_taken(0, other, taken);
    end
    drop_warp(0, 8);
    push(0, stim.rq_load(0, 8, x));
    pm_wait_taken(0, x, taken);
    repeat (PM_PROBE_AFTER_LOAD) @(posedge clk);
    probe_send(PM_PROBE_ID, x, 1);
    probe_expect(PM_PROBE_ID, ST_OKAY, 20_000);
    take_rsp(0, 8, rsp);
    wait_idle();

    $display("INFO load of X taken at %0d, probe sent at %0d, read of X issued at %0d and returned at %0d",
             taken, probe_sent_at[PM_PROBE_ID], pm_ar_at[0], pm_r_at[0]);
    $display("INFO probe answered at %0d, host write at %0d", probe_answered_at[PM_PROBE_ID], pm_host_at);
    $display("FIGURE pm_probe_load_order_probe_cycles %0d", probe_answered_at[PM_PROBE_ID] - probe_sent_at[PM_PROBE_ID]);
    if (pm_ar_at[0] < 0 || pm_r_at[0] < 0) fail("no memory read of X seen");
    else if (pm_ar_at[0] <= probe_sent_at[PM_PROBE_ID])
      fail($sformatf("X was read at %0d, before the probe was sent at %0d, so the load did not wait behind the quota",
                     pm_ar_at[0], probe_sent_at[PM_PROBE_ID]));
    if (probe_answered_at[PM_PROBE_ID] >= 0 && probe_answered_at[PM_PROBE_ID] <= pm_r_at[0])
      fail($sformatf("probe of X answered at %0d, before the earlier load of X had read memory (read returned at %0d)",
                     probe_answered_at[PM_PROBE_ID], pm_r_at[0]));
    expect_okay(rsp, "load of X");
    if (rsp.data !== original) begin
      if (rsp.data === pm_host_data)
        fail("load of X returned the host write made when the later probe was answered");
      else fail("load of X returned neither the value before the host write nor the host write");
    end
  endtask

  // An atomic add of tenant 3 parks on an absent system line X of slice 6, and a system release
  // fence of the tenant follows it. The fence must wait for the atomic's write response.
  localparam int PM_ATOMIC_SLICE = 6;
  localparam int PM_BASE_LATENCY = 20;
  localparam int PM_ATOMIC_READ = 600;
  localparam int PM_WRITE_DELAY = 400;
  localparam int PM_FENCE_AFTER_ATOMIC = 40;
  localparam logic [63:0] PM_ADDEND = 64'h0000_0001_0000_0003;

  task automatic t_pm_release_parked_atomic();
    logic [32:0] x;
    logic [36:0] a;
    logic [63:0] old;
    logic [63:0] held;
    logic [1023:0] data;
    longint atomic_taken;
    longint offered;
    longint answered;
    wbl_rsp_t fence_rsp;
    wbl_rsp_t atomic_rsp;
    x = stim.ln(PM_ATOMIC_SLICE, MODEL_REGION + 30'h400);
    a = data_addr_of(x);
    set_sys_window(3, MODEL_REGION + 30'h400, 64);
    mem_set_latency(PM_BASE_LATENCY, PM_BASE_LATENCY, PM_BASE_LATENCY);
    mem_set_slow(PM_ATOMIC_SLICE, a, a + 37'd127, PM_ATOMIC_READ - PM_BASE_LATENCY);
    mem_set_write_delay(PM_WRITE_DELAY);

    data = mem_line(x);
    old = data[63:0];
    pm_watch(0, x);
    drop_warp(1, 0);
    push(1, stim.rq_atomic(3, 0, x, AMO_ADD, 1, 0, PM_ADDEND, 64'd0));
    pm_wait_taken(1, x, atomic_taken);
    repeat (PM_FENCE_AFTER_ATOMIC) @(posedge clk);
    timed_req(0, stim.rq_fence(3, 0, SEM_RELEASE, SCOPE_SYS), fence_rsp, offered, answered);
    data = mem_line(x);
    held = data[63:0];
    take_rsp(1, 0, atomic_rsp);
    wait_idle();

    $display("INFO atomic taken at %0d, read of X issued at %0d and returned at %0d", atomic_taken, pm_ar_at[0],
             pm_r_at[0]);
    $display("INFO write of X issued at %0d, write response at %0d, fence offered at %0d and answered at %0d",
             pm_aw_at[0], pm_b_at[0], offered, answered);
    $display("FIGURE pm_release_parked_atomic_fence_cycles %0d", answered - offered);
    expect_okay(fence_rsp, "system release fence");
    expect_okay(atomic_rsp, "atomic add on X");
    if (pm_ar_at[0] < 0 || pm_ar_at[0] >= offered)
      fail($sformatf("the atomic's read of X (at %0d) was not issued before the fence was offered at %0d",
                     pm_ar_at[0], offered));
    if (pm_b_at[0] < 0) fail("no write of X seen");
    else if (answered <= pm_b_at[0])
      fail($sformatf("system release answered at %0d, before the write response of the parked atomic at %0d",
                     answered, pm_b_at[0]));
    if (atomic_rsp.data[63:0] !== old)
      fail($sformatf("atomic returned %h, expected the old value %h", atomic_rsp.data[63:0], old));
    if (held !== old + PM_ADDEND)
      fail($sformatf("memory held %h at the fence's answer, expected the sum %h", held, old + PM_ADDEND));
  endtask

  // A system release fence of tenant 3 is followed by an atomic of the tenant that misses on an
  // absent system line X, so the atomic is ordered after the marker and the fence must not wait
  // for it. In the second case a write-through of Y holds the marker of the same slice, and the
  // atomic must park while the marker waits for Y, or the case is not reached.
  localparam int PM_LATER_READ = 1000;
  localparam int PM_ATOMIC_AFTER_FENCE = 24;
  localparam int PM_ATOMIC_BEHIND_WRITE = 100;

  task automatic pm_release_then_atomic(input string name, input bit write_ahead, input logic [29:0] local_x);
    logic [32:0] x;
    logic [32:0] y;
    logic [36:0] a;
    longint offered;
    longint answered;
    longint atomic_taken;
    wbl_rsp_t rsp;
    wbl_rsp_t atomic_rsp;
    x = stim.ln(PM_ATOMIC_SLICE, local_x);
    y = stim.ln(PM_ATOMIC_SLICE, local_x + 30'h20);
    a = data_addr_of(x);
    mem_set_slow(PM_ATOMIC_SLICE, a, a + 37'd127, PM_LATER_READ - PM_BASE_LATENCY);
    while (memory_busy()) @(posedge clk);

    pm_watch(0, x);
    pm_watch(1, y);
    if (write_ahead) do_req(0, stim.rq_store(3, 0, y, '1, stim.random_line()), rsp);
    drop_warp(1, 0);
    fork
      timed_req(0, stim.rq_fence(3, 0, SEM_RELEASE, SCOPE_SYS), rsp, offered, answered);
      begin
        do @(posedge clk); while (!sm_req_valid[0]);
        repeat (write_ahead ? PM_ATOMIC_BEHIND_WRITE : PM_ATOMIC_AFTER_FENCE) @(posedge clk);
        push(1, stim.rq_atomic(3, 0, x, AMO_ADD, 1, 0, PM_ADDEND, 64'd0));
        pm_wait_taken(1, x, atomic_taken);
      end
    join
    take_rsp(1, 0, atomic_rsp);
    wait_idle();

    $display("INFO %s: fence offered at %0d and answered at %0d", name, offered, answered);
    $display("INFO %s: atomic taken at %0d, read of X issued at %0d and returned at %0d", name, atomic_taken,
             pm_ar_at[0], pm_r_at[0]);
    if (write_ahead)
      $display("INFO %s: write of Y issued at %0d, write response at %0d", name, pm_aw_at[1], pm_b_at[1]);
    $display("FIGURE %s_fence_cycles %0d", name, answered - offered);
    expect_okay(rsp, "system release fence");
    expect_okay(atomic_rsp, "atomic add on X");
    if (pm_ar_at[0] < 0 || pm_r_at[0] < 0) begin
      fail($sformatf("%s: no read of X seen", name));
      return;
    end
    if (pm_ar_at[0] >= answered)
      $display("INFO %s: the atomic missed only after the fence was answered, so it did not meet the marker",
               name);
    if (answered >= pm_r_at[0])
      fail($sformatf("%s: system release answered at %0d, after the read of the later atomic returned at %0d",
                     name, answered, pm_r_at[0]));
    if (write_ahead) begin
      if (pm_b_at[1] < 0) fail($sformatf("%s: no write of Y seen", name));
      else if (answered <= pm_b_at[1])
        fail($sformatf("%s: system release answered at %0d, before the write response of Y at %0d", name,
                       answered, pm_b_at[1]));
      else if (pm_ar_at[0] >= pm_b_at[1])
        fail($sformatf({"%s: the atomic, taken at %0d, read X only at %0d, after Y's write response at %0d, ",
                        "so it never parked while the marker waited and the release rule was not exercised"},
                       name, atomic_taken, pm_ar_at[0], pm_b_at[1]));
    end
  endtask

  task automatic t_pm_release_later_atomic();
    wbl_rsp_t rsp;
    set_sys_window(3, MODEL_REGION + 30'h800, 256);

    // the ports open only after the reset walk, which would line the fence and the atomic up
    do_req(0, stim.rq_fence(3, 0, SEM_RELEASE, SCOPE_SYS), rsp);
    mem_set_latency(PM_BASE_LATENCY, PM_BASE_LATENCY, PM_BASE_LATENCY);
    mem_set_write_delay(PM_WRITE_DELAY);
    pm_release_then_atomic("pm_release_later_atomic", 0, MODEL_REGION + 30'h800);
    pm_release_then_atomic("pm_release_later_atomic_write_ahead", 1, MODEL_REGION + 30'h880);
  endtask

  task automatic model_test(input string name, output bit found);
    found = 1;
    case (name)
      "pm_probe_load_order": t_pm_probe_load_order();
      "pm_release_parked_atomic": t_pm_release_parked_atomic();
      "pm_release_later_atomic": t_pm_release_later_atomic();
      default: found = 0;
    endcase
  endtask
