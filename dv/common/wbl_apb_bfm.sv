module wbl_apb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        m_apb_psel,
    output logic        m_apb_penable,
    output logic        m_apb_pwrite,
    output logic [11:0] m_apb_paddr,
    output logic [31:0] m_apb_pwdata,
    output logic [3:0]  m_apb_pstrb,
    output logic [2:0]  m_apb_pprot,
    input  logic        s_apb_pready,
    input  logic [31:0] s_apb_prdata,
    input  logic        s_apb_pslverr
);

  localparam int MAX_WAIT = 1000;

  longint transfers;
  longint wait_states;

  // with read_noise set, a read drives new PWDATA and PSTRB in every cycle of its transfer
  bit read_noise = 0;
  logic [31:0] noise_state = 32'h1357_9BDF;

  // next value of every output
  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } drive_t;

  drive_t drive;
  event drive_step;

  initial begin
    m_apb_psel = 0;
    m_apb_penable = 0;
    m_apb_pwrite = 0;
    m_apb_paddr = '0;
    m_apb_pwdata = '0;
    m_apb_pstrb = '0;
    m_apb_pprot = '0;
    drive = '0;
    transfers = 0;
    wait_states = 0;
  end

  // The simulator inlines the tasks below at every call site and tests a flag of every inlined
  // nonblocking assignment in every cycle. The tasks therefore only update drive and trigger
  // drive_step, and this block makes the assignments in the same time step.
  always @(drive_step) begin
    m_apb_psel <= drive.psel;
    m_apb_penable <= drive.penable;
    m_apb_pwrite <= drive.pwrite;
    m_apb_paddr <= drive.paddr;
    m_apb_pwdata <= drive.pwdata;
    m_apb_pstrb <= drive.pstrb;
    m_apb_pprot <= drive.pprot;
  end

  // PWDATA and PSTRB carry no meaning in a read, so they may take any value in any cycle
  task automatic drive_noise();
    noise_state = noise_state * 32'd1664525 + 32'd1013904223;
    drive.pwdata = {noise_state[31:1], ~m_apb_pwdata[0]};
    drive.pstrb = m_apb_pstrb + 4'd1;
  endtask

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    drive.psel = 1;
    drive.penable = 0;
    drive.pwrite = write;
    drive.paddr = addr;
    drive.pwdata = write ? wdata : 32'h0;
    drive.pstrb = write ? strb : 4'h0;
    drive.pprot = 3'b000;
    if (!write && read_noise) drive_noise();
    ->drive_step;
    @(posedge clk);
    drive.penable = 1;
    if (!write && read_noise) drive_noise();
    ->drive_step;
    waited = 0;
    do begin
      @(posedge clk);
      if (!s_apb_pready) begin
        waited++;
        wait_states++;
        if (waited > MAX_WAIT) $fatal(1, "apb: no PREADY within %0d cycles at 0x%h", MAX_WAIT, addr);
        if (!write && read_noise) begin
          drive_noise();
          ->drive_step;
        end
      end
    end while (!s_apb_pready);
    rdata = s_apb_prdata;
    slverr = s_apb_pslverr;
    transfers++;
    drive.psel = 0;
    drive.penable = 0;
    ->drive_step;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    transfer(1, addr, data, 4'hf, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    transfer(0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  a_penable_after_psel :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_penable |-> m_apb_psel)
  else $error("apb: PENABLE without PSEL");
  a_pready_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_psel && m_apb_penable |->
      !$isunknown(s_apb_pready))
  else $error("apb: unknown PREADY");
  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_apb_psel && m_apb_penable && s_apb_pready && !m_apb_pwrite |->
      !$isunknown({s_apb_prdata, s_apb_pslverr}))
  else $error("apb: unknown PRDATA or PSLVERR at the end of a read");

endmodule
