`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_amo_slots (
    input wire clk,
    input wire rst_n,

    // free slot for the committing atomic
    output wire              m_free_ok,
    output wire [`L2A_W-1:0] m_free_slot,

    // operands of an atomic that parks
    input wire                     s_write_valid,
    input wire [   `WBL_AMO_W-1:0] s_write_op,
    input wire                     s_write_wide,
    input wire [              4:0] s_write_word,
    input wire                     s_write_sys,
    input wire                     s_write_through,
    input wire [`WBL_TENANT_W-1:0] s_write_tenant,
    input wire [             63:0] s_write_operand,
    input wire [             63:0] s_write_compare,

    // operands of the head target at commit
    input  wire [    `L2A_W-1:0] s_read_slot,
    output wire [`WBL_AMO_W-1:0] m_read_op,
    output wire                  m_read_wide,
    output wire [           4:0] m_read_word,
    output wire                  m_read_sys,
    output wire [          63:0] m_read_operand,
    output wire [          63:0] m_read_compare,

    // slot of an answered atomic
    input wire              s_release_valid,
    input wire [`L2A_W-1:0] s_release_slot,

    // tenants with a parked atomic whose result goes to memory
    output wire [`WBL_NUM_TENANT-1:0] m_through_busy
);

  localparam N = `L2A_N;
  localparam SW = `L2A_W;

  reg     [            N-1:0] busy_reg;
  reg     [   `WBL_AMO_W-1:0] op_reg      [0:N-1];
  reg     [            N-1:0] wide_reg;
  reg     [              4:0] word_reg    [0:N-1];
  reg     [            N-1:0] sys_reg;
  reg     [            N-1:0] through_reg;
  reg     [`WBL_TENANT_W-1:0] tenant_reg  [0:N-1];
  reg     [             63:0] operand_reg [0:N-1];
  reg     [             63:0] compare_reg [0:N-1];

  // lowest free slot
  reg     [           SW-1:0] free_enc;
  integer                     i;
  always @(*) begin
    free_enc = {SW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        free_enc = i[SW-1:0];
      end
    end
  end

  assign m_free_ok   = !(&busy_reg);
  assign m_free_slot = free_enc;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {N{1'b0}};
    end else begin
      if (s_release_valid) begin
        busy_reg[s_release_slot] <= 1'b0;
      end
      if (s_write_valid) begin
        busy_reg[free_enc] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_write_valid) begin
      op_reg[free_enc] <= s_write_op;
      wide_reg[free_enc] <= s_write_wide;
      word_reg[free_enc] <= s_write_word;
      sys_reg[free_enc] <= s_write_sys;
      through_reg[free_enc] <= s_write_through;
      tenant_reg[free_enc] <= s_write_tenant;
      operand_reg[free_enc] <= s_write_operand;
      compare_reg[free_enc] <= s_write_compare;
    end
  end

  genvar t;
  generate
    for (t = 0; t < `WBL_NUM_TENANT; t = t + 1) begin : g_through
      reg [N-1:0] mine;
      integer k;
      always @(*) begin
        for (k = 0; k < N; k = k + 1) begin
          mine[k] = busy_reg[k] && through_reg[k] && (tenant_reg[k] == t);
        end
      end
      assign m_through_busy[t] = |mine;
    end
  endgenerate

  assign m_read_op = op_reg[s_read_slot];
  assign m_read_wide = wide_reg[s_read_slot];
  assign m_read_word = word_reg[s_read_slot];
  assign m_read_sys = sys_reg[s_read_slot];
  assign m_read_operand = operand_reg[s_read_slot];
  assign m_read_compare = compare_reg[s_read_slot];

endmodule
