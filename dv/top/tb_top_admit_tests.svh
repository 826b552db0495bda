  // tag-line admission: refused tag lines, waiting misses and tag stores on pending tag lines

  localparam logic [29:0] ADMIT_REGION = REGION + 30'hE0_0000;
  // local lines this far apart share an l2 set and a tag-cache set and differ in their tag line
  localparam logic [29:0] ADMIT_SET_STRIDE = 30'h2_0000;
  // memory of 150 to 400 cycles, a fill-buffer wait behind a few reads and the pipeline
  localparam int ADMIT_MISS_BOUND = 1000;

  // push lines whose tag line is not cached: 200 loads over other tag lines of the slice
  task automatic admit_flush_tag_lines(input int sl, input logic [29:0] base);
    for (int j = 1; j <= 200; j++) push(1 + j % 8, stim.rq_load(0, j % 48, stim.ln(sl, base + 30'(1 + j * 32))));
    wait_idle();
  endtask

  // tr1: tenant 1 has one way and streams misses into one l2 set and one tag-cache set of slice 0,
  // so nearly all of them wait for their tag line; tenant 0's misses on the slice meanwhile
  // complete within the bound
  task automatic t_tr1_one_way_tag_set();
    longint worst;
    longint start;
    wbl_rsp_t rsp;
    mem_set_latency(150, 400, 0);
    apb_write(treg(1, TREG_SHADOW_WAY_MASK), 32'h0001);
    apb_write(treg(1, TREG_SHADOW_QUOTA), 32'd68);
    apply_tenants(8'h02);
    for (int s = 2; s < 6; s++)
      for (int n = 0; n < 120; n++)
        push(s, stim.rq_load(1, n % 48, stim.ln(0, ADMIT_REGION + ADMIT_SET_STRIDE * 30'(n * 4 + s - 2))));
    repeat (2000) @(posedge clk);
    worst = 0;
    for (int k = 0; k < 60; k++) begin
      start = cycle;
      do_req(0, stim.rq_load(0, k % 48, stim.ln(0, ADMIT_REGION + 30'h100 + 30'(k))), rsp);
      if (cycle - start > worst) worst = cycle - start;
      repeat (20) @(posedge clk);
    end
    $display("FIGURE tr1_other_tenant_miss_max_cycles %0d", worst);
    if (all_idle()) fail("tenant 1's stream ended before the measurement did");
    if (worst > ADMIT_MISS_BOUND)
      fail($sformatf("a miss of tenant 0 took %0d cycles beside the waiting misses, bound %0d", worst,
                     ADMIT_MISS_BOUND));
    wait_idle(2_000_000);
  endtask

  // tr4: a tag store to a present system line parks while its tag line is fetched for another
  // line, and a system acquire of its tenant comes in between; after release and acquire another
  // sm reads the new tag. Then the same with a failing data read of the other line.
  task automatic t_tr4_sys_tag_store_pending();
    logic [29:0] base;
    logic [32:0] x;
    logic [32:0] y;
    logic [3:0] new_tag;
    wbl_rsp_t rsp;
    base = ADMIT_REGION + 30'h4_0000;
    set_sys_window(2, base, 64);
    for (int round = 0; round < 2; round++) begin
      x = stim.ln(3, base + 30'(round * 8 + 1));
      y = stim.ln(3, base + 30'(round * 8 + 2));
      do_req(1, stim.rq_load(2, 0, x), rsp);
      admit_flush_tag_lines(3, base + 30'h1_0000);
      mem_set_latency(400, 400, 400);
      if (round == 1) mem_set_read_error(3, {local_of(y), 7'b0}, {local_of(y), 7'h7F});
      new_tag = model.expected_tags(x)[3:0] + 4'd1;
      push(2, stim.rq_load(2, 0, y));
      repeat (40) @(posedge clk);
      push(0, stim.rq_tag_store(2, 1, x, 4'b0011, new_tag));
      repeat (10) @(posedge clk);
      push(4, stim.rq_fence(2, 2, SEM_ACQUIRE, SCOPE_SYS));
      wait_idle();
      mem_set_latency(150, 400, 0);
      if (round == 1) mem_set_read_error(3, '1, '0);
      do_req(0, stim.rq_fence(2, 3, SEM_RELEASE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system release fence");
      do_req(1, stim.rq_fence(2, 4, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire fence");
      do_req(1, stim.rq_load(2, 5, x, 4'b0011, SEM_ACQUIRE, SCOPE_GPU), rsp);
      expect_okay(rsp, "acquire load after the acquire");
      if (rsp.status == ST_OKAY && rsp.atags[7:0] !== {new_tag, new_tag})
        fail($sformatf("round %0d: atags %h of 0x%h after release and acquire, expected %h", round,
                       rsp.atags[7:0], x, new_tag));
    end
    wait_idle();
  endtask

  // tr5: a tag store to present line x, whose tag line is being fetched for a miss of another
  // line, is followed on its channel by an acquire load of x with the new tag
  task automatic t_tr5_tag_store_then_acquire();
    logic [29:0] base;
    logic [32:0] x;
    logic [32:0] y;
    logic [3:0] new_tag;
    wbl_rsp_t rsp;
    base = ADMIT_REGION + 30'h8_0000;
    set_check_mode(0, MODE_SYNC);
    for (int round = 0; round < 4; round++) begin
      x = stim.ln(round, base + 30'(round * 64 + 3));
      y = stim.ln(round, base + 30'(round * 64 + 4));
      do_req(0, stim.rq_load(0, 0, x, 4'hf, SEM_RELAXED, SCOPE_CTA, model.expected_tags(x)[3:0]), rsp);
      admit_flush_tag_lines(round, base + 30'h1_0000);
      mem_set_latency(400, 400, 400);
      new_tag = model.expected_tags(x)[3:0] ^ 4'h5;
      push(2, stim.rq_load(0, 0, y, 4'hf, SEM_RELAXED, SCOPE_CTA, model.expected_tags(y)[3:0]));
      repeat (30 + round * 4) @(posedge clk);
      push(0, stim.rq_tag_store(0, 1, x, 4'hf, new_tag));
      push(0, stim.rq_load(0, 2, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU, new_tag));
      wait_idle();
      mem_set_latency(150, 400, 0);
      do_req(3, stim.rq_load(0, 3, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU, new_tag), rsp);
      expect_okay(rsp, "acquire load from another sm");
    end
    set_check_mode(0, MODE_OFF);
  endtask

  task automatic admit_test(input string name, output bit found);
    found = 1;
    case (name)
      "tr1_one_way_tag_set": t_tr1_one_way_tag_set();
      "tr4_sys_tag_store_pending": t_tr4_sys_tag_store_pending();
      "tr5_tag_store_then_acquire": t_tr5_tag_store_then_acquire();
      default: found = 0;
    endcase
  endtask
