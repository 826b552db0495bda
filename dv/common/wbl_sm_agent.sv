package wbl_sm_agent_pkg;
  import wbl_ref_model_pkg::*;

  localparam int NUM_IDS = 256;

  // warp streams of one sm: queued requests per warp, ids in flight, responses and statistics
  class wbl_sm_agent;
    typedef struct {
      wbl_req_t req;
      bit       hold;
      bit       keep_id;
    } item_t;

    // one request in flight; an id can have several, told apart by warp
    typedef struct {
      int     warp;
      longint start;
      bit     blocks;
    } flight_t;

    int sm;
    item_t queue[NUM_WARP][$];
    bit blocked[NUM_WARP];
    bit id_busy[NUM_IDS];
    flight_t in_flight[NUM_IDS][$];
    bit presented_blocks;
    wbl_rsp_t responses[NUM_WARP][$];
    int next_warp;
    int next_id;
    int outstanding;
    int queued;
    bit presenting;
    wbl_req_t presented;
    int rule_errors;

    // settings
    int gap_pct;
    int max_outstanding;
    bit issue_in_reset;
    logic [63:0] rng;

    // statistics
    longint issued;
    longint answered;
    longint latency_sum;
    longint latency_min;
    longint latency_max;
    longint last_latency;
    longint bytes_returned;
    bit window_on;
    int window_min_latency;
    longint window_bytes;
    longint window_answers;
    longint window_latency_sum;

    function new(input int sm_id, input int seed);
      sm = sm_id;
      gap_pct = 0;
      max_outstanding = NUM_IDS;
      issue_in_reset = 0;
      rule_errors = 0;
      rng = 64'h6A09_E667_F3BC_C909 ^ (64'(seed) << 20) ^ 64'(sm_id);
      clear_stats();
      flush();
    endfunction

    function logic [63:0] next_rand();
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 7);
      rng = rng ^ (rng << 17);
      return rng;
    endfunction

    function void clear_stats();
      issued = 0;
      answered = 0;
      latency_sum = 0;
      latency_min = NEVER;
      latency_max = 0;
      last_latency = 0;
      bytes_returned = 0;
      window_on = 0;
      window_min_latency = 0;
      window_bytes = 0;
      window_answers = 0;
      window_latency_sum = 0;
    endfunction

    // drop everything queued and in flight (at a reset)
    function void flush();
      for (int w = 0; w < NUM_WARP; w++) begin
        queue[w].delete();
        blocked[w] = 0;
        responses[w].delete();
      end
      for (int i = 0; i < NUM_IDS; i++) begin
        id_busy[i] = 0;
        in_flight[i].delete();
      end
      presenting = 0;
      presented_blocks = 0;
      next_warp = 0;
      next_id = 0;
      outstanding = 0;
      queued = 0;
    endfunction

    // with keep_id the request goes out with its own id, even one already in flight
    function void push(input wbl_req_t req, input bit hold = 0, input bit keep_id = 0);
      item_t it;
      it.req = req;
      it.req.sm = sm;
      it.hold = hold;
      it.keep_id = keep_id;
      queue[req.warp].push_back(it);
      queued++;
    endfunction

    function bit idle();
      return queued == 0 && outstanding == 0 && !presenting;
    endfunction

    function bit must_wait(input wbl_req_t r);
      return r.sem != SEM_RELAXED || r.op == OP_FENCE;
    endfunction

    function int pick_warp();
      for (int k = 0; k < NUM_WARP; k++) begin
        int w;
        w = (next_warp + k) % NUM_WARP;
        if (queue[w].size() > 0 && !blocked[w]) begin
          next_warp = (w + 1) % NUM_WARP;
          return w;
        end
      end
      return -1;
    endfunction

    function int free_id();
      for (int k = 0; k < NUM_IDS; k++) begin
        int i;
        i = (next_id + k) % NUM_IDS;
        if (!id_busy[i]) begin
          next_id = (i + 1) % NUM_IDS;
          return i;
        end
      end
      return -1;
    endfunction

    function void on_response(input wbl_rsp_t r, input longint cycle);
      int i;
      int w;
      int k;
      longint lat;
      flight_t f;
      i = int'(r.id);
      if (in_flight[i].size() == 0) return;
      k = 0;
      for (int j = 0; j < in_flight[i].size(); j++) begin
        if (in_flight[i][j].warp == int'(r.warp)) begin
          k = j;
          break;
        end
      end
      f = in_flight[i][k];
      in_flight[i].delete(k);
      w = f.warp;
      lat = cycle - f.start;
      id_busy[i] = in_flight[i].size() > 0;
      outstanding--;
      if (f.blocks) blocked[w] = 0;
      responses[w].push_back(r);
      answered++;
      last_latency = lat;
      latency_sum += lat;
      if (lat < latency_min) latency_min = lat;
      if (lat > latency_max) latency_max = lat;
      for (int s = 0; s < 4; s++) if (r.sectors[s]) bytes_returned += 32;
      if (window_on && lat >= window_min_latency) begin
        window_answers++;
        window_latency_sum += lat;
        for (int s = 0; s < 4; s++) if (r.sectors[s]) window_bytes += 32;
      end
    endfunction

    // the request being presented was accepted
    function void on_accept(input longint cycle);
      int i;
      int w;
      flight_t f;
      i = int'(presented.id);
      w = int'(presented.warp);
      // a warp that issued an acquire, release or fence has nothing else in flight until its answer
      for (int k = 0; k < NUM_IDS; k++) begin
        if (!id_busy[k]) continue;
        for (int j = 0; j < in_flight[k].size(); j++) begin
          if (in_flight[k][j].warp == w && in_flight[k][j].blocks) begin
            rule_errors++;
            $error("sm %0d: warp %0d issued while waiting for an ordering response", sm, w);
          end
        end
      end
      f.warp = w;
      f.start = cycle;
      f.blocks = presented_blocks;
      in_flight[i].push_back(f);
      id_busy[i] = 1;
      outstanding++;
      issued++;
      presenting = 0;
    endfunction

    // choose the next request to present; returns 0 when there is none
    function bit next_request();
      int w;
      int i;
      item_t it;
      if (presenting) return 1;
      if (outstanding >= max_outstanding) return 0;
      if (gap_pct > 0 && int'(next_rand() % 100) < gap_pct) return 0;
      w = pick_warp();
      if (w < 0) return 0;
      if (queue[w][0].keep_id) i = int'(queue[w][0].req.id);
      else i = free_id();
      if (i < 0) return 0;
      it = queue[w].pop_front();
      queued--;
      presented = it.req;
      presented.id = 8'(i);
      presenting = 1;
      presented_blocks = must_wait(it.req) || it.hold;
      if (presented_blocks) blocked[w] = 1;
      return 1;
    endfunction
  endclass


  // request builders and the random stream of test data
  class wbl_stim;
    logic [63:0] data_rng;

    function new(input int seed);
      data_rng = 64'h1234_5678_9ABC_DEF1 ^ 64'(seed);
    endfunction

    function logic [63:0] next_data();
      data_rng = data_rng ^ (data_rng << 13);
      data_rng = data_rng ^ (data_rng >> 7);
      data_rng = data_rng ^ (data_rng << 17);
      return data_rng;
    endfunction

    function logic [1023:0] random_line();
      logic [1023:0] d;
      for (int j = 0; j < 16; j++) d[64*j+:64] = next_data();
      return d;
    endfunction

    function int urand(input int n);
      return int'(next_data() % 64'(n));
    endfunction

    function logic [32:0] ln(input int slice, input logic [29:0] local_line);
      return line_of(3'(slice), local_line);
    endfunction

    function logic [3:0] sectors_of(input logic [127:0] be);
      logic [3:0] s;
      for (int i = 0; i < 4; i++) s[i] = |be[32*i+:32];
      return s;
    endfunction

    function logic [127:0] sector_be(input logic [3:0] sectors);
      logic [127:0] be;
      for (int i = 0; i < 4; i++) be[32*i+:32] = {32{sectors[i]}};
      return be;
    endfunction

    // request builders
    function wbl_req_t rq_load(input int tenant, input int warp, input logic [32:0] line,
                                         input logic [3:0] sectors = 4'hf,
                                         input logic [1:0] sem = SEM_RELAXED,
                                         input logic [1:0] scope = SCOPE_CTA,
                                         input logic [3:0] ptag = 4'h0);
      wbl_req_t r;
      r = '{default: '0};
      r.tenant = 3'(tenant);
      r.warp = 6'(warp);
      r.op = OP_LOAD;
      r.sem = sem;
      r.scope = scope;
      r.line = line;
      r.sectors = sectors;
      r.ptag = ptag;
      return r;
    endfunction

    function wbl_req_t rq_store(input int tenant, input int warp, input logic [32:0] line,
                                          input logic [127:0] be, input logic [1023:0] data,
                                          input logic [3:0] ptag = 4'h0,
                                          input logic [1:0] sem = SEM_RELAXED,
                                          input logic [1:0] scope = SCOPE_CTA);
      wbl_req_t r;
      r = '{default: '0};
      r.tenant = 3'(tenant);
      r.warp = 6'(warp);
      r.op = OP_STORE;
      r.sem = sem;
      r.scope = scope;
      r.line = line;
      r.be = be;
      r.data = data;
      r.sectors = sectors_of(be);
      r.ptag = ptag;
      return r;
    endfunction

    function wbl_req_t rq_tag_store(input int tenant, input int warp,
                                              input logic [32:0] line, input logic [3:0] sectors,
                                              input logic [3:0] tag,
                                              input logic [1:0] sem = SEM_RELAXED,
                                              input logic [1:0] scope = SCOPE_CTA);
      wbl_req_t r;
      r = '{default: '0};
      r.tenant = 3'(tenant);
      r.warp = 6'(warp);
      r.op = OP_TAG_STORE;
      r.sem = sem;
      r.scope = scope;
      r.line = line;
      r.sectors = sectors;
      r.ptag = tag;
      return r;
    endfunction

    function wbl_req_t rq_fence(input int tenant, input int warp, input logic [1:0] sem,
                                          input logic [1:0] scope);
      wbl_req_t r;
      r = '{default: '0};
      r.tenant = 3'(tenant);
      r.warp = 6'(warp);
      r.op = OP_FENCE;
      r.sem = sem;
      r.scope = scope;
      return r;
    endfunction

    function wbl_req_t rq_atomic(input int tenant, input int warp, input logic [32:0] line,
                                           input logic [3:0] amo, input bit wide, input int offset,
                                           input logic [63:0] operand, input logic [63:0] compare,
                                           input logic [3:0] ptag = 4'h0,
                                           input logic [1:0] sem = SEM_RELAXED,
                                           input logic [1:0] scope = SCOPE_GPU);
      wbl_req_t r;
      int bytes;
      r = '{default: '0};
      bytes = wide ? 8 : 4;
      r.tenant = 3'(tenant);
      r.warp = 6'(warp);
      r.op = OP_ATOMIC;
      r.sem = sem;
      r.scope = scope;
      r.amo_op = amo;
      r.amo_wide = wide;
      r.line = line;
      for (int i = 0; i < bytes; i++) r.be[offset+i] = 1'b1;
      r.sectors = 4'b1 << (offset / 32);
      r.data[63:0] = operand;
      r.data[127:64] = compare;
      r.ptag = ptag;
      return r;
    endfunction
  endclass

  wbl_sm_agent agents[16];

endpackage
