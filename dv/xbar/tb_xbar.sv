`include "wbl_defs.vh"

module tb_xbar;

  localparam int SM = `WBL_NUM_SM;
  localparam int SL = `WBL_NUM_SLICE;
  localparam int TN = `WBL_NUM_TENANT;
  localparam int RQW = `WBL_REQ_FLIT_W;
  localparam int RSW = `WBL_RSP_FLIT_W;
  localparam int CREDITS = `WBL_CHANNEL_FLITS;
  localparam int EGRESS_MIN = 2;
  localparam int EGRESS_SHARED = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports

  logic [SM-1:0] l1_valid;
  logic [SM-1:0] l1_ready;
  logic [SM*RQW-1:0] l1_flit;
  logic [SL-1:0] xq_valid;
  logic [SL*RQW-1:0] xq_flit;
  logic [SL-1:0] credit_valid;
  logic [SL*3-1:0] credit_tenant;
  logic [SL*2-1:0] credit_count;
  logic [TN*8-1:0] cfg_weight;

  logic pick_valid[SL];
  logic pick_ready[SL];
  logic [2:0] pick_tenant[SL];
  logic [4:0] pick_slot[SL];
  logic [1:0] pick_flits[SL];
  logic [74:0] pick_hdr[SL];
  logic [127:0] pick_be[SL];
  logic [1023:0] pick_data[SL];
  logic commit_valid[SL];
  logic [2:0] commit_tenant[SL];
  logic [1:0] commit_flits[SL];
  logic squash_valid[SL];
  logic [2:0] squash_tenant[SL];
  logic [4:0] squash_slot[SL];
  logic [TN-1:0] wake[SL];
  logic charge_valid[SL];
  logic [2:0] charge_tenant[SL];
  logic maint_req[SL];
  logic maint_grant[SL];
  logic pick_maint[SL];
  logic [7:0] maint_weight = 8'd16;

  logic [TN-1:0] space_ok[SL];
  logic reserve_valid[SL];
  logic [2:0] reserve_tenant[SL];
  logic [1:0] reserve_flits[SL];
  logic push_valid[SL];
  logic [2:0] push_tenant[SL];
  logic push_two[SL];
  logic [RSW-1:0] push_flit0[SL];
  logic [RSW-1:0] push_flit1[SL];
  logic [TN-1:0] space_freed[SL];
  logic [SL*SM-1:0] eg_nonempty;
  logic [SL*SM-1:0] eg_multiple;
  logic [SL-1:0] eg_grant_valid;
  logic [SL*4-1:0] eg_grant_dst;
  logic [SL-1:0] eg_flit_valid;
  logic [SL*RSW-1:0] eg_flit;
  logic [SM-1:0] rsp_valid;
  logic [SM*RSW-1:0] rsp_flit;

  wbl_xbar_req u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_flit_valid   (l1_valid),
      .s_flit_ready   (l1_ready),
      .s_flit         (l1_flit),
      .m_flit_valid   (xq_valid),
      .m_flit         (xq_flit),
      .s_credit_valid (credit_valid),
      .s_credit_tenant(credit_tenant),
      .s_credit_count (credit_count),
      .cfg_weight     (cfg_weight)
  );

  wbl_xbar_rsp u_rsp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_egress_nonempty   (eg_nonempty),
      .s_egress_multiple   (eg_multiple),
      .m_egress_grant_valid(eg_grant_valid),
      .m_egress_grant_dst  (eg_grant_dst),
      .s_egress_flit_valid (eg_flit_valid),
      .s_egress_flit       (eg_flit),
      .m_flit_valid        (rsp_valid),
      .m_flit              (rsp_flit)
  );

  logic [3:0] credit_mon[SL][TN];

  for (genvar s = 0; s < SL; s++) begin : g_slice
    wbl_slice_ingress u_ingress (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_flit_valid   (xq_valid[s]),
        .s_flit         (xq_flit[s*RQW+:RQW]),
        .m_credit_valid (credit_valid[s]),
        .m_credit_tenant(credit_tenant[s*3+:3]),
        .m_credit_count (credit_count[s*2+:2]),
        .cfg_weight     (cfg_weight),
        .m_pick_valid   (pick_valid[s]),
        .m_pick_ready   (pick_ready[s]),
        .m_pick_walk    (),
        .m_pick_tenant  (pick_tenant[s]),
        .m_pick_slot    (pick_slot[s]),
        .m_pick_flits   (pick_flits[s]),
        .m_pick_hdr     (pick_hdr[s]),
        .m_pick_be      (pick_be[s]),
        .m_pick_data    (pick_data[s]),
        .s_commit_valid (commit_valid[s]),
        .s_commit_tenant(commit_tenant[s]),
        .s_commit_flits (commit_flits[s]),
        .s_squash_valid (squash_valid[s]),
        .s_squash_tenant(squash_tenant[s]),
        .s_squash_slot  (squash_slot[s]),
        .s_wake         (wake[s]),
        .s_charge_valid (charge_valid[s]),
        .s_charge_tenant(charge_tenant[s]),
        .s_walk_request ('0),
        .s_walk_again   ('0),
        .cfg_maint_weight(maint_weight),
        .s_maint_req    (maint_req[s]),
        .m_maint_grant  (maint_grant[s]),
        .m_pick_maint   (pick_maint[s])
    );

    wbl_slice_egress u_egress (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_weight      (cfg_weight),
        .space_ok        (space_ok[s]),
        .s_reserve_valid (reserve_valid[s]),
        .s_reserve_tenant(reserve_tenant[s]),
        .s_reserve_flits (reserve_flits[s]),
        .s_push_valid    (push_valid[s]),
        .s_push_tenant   (push_tenant[s]),
        .s_push_two      (push_two[s]),
        .s_push_flit0    (push_flit0[s]),
        .s_push_flit1    (push_flit1[s]),
        .m_space_freed   (space_freed[s]),
        .m_nonempty      (eg_nonempty[s*SM+:SM]),
        .m_multiple      (eg_multiple[s*SM+:SM]),
        .s_grant_valid   (eg_grant_valid[s]),
        .s_grant_dst     (eg_grant_dst[s*4+:4]),
        .m_flit_valid    (eg_flit_valid[s]),
        .m_flit          (eg_flit[s*RSW+:RSW])
    );

    for (genvar t = 0; t < TN; t++) begin : g_credit
      assign credit_mon[s][t] = u_req.g_output[s].u_output.credits[t];
    end
  end

  // helpers

  function automatic logic [2:0] slice_of(logic [32:0] line);
    return line[2:0] ^ line[5:3] ^ line[8:6] ^ line[11:9] ^ line[14:12];
  endfunction

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  // request side model

  typedef struct {
    int src;
    int slice;
    int tenant;
    bit two;
    logic [RQW-1:0] flit0;
    logic [RQW-1:0] flit1;
  } request_t;

  typedef struct {
    int serial;
    logic [4:0] slot;
    int flits;
    int due;
  } inflight_t;

  request_t req_db[int];
  int next_serial = 1;
  int src_order[int][$];  // key src*64 + slice*8 + tenant
  logic [RQW-1:0] l1_queue[SM][$];
  int l1_queue_serial[SM][$];
  int arrival[SL][TN][$];
  int pick_index[SL][TN];
  inflight_t inflight[SL][TN][$];
  int wake_due[SL][TN];  // 0: awake

  // generation knobs
  bit gen_on = 0;
  int gen_rate[SM];  // percent per cycle
  int gen_tenant[SM];
  int gen_slice[SM];  // -1: random
  int gen_kind[SM];  // 0 mix, 1 loads, 2 two-flit stores
  int commit_delay = 5;
  int commit_jitter = 0;
  int ready_rate[SL];  // percent
  int ready_period = 1;  // ready every n cycles when > 1
  int squash_rate = 0;  // per mille per cycle
  bit no_commit[SL][TN];
  int charge_rate = 0;  // percent
  int charge_who = 0;
  bit line_gap = 0;  // a two-flit pick takes the next pipeline slot too, charged to its tenant
  bit gap_due[SL];
  int gap_tenant[SL];
  int sleep_tenant = -1;  // one squash of this tenant's oldest pick on slice 0
  int sleep_cycles = 0;

  // statistics
  int generated = 0;
  int committed = 0;
  int xq_flits[SL][TN];
  int picks[SL][TN];
  int charges[SL][TN];
  int store_wait_max = 0;
  int stores_done = 0;
  int store_start[int];  // serial -> cycle both flits were at the input
  longint loop_sum = 0;
  int loop_count = 0;

  function automatic logic [RQW-1:0] make_flit(int src, int tenant, logic [32:0] line,
                                               logic [2:0] op, bit two, bit half, int serial,
                                               logic [3:0] sect);
    logic [RQW-1:0] f;
    f = '0;
    for (int w = 0; w < 16; w++) f[`WBL_RQ_DATA_LSB+w*32+:32] = $urandom;
    for (int w = 0; w < 2; w++) f[`WBL_RQ_BE_LSB+w*32+:32] = $urandom;
    f[`WBL_RQ_DATA_LSB+32+:32] = serial;
    f[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB] = src[3:0];
    f[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB] = serial[6:0];
    f[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] = tenant[2:0];
    f[`WBL_RQ_WARP_MSB:`WBL_RQ_WARP_LSB] = 6'($urandom_range(0, 47));
    f[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB] = op;
    f[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB] = line;
    f[`WBL_RQ_SECT_MSB:`WBL_RQ_SECT_LSB] = sect;
    f[`WBL_RQ_TWO] = two;
    f[`WBL_RQ_HALF] = half;
    f[`WBL_RQ_PTAG_MSB:`WBL_RQ_PTAG_LSB] = 4'($urandom);
    if (op == `WBL_OP_LOAD) f[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] = '0;
    return f;
  endfunction

  task automatic generate_request(int src);
    request_t r;
    logic [32:0] line;
    int kind;
    logic [2:0] op;
    bit half;
    int serial;
    r.src = src;
    r.tenant = gen_tenant[src];
    r.slice = (gen_slice[src] < 0) ? $urandom_range(0, SL - 1) : gen_slice[src];
    line = {$urandom, 1'b0};
    line[2:0] = line[2:0] ^ slice_of(line) ^ r.slice[2:0];
    kind = gen_kind[src];
    if (kind == 0) kind = $urandom_range(0, 4);  // 0,1 load, 2 store one, 3 store two, 4 atomic
    else if (kind == 1) kind = 0;
    else kind = 3;
    serial = next_serial++;
    half   = $urandom_range(0, 1);
    r.two  = 0;
    case (kind)
      0, 1: op = `WBL_OP_LOAD;
      2: op = `WBL_OP_STORE;
      3: op = `WBL_OP_STORE;
      default: op = `WBL_OP_ATOMIC;
    endcase
    if (kind == 3) begin
      r.two   = 1;
      r.flit0 = make_flit(src, r.tenant, line, op, 1, 0, serial, 4'hf);
      r.flit1 = make_flit(src, r.tenant, line, op, 1, 1, serial, 4'hf);
    end else begin
      if (op == `WBL_OP_LOAD) half = 0;
      r.flit0 = make_flit(src, r.tenant, line, op, 0, half, serial, 4'($urandom_range(1, 15)));
      r.flit1 = '0;
    end
    req_db[serial] = r;
    src_order[src*64+r.slice*8+r.tenant].push_back(serial);
    l1_queue[src].push_back(r.flit0);
    l1_queue_serial[src].push_back(serial);
    if (r.two) begin
      l1_queue[src].push_back(r.flit1);
      l1_queue_serial[src].push_back(-serial);
    end
    generated++;
  endtask

  // expected pick payload, written from the flit format
  task automatic check_pick(int s, int serial);
    request_t r;
    logic [127:0] be;
    logic [1023:0] data;
    logic [RQW-1:0] f0;
    bit half;
    if (!req_db.exists(serial)) begin
      fail($sformatf("slice %0d picked unknown serial %0d", s, serial));
      return;
    end
    r = req_db[serial];
    f0 = r.flit0;
    half = f0[`WBL_RQ_HALF];
    if (pick_hdr[s] !== f0[RQW-1:`WBL_RQ_PTAG_LSB])
      fail($sformatf("slice %0d serial %0d header", s, serial));
    if (pick_tenant[s] != r.tenant[2:0]) fail("pick tenant");
    if (pick_flits[s] != (r.two ? 2 : 1)) fail("pick flit count");
    if (r.two) begin
      be   = {r.flit1[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB], f0[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB]};
      data = {r.flit1[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB], f0[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB]};
      if (pick_data[s] !== data) fail($sformatf("slice %0d serial %0d two-flit data", s, serial));
    end else begin
      be = half ? {f0[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB], 64'b0} : {64'b0, f0[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB]};
      if (!half || f0[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB] == `WBL_OP_ATOMIC) begin
        if (pick_data[s][511:0] !== f0[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB]) fail("pick low data");
      end else begin
        if (pick_data[s][1023:512] !== f0[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB])
          fail("pick high data");
      end
    end
    if (pick_be[s] !== be) fail($sformatf("slice %0d serial %0d byte enables", s, serial));
  endtask

  // l1 sources
  // a source keeps presenting its head through reset, so the first cycle after reset carries a flit
  always @(posedge clk) begin
    begin
      for (int i = 0; i < SM; i++) begin
        if (l1_valid[i] && l1_ready[i] && l1_queue[i].size() != 0) begin
          int sr;
          sr = l1_queue_serial[i].pop_front();
          void'(l1_queue[i].pop_front());
          if (sr < 0 && req_db[-sr].slice == 0 && !store_start.exists(-sr))
            store_start[-sr] = cycle;
        end
        if (rst_n && gen_on && l1_queue[i].size() < 4 && $urandom_range(0, 99) < gen_rate[i])
          generate_request(i);
        l1_valid[i] <= (l1_queue[i].size() != 0);
        if (l1_queue[i].size() != 0) l1_flit[i*RQW+:RQW] <= l1_queue[i][0];
      end
    end
  end

  // slices: arrivals, picks, commits, squashes, charges
  int commit_rr[SL];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SL; s++) begin
        pick_ready[s] <= 1'b0;
        commit_valid[s] <= 1'b0;
        squash_valid[s] <= 1'b0;
        wake[s] <= '0;
        charge_valid[s] <= 1'b0;
        commit_tenant[s] <= '0;
        commit_flits[s] <= '0;
        squash_tenant[s] <= '0;
        squash_slot[s] <= '0;
        charge_tenant[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SL; s++) begin
        int commit_t;
        bit charge_now;
        bit gap_now;
        logic [TN-1:0] wake_now;

        // arrivals at the slice
        if (xq_valid[s]) begin
          logic [RQW-1:0] f;
          int t, sr;
          f  = xq_flit[s*RQW+:RQW];
          t  = f[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
          sr = f[`WBL_RQ_DATA_LSB+32+:32];
          xq_flits[s][t]++;
          if (slice_of(f[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB]) != s[2:0])
            fail("flit routed to the wrong slice");
          if (!(f[`WBL_RQ_TWO] && f[`WBL_RQ_HALF])) begin
            arrival[s][t].push_back(sr);
            if (store_start.exists(sr)) begin
              if (cycle - store_start[sr] > store_wait_max)
                store_wait_max = cycle - store_start[sr];
              stores_done++;
              store_start.delete(sr);
            end
          end
        end

        // picks taken in the cycle just ended, maintenance steps carry no request, and the
        // pipeline kills a pick of the tenant squashed in that cycle
        if (pick_valid[s] && pick_ready[s] && !pick_maint[s] &&
            !(squash_valid[s] && (squash_tenant[s] == pick_tenant[s]))) begin
          int t, sr;
          inflight_t e;
          t  = pick_tenant[s];
          sr = pick_data[s][63:32];
          picks[s][t]++;
          if (pick_index[s][t] >= arrival[s][t].size())
            fail($sformatf("slice %0d tenant %0d pick beyond arrivals", s, t));
          else if (arrival[s][t][pick_index[s][t]] != sr)
            fail($sformatf(
                 "slice %0d tenant %0d pick serial %0d expected %0d",
                 s,
                 t,
                 sr,
                 arrival[s][t][pick_index[s][t]]
                 ));
          if (wake_due[s][t] != 0) fail("pick of a sleeping channel");
          check_pick(s, sr);
          pick_index[s][t]++;
          if (line_gap && pick_flits[s] == 2) begin
            gap_due[s] = 1'b1;
            gap_tenant[s] = t;
          end
          e.serial = sr;
          e.slot = pick_slot[s];
          e.flits = pick_flits[s];
          e.due = cycle + commit_delay - 1 +
              ((commit_jitter > 0) ? $urandom_range(0, commit_jitter) : 0);
          if (inflight[s][t].size() > 0 && inflight[s][t][$].due > e.due)
            e.due = inflight[s][t][$].due;
          inflight[s][t].push_back(e);
        end

        // one commit per cycle, oldest due first by round robin over tenants
        commit_t = -1;
        for (int k = 0; k < TN; k++) begin
          int t;
          t = (commit_rr[s] + k) % TN;
          if (commit_t < 0 && !no_commit[s][t] && inflight[s][t].size() > 0 && inflight[s][t][0].due <= cycle)
            commit_t = t;
        end
        commit_valid[s] <= (commit_t >= 0);
        if (commit_t >= 0) begin
          inflight_t e;
          int sr, key;
          e = inflight[s][commit_t].pop_front();
          commit_rr[s] = commit_t + 1;
          commit_tenant[s] <= 3'(commit_t);
          commit_flits[s]  <= 2'(e.flits);
          sr = arrival[s][commit_t].pop_front();
          pick_index[s][commit_t]--;
          if (sr != e.serial) fail("commit is not the oldest arrival");
          key = req_db[sr].src * 64 + s * 8 + commit_t;
          if (src_order[key].size() == 0 || src_order[key][0] != sr)
            fail($sformatf(
                 "slice %0d tenant %0d commit serial %0d out of source order", s, commit_t, sr));
          else void'(src_order[key].pop_front());
          req_db.delete(sr);
          committed++;
        end

        // squash a younger in-flight request of another tenant
        squash_valid[s] <= 1'b0;
        wake_now = '0;
        if (s == 0 && sleep_tenant >= 0) begin
          int t;
          t = sleep_tenant;
          if (t != commit_t && inflight[s][t].size() > 0 && wake_due[s][t] == 0) begin
            squash_valid[s]  <= 1'b1;
            squash_tenant[s] <= 3'(t);
            squash_slot[s]   <= inflight[s][t][0].slot;
            inflight[s][t].delete();
            pick_index[s][t] = 0;
            wake_due[s][t] = cycle + sleep_cycles;
            sleep_tenant = -1;
          end
        end else if (squash_rate > 0 && $urandom_range(0, 999) < squash_rate) begin
          int t, j;
          t = $urandom_range(0, TN - 1);
          if (t != commit_t && inflight[s][t].size() > 0 && wake_due[s][t] == 0) begin
            j = $urandom_range(0, inflight[s][t].size() - 1);
            squash_valid[s]  <= 1'b1;
            squash_tenant[s] <= 3'(t);
            squash_slot[s]   <= inflight[s][t][j].slot;
            while (inflight[s][t].size() > j) void'(inflight[s][t].pop_back());
            pick_index[s][t] = j;
            if ($urandom_range(0, 3) == 0) wake_now[t] = 1'b1;
            else wake_due[s][t] = cycle + $urandom_range(1, 30);
          end
        end
        for (int t = 0; t < TN; t++) begin
          if (wake_due[s][t] != 0 && wake_due[s][t] <= cycle) begin
            wake_now[t] = 1'b1;
            wake_due[s][t] = 0;
          end
        end
        wake[s] <= wake_now;

        // fills charged to one tenant take the pipeline slot, as does the second slot of a line
        charge_now = (charge_rate > 0) && ($urandom_range(0, 99) < charge_rate);
        gap_now = gap_due[s];
        gap_due[s] = 1'b0;
        if (gap_now) begin
          charge_valid[s]  <= 1'b1;
          charge_tenant[s] <= 3'(gap_tenant[s]);
          charges[s][gap_tenant[s]]++;
        end else begin
          charge_valid[s]  <= charge_now;
          charge_tenant[s] <= 3'(charge_who);
          if (charge_now) charges[s][charge_who]++;
        end
        if (charge_now || gap_now) pick_ready[s] <= 1'b0;
        else if (ready_period > 1) pick_ready[s] <= (cycle % ready_period) == 0;
        else pick_ready[s] <= ($urandom_range(0, 99) < ready_rate[s]);
      end
    end
  end

  // credit loop from the grant cycle (two cycles before the output register) to the cycle the
  // credit can be spent again
  int loop_out[SL][TN][$];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SL; s++) begin
        if (xq_valid[s]) begin
          logic [RQW-1:0] f;
          f = xq_flit[s*RQW+:RQW];
          loop_out[s][f[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB]].push_back(cycle);
        end
        if (credit_valid[s]) begin
          int t;
          t = credit_tenant[s*3+:3];
          for (int n = 0; n < credit_count[s*2+:2]; n++) begin
            if (loop_out[s][t].size() > 0) begin
              loop_sum += (cycle - loop_out[s][t].pop_front()) + 3;
              loop_count++;
            end
          end
        end
      end
    end
  end

  // response side model

  typedef struct {
    int due;
    int tenant;
    bit two;
    int dst;
  } push_t;

  bit rsp_on = 0;
  int rsp_rate = 100;
  int rsp_two_rate = 75;
  int rsp_period = 0;  // when set, one reserve every rsp_period cycles, retried until space
  bit rsp_pair = 0;  // when set, slice s sends to sm 2s only
  int rsp_next[SL];
  int tx_seq[SL][SM];
  int rx_seq[SL][SM];
  push_t push_queue[SL][$];
  int rsp_delivered[SL];
  int rsp_flits_out = 0;
  int freed_count[SL][TN];
  int force_tenant = -1;  // directed reserve on slice 0
  int force_flits = 2;
  int force_delay = 100;

  function automatic logic [RSW-1:0] make_rsp(int s, int dst, bit half, bit last, int seq);
    logic [RSW-1:0] f;
    f = '0;
    for (int w = 0; w < 16; w++) f[w*32+:32] = $urandom;
    f[31:0] = seq;
    f[39:32] = s[7:0];
    f[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] = dst[3:0];
    f[`WBL_RS_HALF] = half;
    f[`WBL_RS_LAST] = last;
    f[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB] = 7'($urandom);
    return f;
  endfunction

  // runs on the falling edge so a reserve sees this cycle's space_ok
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SL; s++) begin
        reserve_valid[s] <= 1'b0;
        push_valid[s] <= 1'b0;
        reserve_tenant[s] <= '0;
        reserve_flits[s] <= '0;
        push_tenant[s] <= '0;
        push_two[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SL; s++) begin
        bit do_reserve;
        int t, n;
        for (int k = 0; k < TN; k++) if (space_freed[s][k]) freed_count[s][k]++;

        // reserve when the tenant has space
        t = $urandom_range(0, TN - 1);
        n = ($urandom_range(0, 99) < rsp_two_rate) ? 2 : 1;
        if (rsp_period > 0) begin
          do_reserve = rsp_on && (cycle >= rsp_next[s]) && space_ok[s][t];
          if (do_reserve) rsp_next[s] = rsp_next[s] + rsp_period;
        end else begin
          do_reserve = rsp_on && space_ok[s][t] && ($urandom_range(0, 99) < rsp_rate);
        end
        if (s == 0 && force_tenant >= 0) begin
          t = force_tenant;
          n = force_flits;
          do_reserve = 1;
          force_tenant = -1;
        end
        reserve_valid[s]  <= do_reserve;
        reserve_tenant[s] <= 3'(t);
        reserve_flits[s]  <= 2'(n);
        if (do_reserve) begin
          push_t p;
          p.due = (s == 0 && !rsp_on) ? cycle + force_delay : cycle + $urandom_range(2, 5);
          p.tenant = t;
          p.two = (n == 2);
          p.dst = rsp_pair ? (2 * s) % SM : $urandom_range(0, SM - 1);
          push_queue[s].push_back(p);
        end

        // one push per cycle, in reservation order
        push_valid[s] <= 1'b0;
        if (push_queue[s].size() > 0 && push_queue[s][0].due <= cycle) begin
          push_t p;
          p = push_queue[s].pop_front();
          push_valid[s] <= 1'b1;
          push_tenant[s] <= 3'(p.tenant);
          push_two[s] <= p.two;
          push_flit0[s] <= make_rsp(s, p.dst, 0, !p.two, tx_seq[s][p.dst]);
          tx_seq[s][p.dst]++;
          if (p.two) begin
            push_flit1[s] <= make_rsp(s, p.dst, 1, 1, tx_seq[s][p.dst]);
            tx_seq[s][p.dst]++;
          end
        end
      end

      // delivery at the l1 ports
      for (int d = 0; d < SM; d++) begin
        if (rsp_valid[d]) begin
          logic [RSW-1:0] f;
          int s, seq;
          f   = rsp_flit[d*RSW+:RSW];
          s   = f[39:32];
          seq = f[31:0];
          if (f[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] != d[3:0]) fail("response at the wrong l1");
          if (s >= SL) fail("response from an unknown slice");
          else begin
            if (seq != rx_seq[s][d])
              fail($sformatf("slice %0d to sm %0d seq %0d expected %0d", s, d, seq, rx_seq[s][d]));
            rx_seq[s][d] = seq + 1;
            rsp_delivered[s]++;
            rsp_flits_out++;
          end
        end
      end
    end
  end

  // test control

  string test;
  int run_cycles = 4000;
  int watchdog = 200000;

  initial begin
    // +case selects the scenario when a test name is a variant of it
    if (!$value$plusargs("case=%s", test) && !$value$plusargs("test=%s", test)) test = "req_random";
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("watchdog=%d", watchdog));
    #(2 * watchdog);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  task automatic clear_models();
    for (int i = 0; i < SM; i++) begin
      l1_queue[i].delete();
      l1_queue_serial[i].delete();
    end
    for (int s = 0; s < SL; s++) begin
      push_queue[s].delete();
      for (int t = 0; t < TN; t++) begin
        arrival[s][t].delete();
        inflight[s][t].delete();
        loop_out[s][t].delete();
        pick_index[s][t] = 0;
        wake_due[s][t] = 0;
        xq_flits[s][t] = 0;
        picks[s][t] = 0;
        charges[s][t] = 0;
      end
      for (int d = 0; d < SM; d++) begin
        tx_seq[s][d] = 0;
        rx_seq[s][d] = 0;
      end
      rsp_delivered[s] = 0;
    end
    req_db.delete();
    src_order.delete();
    store_start.delete();
  endtask

  task automatic defaults();
    cfg_weight = {TN{8'd16}};
    for (int s = 0; s < SL; s++) maint_req[s] = 1'b0;
    for (int i = 0; i < SM; i++) begin
      gen_rate[i]   = 50;
      gen_tenant[i] = i % TN;
      gen_slice[i]  = -1;
      gen_kind[i]   = 0;
    end
    for (int s = 0; s < SL; s++) begin
      ready_rate[s] = 100;
      for (int t = 0; t < TN; t++) no_commit[s][t] = 0;
    end
  endtask

  task automatic apply_reset(int n);
    rst_n = 1'b0;
    repeat (n) @(posedge clk);
    #0.1 rst_n = 1'b1;
  endtask

  // wait until every generated request is committed and every response delivered
  task automatic drain(int limit);
    int start;
    gen_on = 0;
    rsp_on = 0;
    start  = cycle;
    while (cycle - start < limit) begin
      bit busy;
      @(posedge clk);
      busy = 0;
      for (int i = 0; i < SM; i++) if (l1_queue[i].size() != 0) busy = 1;
      for (int s = 0; s < SL; s++) begin
        if (push_queue[s].size() != 0) busy = 1;
        for (int t = 0; t < TN; t++)
        if (!no_commit[s][t] && (arrival[s][t].size() != 0 || wake_due[s][t] != 0)) busy = 1;
        for (int d = 0; d < SM; d++) if (rx_seq[s][d] != tx_seq[s][d]) busy = 1;
      end
      if (!busy) break;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic final_checks();
    int open;
    open = 0;
    foreach (src_order[k]) begin
      int s, t;
      s = (k / 8) % 8;
      t = k % 8;
      if (!no_commit[s][t]) open += src_order[k].size();
    end
    if (open != 0) fail($sformatf("%0d requests never committed", open));
    for (int s = 0; s < SL; s++) begin
      for (int t = 0; t < TN; t++) begin
        if (!no_commit[s][t] && credit_mon[s][t] != CREDITS)
          fail($sformatf("slice %0d tenant %0d has %0d credits after drain", s, t, credit_mon[s][t]
               ));
      end
      for (int d = 0; d < SM; d++)
      if (rx_seq[s][d] != tx_seq[s][d])
        fail($sformatf(
             "slice %0d to sm %0d: %0d of %0d flits delivered", s, d, rx_seq[s][d], tx_seq[s][d]));
    end
    $display("generated %0d committed %0d responses %0d", generated, committed, rsp_flits_out);
  endtask

  task automatic finish();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  `include "xbar_tests.svh"

  initial begin
    #0;
    defaults();
    clear_models();
    apply_reset(8);
    run_test();
    drain(20000);
    post_checks();
    final_checks();
    finish();
  end

endmodule
