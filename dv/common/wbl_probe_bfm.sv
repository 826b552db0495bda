module wbl_probe_bfm #(
    parameter int SEED = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        m_probe_valid,
    input  logic        m_probe_ready,
    output logic [7:0]  m_probe_id,
    output logic [32:0] m_probe_line,
    input  logic        s_done_valid,
    output logic        s_done_ready,
    input  logic [7:0]  s_done_id,
    input  logic [1:0]  s_done_status
);

  bit busy[256];
  longint start[256];
  logic [1:0] status_of[256];
  bit done_of[256];
  int outstanding;
  int ready_pct;
  longint cycle;
  logic [63:0] rng;

  // probes wait in a queue and a clocked block presents them, so the handshake is seen exactly as
  // the block sees it
  logic [40:0] queue[$];
  int queued;
  int taken;

  // a probe queued while hold_in_reset is set is presented during reset and taken after it
  bit hold_in_reset = 0;

  initial begin
    queued = 0;
    taken = 0;
    s_done_ready = 1;
    outstanding = 0;
    ready_pct = 100;
    cycle = 0;
    rng = 64'hBB67_AE85_84CA_A73B ^ 64'(SEED);
    foreach (busy[i]) begin
      busy[i] = 0;
      done_of[i] = 0;
    end
  end

  task automatic probe(input logic [7:0] id, input logic [32:0] line);
    int ticket;
    done_of[id] = 0;
    queued++;
    ticket = queued;
    queue.push_back({id, line});
    while (taken < ticket) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n && !hold_in_reset) begin
      m_probe_valid <= 0;
    end else begin
      if (rst_n && m_probe_valid && m_probe_ready) begin
        busy[m_probe_id] = 1;
        start[m_probe_id] = cycle;
        outstanding++;
        taken <= taken + 1;
        m_probe_valid <= 0;
      end
      if ((!m_probe_valid || (rst_n && m_probe_ready)) && queue.size() > 0) begin
        {m_probe_id, m_probe_line} <= queue.pop_front();
        m_probe_valid <= 1;
      end
    end
  end

  // a reset discards every probe in flight
  function automatic void flush();
    foreach (busy[i]) begin
      busy[i] = 0;
      done_of[i] = 0;
    end
    outstanding = 0;
  endfunction

  task automatic wait_done(input logic [7:0] id, output logic [1:0] status);
    while (!done_of[id]) @(posedge clk);
    status = status_of[id];
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    s_done_ready <= int'(rng % 100) < ready_pct;
    if (rst_n && s_done_valid && s_done_ready) begin
      if (!busy[s_done_id]) $error("probe: response for id %0d without a probe", s_done_id);
      busy[s_done_id] = 0;
      done_of[s_done_id] = 1;
      status_of[s_done_id] = s_done_status;
      outstanding--;
    end
  end

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_done_valid && !s_done_ready |=>
      s_done_valid && $stable({s_done_id, s_done_status}))
  else $error("probe: response dropped or changed before ready");

endmodule
