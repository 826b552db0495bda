`include "wbl_defs.vh"

module wbl_maint_regs (
    input wire clk,
    input wire rst_n,

    // register access, decoded by the apb slave
    input  wire [ 5:0] reg_index,
    input  wire        reg_write,
    input  wire [31:0] reg_wdata,
    output reg  [31:0] reg_rdata,
    output reg         reg_mapped,

    // command to the slices
    output wire                        m_start,
    output wire                        m_op,
    output wire [`WBL_MAINT_SEL_W-1:0] m_select,
    output wire [   `WBL_TENANT_W-1:0] m_tenant,
    output wire [     `WBL_LINE_W-1:0] m_base,
    output wire [     `WBL_LINE_W-1:0] m_limit,
    output wire [   `WBL_WEIGHT_W-1:0] cfg_maint_weight,
    input  wire [  `WBL_NUM_SLICE-1:0] s_slice_done
);

  localparam SLICES = `WBL_NUM_SLICE;
  localparam LINE_W = `WBL_LINE_W;
  localparam WEIGHT_W = `WBL_WEIGHT_W;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 8'd16;
  localparam [`WBL_MAINT_SEL_W-1:0] SELECT_RESERVED = 2'd3;

  // word offsets from 0x100
  localparam [5:0] REG_CMD = 6'h00;
  localparam [5:0] REG_BASE_LO = 6'h01;
  localparam [5:0] REG_BASE_HI = 6'h02;
  localparam [5:0] REG_LIMIT_LO = 6'h03;
  localparam [5:0] REG_LIMIT_HI = 6'h04;
  localparam [5:0] REG_START = 6'h05;
  localparam [5:0] REG_DONE = 6'h06;

  reg                        op_reg;
  reg [`WBL_MAINT_SEL_W-1:0] select_reg;
  reg [   `WBL_TENANT_W-1:0] tenant_reg;
  reg [          WEIGHT_W-1:0] weight_reg;
  reg [            LINE_W-1:0] base_reg;
  reg [            LINE_W-1:0] limit_reg;
  reg                          busy_reg;
  reg                          done_reg;
  reg                          start_reg;
  reg [            SLICES-1:0] slice_done_reg;
  reg [            SLICES-1:0] finished_reg;

  wire start = reg_write && (reg_index == REG_START) && reg_wdata[0] && !busy_reg;
  wire all_finished = &(finished_reg | slice_done_reg);

  // read view
  always @(*) begin
    reg_mapped = 1'b1;
    reg_rdata  = 32'd0;
    case (reg_index)
      REG_CMD:      reg_rdata = {8'd0, weight_reg, 5'd0, tenant_reg, 2'd0, select_reg, 3'd0, op_reg};
      REG_BASE_LO:  reg_rdata = {base_reg[24:0], 7'd0};
      REG_BASE_HI:  reg_rdata = {24'd0, base_reg[LINE_W-1:25]};
      REG_LIMIT_LO: reg_rdata = {limit_reg[24:0], 7'd0};
      REG_LIMIT_HI: reg_rdata = {24'd0, limit_reg[LINE_W-1:25]};
      REG_START:    reg_rdata = {31'd0, busy_reg};
      REG_DONE:     reg_rdata = {31'd0, done_reg};
      default:      reg_mapped = 1'b0;
    endcase
  end

  // command fields, taken by the slices at the start
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg     <= `WBL_MAINT_OP_FLUSH;
      select_reg <= `WBL_MAINT_SEL_ALL;
      tenant_reg <= {`WBL_TENANT_W{1'b0}};
      weight_reg <= WEIGHT_RESET;
      base_reg   <= {LINE_W{1'b1}};
      limit_reg  <= {LINE_W{1'b0}};
    end else if (reg_write) begin
      case (reg_index)
        REG_CMD: begin
          op_reg     <= reg_wdata[0];
          tenant_reg <= reg_wdata[10:8];
          if (reg_wdata[5:4] != SELECT_RESERVED) begin
            select_reg <= reg_wdata[5:4];
          end
          weight_reg <= (reg_wdata[23:16] == 8'd0) ? 8'd1 : reg_wdata[23:16];
        end
        REG_BASE_LO:  base_reg[24:0] <= reg_wdata[31:7];
        REG_BASE_HI:  base_reg[LINE_W-1:25] <= reg_wdata[7:0];
        REG_LIMIT_LO: limit_reg[24:0] <= reg_wdata[31:7];
        REG_LIMIT_HI: limit_reg[LINE_W-1:25] <= reg_wdata[7:0];
        default:      ;
      endcase
    end
  end

  // progress: every slice reports once per command
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      done_reg       <= 1'b0;
      start_reg      <= 1'b0;
      slice_done_reg <= {SLICES{1'b0}};
      finished_reg   <= {SLICES{1'b0}};
    end else begin
      start_reg      <= start;
      slice_done_reg <= s_slice_done;
      if (start) begin
        busy_reg     <= 1'b1;
        done_reg     <= 1'b0;
        finished_reg <= {SLICES{1'b0}};
      end else if (busy_reg && all_finished) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
      end else begin
        if (busy_reg) begin
          finished_reg <= finished_reg | slice_done_reg;
        end
        if (reg_write && (reg_index == REG_DONE) && reg_wdata[0]) begin
          done_reg <= 1'b0;
        end
      end
    end
  end

  assign m_start         = start_reg;
  assign m_op            = op_reg;
  assign m_select        = select_reg;
  assign m_tenant        = tenant_reg;
  assign m_base          = base_reg;
  assign m_limit         = limit_reg;
  assign cfg_maint_weight = weight_reg;

endmodule
