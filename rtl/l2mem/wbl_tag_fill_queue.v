`include "wbl_defs.vh"

module wbl_tag_fill_queue #(
    parameter DEPTH  = 16,
    parameter SIDE_W = 8
) (
    input wire clk,
    input wire rst_n,

    // r beats of tag-line reads, never refused
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [         SIDE_W-1:0] s_side,
    input  wire [`WBL_AXI_DATA_W-1:0] s_data,

    // fills to the tag cache
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [         SIDE_W-1:0] m_side,
    output wire [`WBL_AXI_DATA_W-1:0] m_data
);

  localparam DATA_W = `WBL_AXI_DATA_W;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer FULL_INT = DEPTH;
  localparam [COUNT_W-1:0] FULL = FULL_INT[COUNT_W-1:0];

  reg  [ PTR_W-1:0] wr_ptr_reg;
  reg  [ PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] ram_count_reg;
  reg  [SIDE_W-1:0] side_reg       [0:DEPTH-1];
  wire [DATA_W-1:0] ram_rdata;

  // the read stage holds the ram output, the output register holds the offered beat
  reg               read_valid_reg;
  reg  [SIDE_W-1:0] read_side_reg;
  reg               out_valid_reg;
  reg  [SIDE_W-1:0] out_side_reg;
  reg  [DATA_W-1:0] out_data_reg;

  wire              bypass;
  wire              ram_write;
  wire              ram_read;
  wire              pop;
  wire              read_to_out;

  // A beat goes straight to the output register when nothing is queued ahead of it. The ram
  // is read only in a cycle without a write, and only when the read stage is free at the end
  // of the cycle, which registers alone decide.
  assign bypass      = s_valid && !out_valid_reg && !read_valid_reg
      && (ram_count_reg == {COUNT_W{1'b0}});
  assign ram_write   = s_valid && !bypass;
  assign ram_read    = (ram_count_reg != {COUNT_W{1'b0}}) && !ram_write
      && (!read_valid_reg || !out_valid_reg);
  assign pop         = out_valid_reg && m_ready;
  assign read_to_out = read_valid_reg && (!out_valid_reg || pop);
  assign s_ready     = (ram_count_reg != FULL);

  wbl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_write ? wr_ptr_reg : rd_ptr_reg),
      .wdata(s_data),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= {PTR_W{1'b0}};
      rd_ptr_reg     <= {PTR_W{1'b0}};
      ram_count_reg  <= {COUNT_W{1'b0}};
      read_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      ram_count_reg  <= ram_count_reg + {{(COUNT_W - 1) {1'b0}}, ram_write}
          - {{(COUNT_W - 1) {1'b0}}, ram_read};
      read_valid_reg <= ram_read || (read_valid_reg && !read_to_out);
      out_valid_reg  <= bypass || read_to_out || (out_valid_reg && !pop);
    end
  end

  always @(posedge clk) begin
    if (ram_write) begin
      side_reg[wr_ptr_reg] <= s_side;
    end
    if (ram_read) begin
      read_side_reg <= side_reg[rd_ptr_reg];
    end
    if (bypass) begin
      out_side_reg <= s_side;
      out_data_reg <= s_data;
    end else if (read_to_out) begin
      out_side_reg <= read_side_reg;
      out_data_reg <= ram_rdata;
    end
  end

  assign m_valid = out_valid_reg;
  assign m_side  = out_side_reg;
  assign m_data  = out_data_reg;

endmodule
