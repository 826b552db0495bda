  // streams and races around the pick skid, the mshr query, the tag cache and the probe order

  localparam logic [29:0] VF_REGION = REGION + 30'hA0_0000;

  // every line a test touches, checked in memory at its end
  logic [32:0] vf_lines[$];
  bit vf_listed[logic [32:0]];

  function automatic void vf_add(input logic [32:0] line);
    if (vf_listed.exists(line)) return;
    vf_listed[line] = 1;
    vf_lines.push_back(line);
  endfunction

  // everything written back, then data and, when asked, tags against the model
  task automatic vf_finish(input string name, input bit with_tags);
    longint cycles;
    mix_quiesce();
    maint_program(MAINT_FLUSH, SEL_ALL, 0, '0, '0, 16);
    maint_run(400000, cycles);
    mix_quiesce();
    foreach (vf_lines[i])
      model.check_memory(vf_lines[i], mem_line(vf_lines[i]), ms_memory_tags(vf_lines[i]),
                         with_tags, {name, ": final memory"});
  endtask

  function automatic wbl_req_t vf_atomic(input int t, input int w, input logic [32:0] line,
                                         input int element, input logic [1:0] sem);
    logic [3:0] amo;
    bit wide;
    amo = 4'(stim.urand(11));
    wide = (amo == AMO_FADD) ? 1'b0 : 1'(stim.urand(2));
    return stim.rq_atomic(t, w, line, amo, wide, wide ? 8 * (element % 16) : 4 * (element % 32),
                          random_operand(amo), stim.next_data(), 4'h0, sem, SCOPE_GPU);
  endfunction

  // one request of a stream on a shared line: loads, stores, write-arounds, atomics, tag stores
  function automatic wbl_req_t vf_hot_req(input int t, input logic [32:0] line);
    int kind;
    int w;
    logic [3:0] sect;
    kind = stim.urand(100);
    w = stim.urand(NUM_WARP);
    sect = 4'(1 + stim.urand(15));
    if (kind < 30) return stim.rq_load(t, w, line, sect);
    if (kind < 40) return stim.rq_load(t, w, line, sect, SEM_ACQUIRE, SCOPE_GPU);
    if (kind < 58) return stim.rq_store(t, w, line, stim.sector_be(sect), stim.random_line());
    if (kind < 72) return stim.rq_store(t, w, line, mix_partial_be(), stim.random_line());
    if (kind < 94) return vf_atomic(t, w, line, stim.urand(4), SEM_RELAXED);
    return stim.rq_tag_store(t, w, line, sect, 4'(stim.urand(16)));
  endfunction

  // Tenant 1 streams at full rate from twelve sms through slice 3 while a flush of tenant 1
  // runs, and tenant 2 streams beside it. The cold lines were made dirty before the command and
  // are only loaded during it, so memory must hold them when it is done.
  task automatic t_vf_flush_tenant_stream();
    logic [32:0] hot[$];
    logic [32:0] cold[$];
    logic [32:0] other[$];
    int weights[4] = '{1, 16, 4, 64};
    longint cycles;
    int stale;
    mem_set_latency(0, 0, 120);
    mem_set_stall(0);
    for (int k = 0; k < 16; k++) hot.push_back(stim.ln(3, VF_REGION + 30'(k)));
    for (int k = 0; k < 24; k++) cold.push_back(stim.ln(3, VF_REGION + 30'h100 + 30'(k)));
    for (int k = 0; k < 16; k++) other.push_back(stim.ln(3, VF_REGION + 30'h200 + 30'(k)));
    foreach (hot[i]) vf_add(hot[i]);
    foreach (cold[i]) vf_add(cold[i]);
    foreach (other[i]) vf_add(other[i]);
    for (int s = 0; s < NSM; s++) set_gap(s, 0);

    for (int round = 0; round < 4; round++) begin
      foreach (cold[k]) begin
        push(k % 12, stim.rq_store(1, k, cold[k], '1, stim.random_line()));
        push(k % 12, stim.rq_store(1, k, cold[k], mix_partial_be(), stim.random_line()));
      end
      wait_idle();

      for (int s = 0; s < 12; s++) begin
        for (int n = 0; n < 300; n++) begin
          if (stim.urand(100) < 20) begin
            automatic logic [32:0] line = cold[stim.urand(cold.size())];
            if (stim.urand(2) == 0) push(s, stim.rq_load(1, stim.urand(NUM_WARP), line));
            else push(s, stim.rq_load(1, stim.urand(NUM_WARP), line, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
          end else push(s, vf_hot_req(1, hot[stim.urand(hot.size())]));
        end
      end
      for (int s = 12; s < NSM; s++)
        for (int n = 0; n < 300; n++) push(s, vf_hot_req(2, other[stim.urand(other.size())]));
      repeat (100 + stim.urand(400)) @(posedge clk);

      maint_program(MAINT_FLUSH, SEL_TENANT, 1, '0, '0, weights[round]);
      maint_run(400000, cycles);
      stale = 0;
      foreach (cold[k])
        if (!model.maint_flushed(cold[k], mem_line(cold[k]))) begin
          stale++;
          if (stale <= 4)
            fail($sformatf("vf_flush_tenant_stream round %0d: cold line 0x%h not in memory after the flush",
                           round, cold[k]));
        end
      $display("INFO vf_flush_tenant_stream: round %0d, walk weight %0d, flush %0d cycles, %0d of %0d cold lines stale",
               round, weights[round], cycles, stale, cold.size());
      wait_idle(2_000_000);
    end
    vf_finish("vf_flush_tenant_stream", 1);
  endtask

  // Tenant 1 streams through slice 3 from ten sms, half of it on system lines, while two sms
  // of the tenant run system acquires and releases, so its channel is squashed by the markers
  // while its picks stream. Tenant 2 streams beside it.
  task automatic t_vf_acquire_squash_stream();
    logic [32:0] hot[$];
    logic [32:0] sys[$];
    logic [32:0] other[$];
    mem_set_latency(0, 0, 120);
    mem_set_stall(0);
    set_sys_window(1, VF_REGION + 30'h400, 16);
    for (int k = 0; k < 8; k++) hot.push_back(stim.ln(3, VF_REGION + 30'h300 + 30'(k)));
    for (int k = 0; k < 8; k++) sys.push_back(stim.ln(3, VF_REGION + 30'h400 + 30'(k)));
    for (int k = 0; k < 4; k++) sys.push_back(stim.ln(k, VF_REGION + 30'h408 + 30'(k)));
    for (int k = 0; k < 16; k++) other.push_back(stim.ln(3, VF_REGION + 30'h500 + 30'(k)));
    foreach (hot[i]) vf_add(hot[i]);
    foreach (sys[i]) vf_add(sys[i]);
    foreach (other[i]) vf_add(other[i]);
    for (int s = 0; s < NSM; s++) set_gap(s, 0);

    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < 10; s++)
        for (int n = 0; n < 250; n++)
          push(s, vf_hot_req(1, (stim.urand(2) == 0) ? hot[stim.urand(8)] : sys[stim.urand(8)]));
      for (int s = 12; s < NSM; s++)
        for (int n = 0; n < 250; n++) push(s, vf_hot_req(2, other[stim.urand(other.size())]));
      for (int i = 0; i < 24; i++) begin
        automatic logic [32:0] line = sys[stim.urand(sys.size())];
        push(10, stim.rq_fence(1, i, SEM_ACQUIRE, SCOPE_SYS));
        push(10, stim.rq_store(1, 24 + i, line, stim.sector_be(4'b0011), stim.random_line(), 4'h0,
                               SEM_RELEASE, SCOPE_SYS));
        push(11, stim.rq_load(1, i, sys[stim.urand(sys.size())], 4'hf, SEM_ACQUIRE, SCOPE_SYS));
        push(11, vf_atomic(1, 24 + i, sys[stim.urand(sys.size())], stim.urand(4), SEM_ACQ_REL));
      end
      wait_idle(2_000_000);
      $display("INFO vf_acquire_squash_stream: round %0d done at cycle %0d", round, cycle);
    end
    vf_finish("vf_acquire_squash_stream", 1);
  endtask

  // Loads, stores, write-arounds, atomics and a tag store of one line from nine sms, issued back
  // to back while the line's fill is in flight, in three orders and four spacings.
  task automatic t_vf_fill_race_ops();
    wbl_rsp_t rsp;
    mem_set_latency(0, 0, 300);
    mem_set_stall(0);
    for (int r = 0; r < 36; r++) begin
      automatic logic [32:0] x = stim.ln(r % 8, VF_REGION + 30'h600 + 30'(r));
      automatic int gap = 2 * ((r / 3) % 4);
      automatic int element = stim.urand(32);
      vf_add(x);
      case (r % 3)
        0: push(0, stim.rq_load(0, 0, x));
        1: push(0, stim.rq_atomic(0, 0, x, AMO_ADD, 0, 4 * element, 64'(r + 1), '0));
        default: push(0, stim.rq_store(0, 0, x, mix_partial_be(), stim.random_line()));
      endcase
      repeat (gap) @(posedge clk);
      push(1, stim.rq_store(0, 1, x, stim.sector_be(4'(1 + stim.urand(15))), stim.random_line()));
      push(2, stim.rq_atomic(0, 2, x, AMO_ADD, 0, 4 * element, 64'h100, '0));
      push(3, stim.rq_load(0, 3, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
      repeat (gap) @(posedge clk);
      push(4, stim.rq_store(0, 4, x, mix_partial_be(), stim.random_line()));
      push(5, stim.rq_atomic(0, 5, x, AMO_ADD, 0, 4 * element, 64'h10000, '0));
      push(6, stim.rq_load(0, 6, x, 4'(1 + stim.urand(15))));
      push(6, stim.rq_store(0, 7, x, mix_partial_be(), stim.random_line()));
      push(6, vf_atomic(0, 8, x, stim.urand(32), SEM_RELAXED));
      push(6, stim.rq_load(0, 9, x));
      push(7, stim.rq_tag_store(0, 10, x, 4'b0101, 4'(r)));
      push(8, stim.rq_load(0, 11, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
      wait_idle();
      do_req(9, stim.rq_load(0, 12, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
    end
    vf_finish("vf_fill_race_ops", 1);
  endtask

  // A miss of one line, then loads, stores, an atomic and a write-around of that line and a
  // miss of a new line of the slice, offered 150 to 330 cycles later, so that they meet the
  // fill, the install and the free of the first miss's MSHR at every offset.
  task automatic t_vf_fill_return_window();
    mem_set_latency(0, 0, 200);
    mem_set_stall(0);
    for (int d = 150; d <= 330; d += 3) begin
      automatic logic [32:0] x = stim.ln(d % 8, VF_REGION + 30'h700 + 30'(d));
      automatic logic [32:0] z = stim.ln(d % 8, VF_REGION + 30'h800 + 30'(d));
      automatic int element = stim.urand(32);
      vf_add(x);
      vf_add(z);
      case ((d / 3) % 3)
        0: push(0, stim.rq_load(0, 0, x));
        1: push(0, stim.rq_atomic(0, 0, x, AMO_ADD, 0, 4 * element, 64'h1, '0));
        default: push(0, stim.rq_load(0, 0, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
      endcase
      repeat (d) @(posedge clk);
      push(1, stim.rq_store(0, 1, x, stim.sector_be(4'(1 + stim.urand(15))), stim.random_line()));
      push(2, stim.rq_load(0, 2, x));
      push(3, stim.rq_atomic(0, 3, x, AMO_ADD, 0, 4 * element, 64'h100, '0));
      push(4, stim.rq_store(0, 4, x, mix_partial_be(), stim.random_line()));
      push(5, stim.rq_load(0, 5, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
      push(6, stim.rq_load(0, 6, z));
      push(7, stim.rq_store(0, 7, z, mix_partial_be(), stim.random_line()));
      wait_idle();
      push(8, stim.rq_load(0, 8, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
      push(8, stim.rq_load(0, 9, z, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
      wait_idle();
    end
    vf_finish("vf_fill_return_window", 1);
  endtask

  // Tenants 1 and 2 in sync check mode store tags to 24 lines of slice 6 whose tag lines share
  // one tag-cache set, and both stream misses of new lines of that set beside them, so dirty tag
  // victims of both tenants leave through their slots while the other tenant dirties the set.
  logic [3:0] vf_color[logic [32:0]];

  function automatic logic [32:0] vf_alias_line(input int k);
    return stim.ln(6, VF_REGION + 30'h900 + 30'(k) * 30'(MS_SET_STRIDE));
  endfunction

  task automatic t_vf_tag_alias_tenants();
    logic [32:0] own0[$];
    logic [32:0] own1[$];
    int fresh[2];
    mem_set_latency(150, 400, 0);
    mem_set_stall(0);
    set_check_mode(1, MODE_SYNC);
    set_check_mode(2, MODE_SYNC);
    for (int k = 0; k < 24; k++) begin
      automatic logic [32:0] line = vf_alias_line(k);
      if (k % 2 == 0) own0.push_back(line);
      else own1.push_back(line);
      vf_color[line] = 4'(stim.urand(16));
      vf_add(line);
      push(k % 2 == 0 ? 0 : 8, stim.rq_tag_store(1 + k % 2, k, line, 4'hf, vf_color[line]));
    end
    wait_idle();
    for (int s = 0; s < NSM; s++) set_gap(s, 0);

    fresh = '{0, 0};
    for (int n = 0; n < 80; n++) begin
      for (int s = 0; s < NSM; s++) begin
        automatic int side = s / 8;
        automatic int t = 1 + side;
        automatic int w = stim.urand(NUM_WARP);
        automatic logic [32:0] line = (side == 0) ? own0[stim.urand(own0.size())] : own1[stim.urand(own1.size())];
        automatic int kind = stim.urand(100);
        automatic logic [3:0] sect = 4'(1 + stim.urand(15));
        automatic logic [3:0] ptag = (stim.urand(100) < 90) ? vf_color[line] : 4'(stim.urand(16));
        if (kind < 25) begin
          if (stim.urand(100) < 15) vf_color[line] = 4'(stim.urand(16));
          push(s, stim.rq_tag_store(t, w, line, 4'hf, vf_color[line]));
        end else if (kind < 45) push(s, stim.rq_load(t, w, line, sect, SEM_ACQUIRE, SCOPE_GPU, ptag));
        else if (kind < 55) push(s, stim.rq_load(t, w, line, sect, SEM_RELAXED, SCOPE_CTA, ptag));
        else if (kind < 65)
          push(s, stim.rq_store(t, w, line, stim.sector_be(sect), stim.random_line(), ptag));
        else begin
          // a new line of the set: its one sector is loaded with the tag memory holds
          automatic logic [32:0] miss = vf_alias_line(24 + 2 * fresh[side] + side);
          automatic int sector = stim.urand(4);
          automatic logic [15:0] tags = model.expected_tags(miss);
          fresh[side]++;
          vf_add(miss);
          if (kind < 85)
            push(s, stim.rq_load(t, w, miss, 4'(1 << sector), SEM_ACQUIRE, SCOPE_GPU,
                                 tags[4*sector+:4]));
          else
            push(s, stim.rq_store(t, w, miss, stim.sector_be(4'(1 << sector)), stim.random_line(),
                                  tags[4*sector+:4]));
        end
      end
      if (n % 20 == 19) repeat (200) @(posedge clk);
    end
    wait_idle(2_000_000);
    $display("INFO vf_tag_alias_tenants: %0d and %0d new lines of the set", fresh[0], fresh[1]);
    vf_finish("vf_tag_alias_tenants", 1);
  endtask

  // A line of slice 5 is written (a dirty line, a write-around, a system write-through, a system
  // atomic, or a write-around that met the line's pending fill), and once the write is answered
  // it is probed while tenant 2 streams writes to other lines of the slice. At the probe's answer
  // memory must hold the line and no write of it may be outstanding.
  task automatic t_vf_probe_behind_writes();
    wbl_rsp_t rsp;
    logic [32:0] back[$];
    mem_set_latency(150, 400, 0);
    mem_set_stall(0);
    set_sys_window(1, VF_REGION + 30'hA00, 16);
    for (int k = 0; k < 48; k++) back.push_back(stim.ln(5, VF_REGION + 30'hB00 + 30'(k)));
    foreach (back[i]) vf_add(back[i]);
    for (int s = 8; s < NSM; s++) begin
      set_gap(s, 0);
      for (int n = 0; n < 1500; n++) begin
        automatic logic [32:0] line = back[stim.urand(back.size())];
        automatic int w = stim.urand(NUM_WARP);
        if (stim.urand(2) == 0) begin
          line = stim.ln(5, VF_REGION + 30'h1_0000 + 30'(stim.urand(4096)));
          vf_add(line);
        end
        if (stim.urand(2) == 0) push(s, stim.rq_store(2, w, line, '1, stim.random_line()));
        else push(s, stim.rq_store(2, w, line, mix_partial_be(), stim.random_line()));
      end
    end
    repeat (500) @(posedge clk);

    for (int r = 0; r < 30; r++) begin
      automatic int kind = r % 5;
      automatic logic [32:0] x;
      if (kind == 2 || kind == 3) x = stim.ln(5, VF_REGION + 30'hA00 + 30'(r % 16));
      else x = stim.ln(5, VF_REGION + 30'hC00 + 30'(r));
      vf_add(x);
      case (kind)
        0: do_req(0, stim.rq_store(1, 0, x, '1, stim.random_line()), rsp);
        1: do_req(0, stim.rq_store(1, 0, x, mix_partial_be(), stim.random_line()), rsp);
        2: do_req(0, stim.rq_store(1, 0, x, stim.sector_be(4'(1 + stim.urand(15))), stim.random_line()), rsp);
        3: do_req(0, vf_atomic(1, 0, x, stim.urand(32), SEM_RELAXED), rsp);
        default: begin
          push(1, stim.rq_load(1, 1, x));
          repeat (20) @(posedge clk);
          do_req(0, stim.rq_store(1, 0, x, mix_partial_be(), stim.random_line()), rsp);
        end
      endcase
      probe_send(8'(r), x, 1);
      probe_expect(8'(r), ST_OKAY);
      do_req(2, stim.rq_load(1, 2, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
    end
    for (int s = 8; s < NSM; s++) begin
      if (agents[s].queued == 0) fail($sformatf("vf_probe_behind_writes: sm %0d ran out of writes before the last probe", s));
      drop_queued(s);
    end
    wait_idle(2_000_000);
    vf_finish("vf_probe_behind_writes", 0);
  endtask

  // Eight tenants on two sms each stream through slice 1 with no gaps, on lines of their own and
  // four lines every tenant writes, while the weights of single tenants are applied and the
  // request crossbar's registered candidates change with them.
  task automatic t_vf_xbar_weights_stream();
    logic [32:0] own[$];
    logic [32:0] common[$];
    mem_set_latency(0, 0, 120);
    mem_set_stall(0);
    for (int k = 0; k < 64; k++) own.push_back(stim.ln(1, VF_REGION + 30'hD00 + 30'(k)));
    for (int k = 0; k < 4; k++) common.push_back(stim.ln(1, VF_REGION + 30'hE00 + 30'(k)));
    foreach (own[i]) vf_add(own[i]);
    foreach (common[i]) vf_add(common[i]);
    for (int s = 0; s < NSM; s++) begin
      automatic int t = s / 2;
      set_gap(s, 0);
      for (int n = 0; n < 250; n++) begin
        if (stim.urand(100) < 20) push(s, vf_hot_req(t, common[stim.urand(4)]));
        else push(s, vf_hot_req(t, own[8 * t + stim.urand(8)]));
      end
    end
    for (int k = 0; k < 6; k++) begin
      automatic int t = stim.urand(NUM_TENANT);
      automatic int weight = 1 + stim.urand(64);
      repeat (200 + stim.urand(600)) @(posedge clk);
      apb_write(treg(t, TREG_SHADOW_WEIGHT), 32'(weight));
      apb_write(REG_APPLY, 32'(1 << t));
      wait_apply(t, 40000);
      expect_reg(treg(t, TREG_WEIGHT), 32'(weight), "WEIGHT after an apply under traffic");
      apb_write(REG_APPLY_DONE, 32'(1 << t));
    end
    wait_idle(2_000_000);
    vf_finish("vf_xbar_weights_stream", 1);
  endtask

  task automatic verify_test(input string name, output bit found);
    found = 1;
    vf_lines.delete();
    vf_listed.delete();
    case (name)
      "vf_flush_tenant_stream": t_vf_flush_tenant_stream();
      "vf_acquire_squash_stream": t_vf_acquire_squash_stream();
      "vf_fill_race_ops": t_vf_fill_race_ops();
      "vf_fill_return_window": t_vf_fill_return_window();
      "vf_tag_alias_tenants": t_vf_tag_alias_tenants();
      "vf_probe_behind_writes": t_vf_probe_behind_writes();
      "vf_xbar_weights_stream": t_vf_xbar_weights_stream();
      default: found = 0;
    endcase
  endtask
