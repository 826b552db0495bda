// axi4 subordinate for the memory-side testbench: random or fixed latency, error ranges,
// random ready, responses out of order across ids and optionally interleaved r beats
module l2mem_axi_model (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  7:0] awid,
    input  logic [ 36:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  7:0] arid,
    input  logic [ 36:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  7:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  // settings, written by the testbench
  int             min_latency = 150;
  int             max_latency = 400;
  int             fixed_latency = 0;
  int             tag_extra_latency = 0;
  int             ready_pct = 100;
  bit             interleave = 1'b0;
  logic   [ 36:0] rd_err_lo = '1;
  logic   [ 36:0] rd_err_hi = '0;
  logic   [ 36:0] wr_err_lo = '1;
  logic   [ 36:0] wr_err_hi = '0;

  // statistics and violations
  longint         cycle = 0;
  int             hazard_errors = 0;
  int             protocol_errors = 0;
  longint         r_beats = 0;
  longint         w_beats = 0;
  longint         rready_low_cycles = 0;
  longint         writes_done = 0;
  logic   [ 36:0] aw_log_addr           [$];
  logic   [  7:0] aw_log_id             [$];

  bit     [511:0] mem                   [logic [30:0]];

  typedef struct {
    logic [7:0]  id;
    logic [36:0] addr;
    int          len;
    int          sent;
    longint      due;
    bit          error;
  } burst_t;

  typedef struct {
    logic [7:0]  id;
    logic [36:0] addr;
    int          len;
  } aw_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    bit           last;
  } w_t;

  typedef struct {
    logic [7:0]  id;
    logic [36:0] addr;
    int          len;
    longint      due;
    bit          error;
  } b_t;

  b_t     b_cur;
  bit     b_cur_valid = 1'b0;
  burst_t reads              [$];
  aw_t    aws                [$];
  w_t     ws                 [$];
  b_t     bs                 [$];
  int     cur_read;

  // initial content of a 64 B beat, independent of the dut
  function automatic logic [511:0] init_beat(logic [30:0] beat);
    logic [511:0] value;
    for (int k = 0; k < 8; k++) begin
      value[k*64+:64] = {beat, 3'(k), 30'h15a5a5a5} ^ {32'h9e3779b9, 1'b0, beat};
    end
    return value;
  endfunction

  function automatic logic [511:0] peek(logic [30:0] beat);
    if (mem.exists(beat)) return mem[beat];
    return init_beat(beat);
  endfunction

  function automatic void poke(logic [30:0] beat, logic [511:0] data, logic [63:0] strb);
    logic [511:0] value;
    value = peek(beat);
    for (int k = 0; k < 64; k++) begin
      if (strb[k]) value[k*8+:8] = data[k*8+:8];
    end
    mem[beat] = value;
  endfunction

  function automatic int draw_latency();
    if (fixed_latency > 0) return fixed_latency;
    return min_latency + int'($urandom_range(max_latency - min_latency));
  endfunction

  function automatic bit overlaps(logic [36:0] a, int alen, logic [36:0] b, int blen);
    logic [36:0] a_end;
    logic [36:0] b_end;
    a_end = a + 37'(64 * (alen + 1)) - 1;
    b_end = b + 37'(64 * (blen + 1)) - 1;
    return (a <= b_end) && (b <= a_end);
  endfunction

  function automatic bit write_outstanding(logic [36:0] addr, int len);
    foreach (bs[k]) begin
      if (overlaps(bs[k].addr, bs[k].len, addr, len)) return 1'b1;
    end
    foreach (aws[k]) begin
      if (overlaps(aws[k].addr, aws[k].len, addr, len)) return 1'b1;
    end
    if (b_cur_valid && overlaps(b_cur.addr, b_cur.len, addr, len)) return 1'b1;
    return 1'b0;
  endfunction

  // oldest due burst of each id, then a random one of those
  function automatic int pick_read();
    int cands[$];
    bit seen [logic [7:0]];
    foreach (reads[k]) begin
      if (!seen.exists(reads[k].id)) begin
        seen[reads[k].id] = 1'b1;
        if (reads[k].due <= cycle) cands.push_back(k);
      end
    end
    if (cands.size() == 0) return -1;
    return cands[$urandom_range(cands.size()-1)];
  endfunction

  function automatic int pick_b();
    int cands[$];
    bit seen [logic [7:0]];
    foreach (bs[k]) begin
      if (!seen.exists(bs[k].id)) begin
        seen[bs[k].id] = 1'b1;
        if (bs[k].due <= cycle) cands.push_back(k);
      end
    end
    if (cands.size() == 0) return -1;
    return cands[$urandom_range(cands.size()-1)];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      reads.delete();
      aws.delete();
      ws.delete();
      bs.delete();
      cur_read = -1;
      b_cur_valid = 1'b0;
    end else begin
      cycle++;
      if (rvalid && !rready) rready_low_cycles++;

      // address and data acceptance
      if (arvalid && arready) begin
        burst_t b;
        if (arsize != 3'd6 || arburst != 2'b01 || arlen > 8'd1) protocol_errors++;
        if (write_outstanding(araddr, int'(arlen))) begin
          hazard_errors++;
          $display("%0t axi model: read %h overlaps an outstanding write", $time, araddr);
        end
        b.id    = arid;
        b.addr  = araddr;
        b.len   = int'(arlen);
        b.sent  = 0;
        b.due   = cycle + longint'(draw_latency()) + (arid[7] ? longint'(tag_extra_latency) : 0);
        b.error = (araddr >= rd_err_lo) && (araddr <= rd_err_hi);
        reads.push_back(b);
      end
      if (awvalid && awready) begin
        aw_t a;
        if (awsize != 3'd6 || awburst != 2'b01 || awlen > 8'd1) protocol_errors++;
        if (write_outstanding(awaddr, int'(awlen))) begin
          hazard_errors++;
          $display("%0t axi model: write %h overlaps an outstanding write", $time, awaddr);
        end
        a.id   = awid;
        a.addr = awaddr;
        a.len  = int'(awlen);
        aws.push_back(a);
        aw_log_addr.push_back(awaddr);
        aw_log_id.push_back(awid);
      end
      if (wvalid && wready) begin
        w_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        ws.push_back(w);
        w_beats++;
      end

      // a write completes once its address and all its beats are in
      while (aws.size() > 0 && ws.size() >= aws[0].len + 1) begin
        b_t b;
        b.id    = aws[0].id;
        b.addr  = aws[0].addr;
        b.len   = aws[0].len;
        b.due   = cycle + longint'(draw_latency());
        b.error = (aws[0].addr >= wr_err_lo) && (aws[0].addr <= wr_err_hi);
        for (int k = 0; k <= aws[0].len; k++) begin
          if (ws[0].last != (k == aws[0].len)) begin
            protocol_errors++;
            $display("%0t axi model: wlast wrong on beat %0d of %h", $time, k, aws[0].addr);
          end
          if (!b.error) poke(aws[0].addr[36:6] + 31'(k), ws[0].data, ws[0].strb);
          void'(ws.pop_front());
        end
        void'(aws.pop_front());
        bs.push_back(b);
      end

      // b channel
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        b_cur_valid = 1'b0;
        writes_done++;
      end
      if (!bvalid || bready) begin
        int k;
        k = pick_b();
        if (k >= 0) begin
          bvalid <= 1'b1;
          bid    <= bs[k].id;
          bresp  <= bs[k].error ? 2'b10 : 2'b00;
          b_cur       = bs[k];
          b_cur_valid = 1'b1;
          bs.delete(k);
        end
      end

      // r channel
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_beats++;
      end
      if (!rvalid || rready) begin
        int k;
        if (cur_read < 0 || interleave) begin
          cur_read = pick_read();
        end
        k = cur_read;
        if (k >= 0) begin
          rvalid <= 1'b1;
          rid <= reads[k].id;
          rdata <= reads[k].error ? {16{32'hdeadbeef}} : peek(
              reads[k].addr[36:6] + 31'(reads[k].sent)
          );
          rresp <= reads[k].error ? 2'b10 : 2'b00;
          rlast <= (reads[k].sent == reads[k].len);
          reads[k].sent++;
          if (reads[k].sent > reads[k].len) begin
            reads.delete(k);
            cur_read = -1;
          end
        end
      end

      // ready draws for the next cycle
      arready <= ($urandom_range(99) < ready_pct);
      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
