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

  initial begin
    m_probe_valid = 0;
    m_probe_id = '0;
    m_probe_line = '0;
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
    @(posedge clk);
    m_probe_valid <= 1;
    m_probe_id <= id;
    m_probe_line <= line;
    do @(posedge clk); while (!m_probe_ready);
    busy[id] = 1;
    done_of[id] = 0;
    start[id] = cycle;
    outstanding++;
    m_probe_valid <= 0;
  endtask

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
