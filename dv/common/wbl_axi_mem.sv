module wbl_axi_mem #(
    parameter int CHANNEL         = 0,
    parameter int ID_W            = 8,
    parameter int ADDR_W          = 37,
    parameter int SEED            = 1,
    parameter int MIN_LATENCY     = 150,
    parameter int MAX_LATENCY     = 400,
    parameter int FIXED_LATENCY   = 0,
    parameter int RATE_MILLIBYTES = 0,
    parameter int STALL_PCT       = 0,
    parameter int CHECK_HAZARDS   = 1,
    parameter int MAX_LEN         = 255
) (
    input logic clk,
    input logic rst_n,

    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [  ID_W-1:0] s_axi_awid,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic [       7:0] s_axi_awlen,
    input  logic [       2:0] s_axi_awsize,
    input  logic [       1:0] s_axi_awburst,
    input  logic [       3:0] s_axi_awcache,
    input  logic [       2:0] s_axi_awprot,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    input  logic [     511:0] s_axi_wdata,
    input  logic [      63:0] s_axi_wstrb,
    input  logic              s_axi_wlast,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [  ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    input  logic [  ID_W-1:0] s_axi_arid,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    input  logic [       7:0] s_axi_arlen,
    input  logic [       2:0] s_axi_arsize,
    input  logic [       1:0] s_axi_arburst,
    input  logic [       3:0] s_axi_arcache,
    input  logic [       2:0] s_axi_arprot,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    output logic [  ID_W-1:0] s_axi_rid,
    output logic [     511:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,
    output logic              s_axi_rlast
);

  localparam int BEAT_BYTES = 64;
  localparam longint BEAT_MILLIBYTES = 64000;
  localparam int W_QUEUE_BEATS = 64;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int                len;
    int                sent;
    longint            due;
    bit                error;
    longint            first_beat;
  } burst_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } wbeat_t;

  // storage, one entry per written 64 B beat
  logic   [     511:0] store           [logic [ADDR_W-7:0]];

  // data of writes waiting for their response, by beat number
  wbeat_t              pending_beats   [longint];
  longint              beats_taken;

  burst_t              read_queue      [$];
  burst_t              aw_queue        [$];
  burst_t              b_queue         [$];
  wbeat_t              w_queue         [$];

  // run-time settings, changed only through the functions below
  int                  latency_min;
  int                  latency_max;
  int                  latency_fixed;
  int                  rate_millibytes;
  int                  stall_pct;
  bit                  check_hazards;
  logic   [ADDR_W-1:0] read_error_lo;
  logic   [ADDR_W-1:0] read_error_hi;
  int                  read_error_pct;
  logic   [ADDR_W-1:0] write_error_lo;
  logic   [ADDR_W-1:0] write_error_hi;
  int                  write_error_pct;
  logic   [ADDR_W-1:0] slow_lo;
  logic   [ADDR_W-1:0] slow_hi;
  int                  slow_cycles;
  int                  write_delay;
  int                  tag_read_delay;
  bit                  interleave;

  // statistics
  longint              cycle;
  longint              read_bursts;
  longint              write_bursts;
  longint              read_beats;
  longint              write_beats;
  longint              read_errors;
  longint              write_errors;
  longint              rready_low_cycles;

  logic   [      63:0] rng_state;
  logic   [      63:0] error_rng_state;
  longint              tokens;

  bit                  r_active;
  burst_t              r_burst;
  int                  r_beat;
  burst_t              b_head;
  bit                  b_head_valid;

  bit                  trace;

  initial begin
    trace = $test$plusargs("axi_trace");
    latency_min = MIN_LATENCY;
    latency_max = MAX_LATENCY;
    latency_fixed = FIXED_LATENCY;
    rate_millibytes = RATE_MILLIBYTES;
    stall_pct = STALL_PCT;
    check_hazards = (CHECK_HAZARDS != 0);
    read_error_lo = '1;
    read_error_hi = '0;
    read_error_pct = 0;
    write_error_lo = '1;
    write_error_hi = '0;
    write_error_pct = 0;
    slow_lo = '1;
    slow_hi = '0;
    slow_cycles = 0;
    write_delay = 0;
    tag_read_delay = 0;
    interleave = 0;
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (64'(SEED) << 8) ^ 64'(CHANNEL);
    error_rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(SEED) << 16) ^ 64'(CHANNEL);
    cycle = 0;
    read_bursts = 0;
    write_bursts = 0;
    read_beats = 0;
    write_beats = 0;
    read_errors = 0;
    write_errors = 0;
    rready_low_cycles = 0;
    r_active = 0;
    b_head_valid = 0;
    tokens = 0;
    beats_taken = 0;
  end

  // initial content of a never-written 64-bit word at byte address a (a[2:0] = 0)
  function automatic logic [63:0] init_word(input logic [ADDR_W-1:0] a);
    logic [63:0] k;
    logic [63:0] w;
    k = (64'(CHANNEL) << 37) | 64'(a);
    w = k * 64'h9E37_79B9_7F4A_7C15;
    return w ^ (w >> 29);
  endfunction

  function automatic logic [511:0] init_beat(input logic [ADDR_W-1:0] addr);
    /*verilator no_inline_task*/
    logic [511:0] beat;
    logic [ADDR_W-1:0] base;
    base = {addr[ADDR_W-1:6], 6'b0};
    for (int j = 0; j < 8; j++) beat[64*j+:64] = init_word(base + ADDR_W'(8 * j));
    return beat;
  endfunction

  // current content of the 64 B beat holding addr
  function automatic logic [511:0] peek(input logic [ADDR_W-1:0] addr);
    if (store.exists(addr[ADDR_W-1:6])) return store[addr[ADDR_W-1:6]];
    return init_beat(addr);
  endfunction

  function automatic void poke(input logic [ADDR_W-1:0] addr, input logic [511:0] data,
                               input logic [63:0] strb);
    logic [511:0] beat;
    beat = peek(addr);
    for (int b = 0; b < BEAT_BYTES; b++) if (strb[b]) beat[8*b+:8] = data[8*b+:8];
    store[addr[ADDR_W-1:6]] = beat;
  endfunction

  // a write reaches the store when its response is sent, so no reader sees it earlier
  function automatic void apply_write(input burst_t b);
    logic [ADDR_W-1:0] base = {b.addr[ADDR_W-1:6], 6'b0};
    for (int i = 0; i <= b.len; i++) begin
      if (!b.error)
        poke(base + ADDR_W'(BEAT_BYTES * i), pending_beats[b.first_beat+longint'(i)].data,
             pending_beats[b.first_beat+longint'(i)].strb);
      pending_beats.delete(b.first_beat + longint'(i));
    end
  endfunction

  function automatic void set_latency(input int min_cycles, input int max_cycles,
                                      input int fixed_cycles);
    latency_min   = min_cycles;
    latency_max   = max_cycles;
    latency_fixed = fixed_cycles;
  endfunction

  function automatic void set_rate(input int millibytes_per_cycle);
    rate_millibytes = millibytes_per_cycle;
  endfunction

  function automatic void set_stall(input int pct);
    stall_pct = pct;
  endfunction

  // reads overlapping lo..hi take extra cycles
  function automatic void set_slow_range(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                         input int extra_cycles);
    slow_lo = lo;
    slow_hi = hi;
    slow_cycles = extra_cycles;
  endfunction

  // extra cycles before every write response
  function automatic void set_write_delay(input int extra_cycles);
    write_delay = extra_cycles;
  endfunction

  // extra cycles for reads with the top ID bit set, which the memory side uses for tag lines
  function automatic void set_tag_read_delay(input int extra_cycles);
    tag_read_delay = extra_cycles;
  endfunction

  // read data beats of different bursts interleaved, each burst's beats still in order
  function automatic void set_interleave(input bit enable);
    interleave = enable;
  endfunction

  function automatic void set_check_hazards(input bit enable);
    check_hazards = enable;
  endfunction

  function automatic void set_read_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                         input int pct);
    read_error_lo  = lo;
    read_error_hi  = hi;
    read_error_pct = pct;
  endfunction

  function automatic void set_write_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                          input int pct);
    write_error_lo  = lo;
    write_error_hi  = hi;
    write_error_pct = pct;
  endfunction

  function automatic bit idle();
    return read_queue.size() == 0 && aw_queue.size() == 0 && b_queue.size() == 0 &&
        w_queue.size() == 0 && !r_active && !s_axi_bvalid;
  endfunction

  // xorshift64, one stream for timing and one for error draws
  function automatic logic [63:0] next_rand();
    logic [63:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    rng_state = x;
    return x;
  endfunction

  function automatic int next_error_draw();
    logic [63:0] x;
    x = error_rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    error_rng_state = x;
    return int'(x % 100);
  endfunction

  function automatic int draw_latency();
    if (latency_fixed > 0) return latency_fixed;
    if (latency_max <= latency_min) return latency_min;
    return latency_min + int'(next_rand() % 64'(longint'(latency_max - latency_min + 1)));
  endfunction

  function automatic bit draw_stall();
    if (stall_pct <= 0) return 0;
    return int'(next_rand() % 100) < stall_pct;
  endfunction

  function automatic bit burst_error(input logic [ADDR_W-1:0] addr, input int len,
                                     input bit is_write);
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    logic [ADDR_W-1:0] last;
    int pct;
    lo   = is_write ? write_error_lo : read_error_lo;
    hi   = is_write ? write_error_hi : read_error_hi;
    pct  = is_write ? write_error_pct : read_error_pct;
    last = addr + ADDR_W'(BEAT_BYTES * (len + 1) - 1);
    if (lo <= hi && addr <= hi && last >= lo) return 1;
    if (pct > 0 && next_error_draw() < pct) return 1;
    return 0;
  endfunction

  function automatic bit overlaps(input burst_t a, input logic [ADDR_W-1:0] addr, input int len);
    logic [ADDR_W:0] a_lo;
    logic [ADDR_W:0] a_hi;
    logic [ADDR_W:0] b_lo;
    logic [ADDR_W:0] b_hi;
    a_lo = {1'b0, a.addr[ADDR_W-1:6], 6'b0};
    a_hi = a_lo + (ADDR_W + 1)'(BEAT_BYTES * (a.len + 1));
    b_lo = {1'b0, addr[ADDR_W-1:6], 6'b0};
    b_hi = b_lo + (ADDR_W + 1)'(BEAT_BYTES * (len + 1));
    return a_lo < b_hi && b_lo < a_hi;
  endfunction

  function automatic bit write_outstanding(input logic [ADDR_W-1:0] addr, input int len);
    foreach (aw_queue[i]) if (overlaps(aw_queue[i], addr, len)) return 1;
    foreach (b_queue[i]) if (overlaps(b_queue[i], addr, len)) return 1;
    if (s_axi_bvalid && b_head_valid && overlaps(b_head, addr, len)) return 1;
    return 0;
  endfunction

  function automatic bit read_outstanding(input logic [ADDR_W-1:0] addr, input int len);
    foreach (read_queue[i]) if (overlaps(read_queue[i], addr, len)) return 1;
    if (r_active && overlaps(r_burst, addr, len)) return 1;
    return 0;
  endfunction

  // index of a burst that is the oldest of its id and due, picked at random among those
  function automatic int pick_due(ref burst_t queue[$]);
    int candidates[$];
    bit seen_id[logic [ID_W-1:0]];
    int choice;
    foreach (queue[i]) begin
      if (!seen_id.exists(queue[i].id)) begin
        seen_id[queue[i].id] = 1;
        if (queue[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    choice = int'(next_rand() % 64'(candidates.size()));
    return candidates[choice];
  endfunction

  wire aw_fire = s_axi_awvalid && s_axi_awready;
  wire w_fire = s_axi_wvalid && s_axi_wready;
  wire ar_fire = s_axi_arvalid && s_axi_arready;
  wire r_fire = s_axi_rvalid && s_axi_rready;
  wire b_fire = s_axi_bvalid && s_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      // written data is kept, and so is every write whose data was all accepted, because the
      // memory completes it and only the response is lost; everything else in flight is dropped
      if (b_head_valid) apply_write(b_head);
      foreach (b_queue[i]) apply_write(b_queue[i]);
      pending_beats.delete();
      read_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      w_queue.delete();
      r_active <= 0;
      b_head_valid <= 0;
      s_axi_awready <= 0;
      s_axi_wready <= 0;
      s_axi_arready <= 0;
      s_axi_rvalid <= 0;
      s_axi_bvalid <= 0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
      tokens <= 0;
      cycle <= cycle + 1;
    end else begin
      automatic longint token_now = tokens;
      automatic bit r_busy;
      cycle <= cycle + 1;
      if (s_axi_rvalid && !s_axi_rready) rready_low_cycles++;
      if (rate_millibytes > 0) begin
        token_now = token_now + longint'(rate_millibytes);
        if (token_now > 2 * BEAT_MILLIBYTES) token_now = 2 * BEAT_MILLIBYTES;
      end

      // address channels
      if (aw_fire) begin
        automatic burst_t aw;
        aw.id = s_axi_awid;
        aw.addr = s_axi_awaddr;
        aw.len = int'(s_axi_awlen);
        aw.sent = 0;
        aw.due = 0;
        aw.error = 0;
        aw.first_beat = 0;
        if (check_hazards && write_outstanding(aw.addr, aw.len))
          $error("wbl_axi_mem%0d: AW 0x%h overlaps an outstanding write", CHANNEL, aw.addr);
        if (check_hazards && read_outstanding(aw.addr, aw.len))
          $error("wbl_axi_mem%0d: AW 0x%h overlaps an outstanding read", CHANNEL, aw.addr);
        aw_queue.push_back(aw);
        if (trace)
          $display(
              "[%0d] axi%0d AW id %0d addr %h len %0d", cycle, CHANNEL, aw.id, aw.addr, aw.len
          );
      end
      if (w_fire) begin
        automatic wbeat_t beat;
        beat.data = s_axi_wdata;
        beat.strb = s_axi_wstrb;
        beat.last = s_axi_wlast;
        w_queue.push_back(beat);
        write_beats++;
        if (rate_millibytes > 0) token_now = token_now - BEAT_MILLIBYTES;
      end
      if (ar_fire) begin
        automatic burst_t ar;
        ar.id = s_axi_arid;
        ar.addr = s_axi_araddr;
        ar.len = int'(s_axi_arlen);
        ar.sent = 0;
        ar.first_beat = 0;
        ar.due = cycle + longint'(draw_latency());
        if (s_axi_arid[ID_W-1]) ar.due += longint'(tag_read_delay);
        if (slow_lo <= slow_hi && ar.addr <= slow_hi &&
            ar.addr + ADDR_W'(BEAT_BYTES * (ar.len + 1) - 1) >= slow_lo)
          ar.due += longint'(slow_cycles);
        ar.error = burst_error({ar.addr[ADDR_W-1:6], 6'b0}, ar.len, 0);
        if (check_hazards && write_outstanding(ar.addr, ar.len))
          $error("wbl_axi_mem%0d: AR 0x%h overlaps an outstanding write", CHANNEL, ar.addr);
        read_queue.push_back(ar);
        read_bursts++;
        if (trace)
          $display(
              "[%0d] axi%0d AR id %0d addr %h len %0d due %0d",
              cycle,
              CHANNEL,
              ar.id,
              ar.addr,
              ar.len,
              ar.due
          );
      end

      // match write data to addresses in order; the data waits for the response
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].len + 1) begin
        automatic burst_t aw = aw_queue.pop_front();
        automatic logic [ADDR_W-1:0] base = {aw.addr[ADDR_W-1:6], 6'b0};
        aw.error = burst_error(base, aw.len, 1);
        aw.first_beat = beats_taken;
        for (int i = 0; i <= aw.len; i++) begin
          automatic wbeat_t beat = w_queue.pop_front();
          assert (beat.last == (i == aw.len))
          else
            $error(
                "wbl_axi_mem%0d: WLAST %0d on beat %0d of a %0d-beat burst to 0x%h",
                CHANNEL,
                beat.last,
                i,
                aw.len + 1,
                aw.addr
            );
          pending_beats[beats_taken] = beat;
          beats_taken++;
        end
        aw.due = cycle + longint'(draw_latency()) + longint'(write_delay);
        b_queue.push_back(aw);
        write_bursts++;
        if (aw.error) write_errors++;
      end

      // write response
      if (b_fire || !s_axi_bvalid) begin
        automatic int pick = pick_due(b_queue);
        if (b_fire) begin
          b_head_valid <= 0;
          apply_write(b_head);
        end
        if (b_fire && trace)
          $display("[%0d] axi%0d B id %0d resp %0d", cycle, CHANNEL, s_axi_bid, s_axi_bresp);
        if (pick >= 0) begin
          automatic burst_t b = b_queue[pick];
          b_queue.delete(pick);
          b_head <= b;
          b_head_valid <= 1;
          s_axi_bvalid <= 1;
          s_axi_bid <= b.id;
          s_axi_bresp <= b.error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          s_axi_bvalid <= 0;
        end
      end

      // read data, one burst at a time, beats back to back unless rate limited
      r_busy = r_active;
      if (r_fire) begin
        read_beats++;
        if (trace)
          $display(
              "[%0d] axi%0d R id %0d resp %0d last %0d",
              cycle,
              CHANNEL,
              s_axi_rid,
              s_axi_rresp,
              s_axi_rlast
          );
        if (s_axi_rlast) r_busy = 0;
      end
      if (r_fire || !s_axi_rvalid) begin
        automatic bit have_beat = 0;
        automatic burst_t burst = r_burst;
        automatic int beat_index = r_beat;
        if (r_busy && !interleave) begin
          have_beat  = 1;
          beat_index = r_fire ? r_beat + 1 : r_beat;
        end else begin
          automatic int pick = pick_due(read_queue);
          if (pick >= 0 && (rate_millibytes <= 0 || token_now >= BEAT_MILLIBYTES)) begin
            burst = read_queue[pick];
            beat_index = burst.sent;
            have_beat = 1;
            if (burst.error && beat_index == 0) read_errors++;

            // an interleaved burst stays queued until its last beat, so it stays oldest of its id
            if (interleave && beat_index < burst.len) read_queue[pick].sent = beat_index + 1;
            else read_queue.delete(pick);
          end
        end
        if (have_beat && rate_millibytes > 0 && token_now < BEAT_MILLIBYTES) begin
          // hold the burst, send the beat when the rate allows
          s_axi_rvalid <= 0;
          r_active <= 1;
          r_burst <= burst;
          r_beat <= beat_index;
        end else if (have_beat) begin
          automatic
          logic [ADDR_W-1:0]
          a = {burst.addr[ADDR_W-1:6], 6'b0} + ADDR_W'(BEAT_BYTES * beat_index);
          if (rate_millibytes > 0) token_now = token_now - BEAT_MILLIBYTES;
          s_axi_rvalid <= 1;
          s_axi_rid <= burst.id;
          s_axi_rdata <= burst.error ? {8{64'hDEAD_BEEF_DEAD_BEEF}} : peek(a);
          s_axi_rresp <= burst.error ? RESP_SLVERR : RESP_OKAY;
          s_axi_rlast <= (beat_index == burst.len);
          r_active <= 1;
          r_burst <= burst;
          r_beat <= beat_index;
        end else begin
          s_axi_rvalid <= 0;
          s_axi_rlast <= 0;
          r_active <= 0;
        end
      end

      // ready backpressure and rate limit on the manager channels
      s_axi_awready <= !draw_stall();
      s_axi_arready <= !draw_stall();
      s_axi_wready <= !draw_stall() && w_queue.size() < W_QUEUE_BEATS &&
          (rate_millibytes <= 0 || token_now >= BEAT_MILLIBYTES);
      tokens <= token_now;
    end
  end

  // manager protocol
  default clocking cb @(posedge clk);
  endclocking

  property p_hold(valid, ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_stable(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(s_axi_awvalid, s_axi_awready))
  else $error("wbl_axi_mem%0d: AWVALID dropped before AWREADY", CHANNEL);
  a_w_hold :
  assert property (p_hold(s_axi_wvalid, s_axi_wready))
  else $error("wbl_axi_mem%0d: WVALID dropped before WREADY", CHANNEL);
  a_ar_hold :
  assert property (p_hold(s_axi_arvalid, s_axi_arready))
  else $error("wbl_axi_mem%0d: ARVALID dropped before ARREADY", CHANNEL);

  a_aw_stable :
  assert property (p_stable(
      s_axi_awvalid,
      s_axi_awready,
      {
        s_axi_awid,
        s_axi_awaddr,
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        s_axi_awcache,
        s_axi_awprot
      }
  ))
  else $error("wbl_axi_mem%0d: AW payload changed while stalled", CHANNEL);
  a_w_stable :
  assert property (p_stable(s_axi_wvalid, s_axi_wready, {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
  else $error("wbl_axi_mem%0d: W payload changed while stalled", CHANNEL);
  a_ar_stable :
  assert property (p_stable(
      s_axi_arvalid,
      s_axi_arready,
      {
        s_axi_arid,
        s_axi_araddr,
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_arcache,
        s_axi_arprot
      }
  ))
  else $error("wbl_axi_mem%0d: AR payload changed while stalled", CHANNEL);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axi_awvalid, s_axi_wvalid, s_axi_arvalid, s_axi_bready, s_axi_rready}
  ))
  else $error("wbl_axi_mem%0d: unknown valid or ready", CHANNEL);

  // the manager's registers take their reset values at the first reset edge
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges >= 1 |->
      !s_axi_awvalid && !s_axi_wvalid && !s_axi_arvalid)
  else $error("wbl_axi_mem%0d: manager valid high during reset", CHANNEL);

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid |-> s_axi_awburst == 2'b01 && s_axi_awsize == 3'd6 &&
      !$isunknown(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen}
  ) && (13'(s_axi_awaddr[11:0]) + 13'(BEAT_BYTES) * (13'(s_axi_awlen) + 13'd1)) <= 13'd4096 &&
      int'(s_axi_awlen) <= MAX_LEN)
  else $error("wbl_axi_mem%0d: AW not a 64 B INCR burst inside 4 KB of at most %0d beats", CHANNEL,
               MAX_LEN + 1);
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid |-> s_axi_arburst == 2'b01 && s_axi_arsize == 3'd6 &&
      !$isunknown(
      {s_axi_arid, s_axi_araddr, s_axi_arlen}
  ) && (13'(s_axi_araddr[11:0]) + 13'(BEAT_BYTES) * (13'(s_axi_arlen) + 13'd1)) <= 13'd4096 &&
      int'(s_axi_arlen) <= MAX_LEN)
  else $error("wbl_axi_mem%0d: AR not a 64 B INCR burst inside 4 KB of at most %0d beats", CHANNEL,
               MAX_LEN + 1);
  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid |-> !$isunknown(
      {s_axi_wstrb, s_axi_wlast}
  ))
  else $error("wbl_axi_mem%0d: unknown W strobe or last", CHANNEL);

  // responses only for accepted requests (by construction; kept as a guard on this model)
  a_b_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> b_head_valid)
  else $error("wbl_axi_mem%0d: B without a request", CHANNEL);
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> r_active)
  else $error("wbl_axi_mem%0d: R without a request", CHANNEL);

endmodule
