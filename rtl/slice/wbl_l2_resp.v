`include "wbl_defs.vh"

module wbl_l2_resp #(
    parameter RAM_GROUPS = 16
) (
    input wire clk,
    input wire rst_n,

    // slot from commit
    input wire [                  7:0] s5_set,
    input wire [                  3:0] s5_way,
    input wire [                  3:0] s5_rd_mask,
    input wire [                  3:0] s5_wr_mask,
    input wire [                  3:0] s5_w6_mask,
    input wire [                  3:0] s5_pipe_mask,
    input wire [  `WBL_LINE_BYTES-1:0] s5_be,
    input wire [   `WBL_LINE_BITS-1:0] s5_data,
    input wire                         s5_wbb_valid,
    input wire                         s5_wbb_victim,
    input wire [`WBL_LOCAL_LINE_W-1:0] s5_wbb_local,
    input wire [                  3:0] s5_wbb_mask,
    input wire                         s5_wbb_sys,
    input wire [    `WBL_TENANT_W-1:0] s5_wbb_tenant,
    input wire                         s5_rsp_valid,
    input wire [    `WBL_TENANT_W-1:0] s5_rsp_tenant,
    input wire [        `WBL_SM_W-1:0] s5_rsp_dst,
    input wire [       `WBL_RID_W-1:0] s5_rsp_rid,
    input wire [    `WBL_STATUS_W-1:0] s5_rsp_status,
    input wire [                  3:0] s5_rsp_sect,
    input wire [ `WBL_LINE_ATAG_W-1:0] s5_rsp_atags,
    input wire [                  1:0] s5_rsp_fsect,
    input wire [      `WBL_ATAG_W-1:0] s5_rsp_fatag,
    input wire                         s5_rsp_async,
    input wire                         s5_amo_valid,
    input wire [       `WBL_AMO_W-1:0] s5_amo_op,
    input wire                         s5_amo_wide,
    input wire [                  4:0] s5_amo_word,
    input wire [                 63:0] s5_amo_operand,
    input wire [                 63:0] s5_amo_compare,
    input wire                         s5_amo_ram,
    input wire                         s5_amo_wbb,
    input wire                         s5_amo_fill,

    // data rams
    output wire [`WBL_SECTORS*`WBL_WAYS_L2-1:0] ram_en,
    output wire [`WBL_SECTORS*`WBL_WAYS_L2-1:0] ram_we,
    output wire [ RAM_GROUPS*8-1:0] ram_addr,
    output wire [           `WBL_LINE_BITS-1:0] ram_wdata,
    output wire [                          3:0] ram_rd_way,
    input  wire [           `WBL_LINE_BITS-1:0] ram_rdata,

    // write-back buffer
    output wire                         m_wbb_push_valid,
    output wire [    `WBL_TENANT_W-1:0] m_wbb_push_tenant,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_wbb_push_local,
    output wire [   `WBL_LINE_BITS-1:0] m_wbb_push_data,
    output wire [  `WBL_LINE_BYTES-1:0] m_wbb_push_strb,
    output wire                         m_wbb_push_sys,
    output wire                         m_wbb_push_amo,

    // egress
    output wire                       m_push_valid,
    output wire [  `WBL_TENANT_W-1:0] m_push_tenant,
    output wire                       m_push_two,
    output wire [`WBL_RSP_FLIT_W-1:0] m_push_flit0,
    output wire [`WBL_RSP_FLIT_W-1:0] m_push_flit1
);

  localparam WAYS = `WBL_WAYS_L2;
  localparam HB = `WBL_HALF_BITS;
  localparam GROUPS = RAM_GROUPS;

  // s6 registers
  reg [                  7:0] s6_set;
  reg [                  3:0] s6_way;
  reg [                  3:0] s6_pipe_mask;
  reg [  `WBL_LINE_BYTES-1:0] s6_be;
  reg [   `WBL_LINE_BITS-1:0] s6_data;
  reg                         s6_wbb_victim;
  reg [`WBL_LOCAL_LINE_W-1:0] s6_wbb_local;
  reg [                  3:0] s6_wbb_mask;
  reg                         s6_wbb_sys;
  reg                         s6_rsp_valid;
  reg [                  2:0] s6_rsp_tenant;
  reg [                  3:0] s6_rsp_dst;
  reg [                  6:0] s6_rsp_rid;
  reg [                  1:0] s6_rsp_status;
  reg [                  3:0] s6_rsp_sect;
  reg [                 15:0] s6_rsp_atags;
  reg [                  1:0] s6_rsp_fsect;
  reg [                  3:0] s6_rsp_fatag;
  reg                         s6_rsp_async;

  reg                         s6_amo_valid;
  reg [       `WBL_AMO_W-1:0] s6_amo_op;
  reg                         s6_amo_wide;
  reg [                  4:0] s6_amo_word;
  reg [                 63:0] s6_amo_operand;
  reg [                 63:0] s6_amo_compare;
  reg                         s6_amo_ram;
  reg                         s6_amo_wbb;
  reg                         s6_amo_fill;

  // s7 registers
  reg                         rsp_amo_reg;
  reg                         s7_valid;
  reg [                  2:0] s7_tenant;
  reg                         s7_two;
  reg [  `WBL_RSP_FLIT_W-1:0] s7_flit0;
  reg [  `WBL_RSP_FLIT_W-1:0] s7_flit1;

  // byte masks of sectors
  function [`WBL_LINE_BYTES-1:0] sector_bytes;
    input [3:0] mask;
    integer s;
    begin
      for (s = 0; s < 4; s = s + 1) begin
        sector_bytes[32*s+:32] = {32{mask[s]}};
      end
    end
  endfunction

  // s6 merge of store bytes into the line read in s5
  reg [`WBL_LINE_BITS-1:0] merged;
  reg [`WBL_LINE_BITS-1:0] answer;
  integer b;
  always @(*) begin
    for (b = 0; b < `WBL_LINE_BYTES; b = b + 1) begin
      merged[8*b+:8] = s6_be[b] ? s6_data[8*b+:8] : ram_rdata[8*b+:8];
      answer[8*b+:8] = s6_pipe_mask[b>>5] ? s6_data[8*b+:8] : ram_rdata[8*b+:8];
    end
  end

  // atomic unit
  wire                         amo_write;
  wire [                  7:0] amo_write_set;
  wire [                  3:0] amo_write_way;
  wire [                  1:0] amo_write_sector;
  wire [                255:0] amo_write_data;
  wire                         amo_wbb_soon;
  wire [    `WBL_TENANT_W-1:0] amo_wbb_tenant;
  wire [`WBL_LOCAL_LINE_W-1:0] amo_wbb_local;
  wire [   `WBL_LINE_BITS-1:0] amo_wbb_data;
  wire [  `WBL_LINE_BYTES-1:0] amo_wbb_strb;
  wire                         amo_wbb_sys;
  wire                         amo_rsp_soon;
  wire [    `WBL_TENANT_W-1:0] amo_rsp_tenant;
  wire [        `WBL_SM_W-1:0] amo_rsp_dst;
  wire [       `WBL_RID_W-1:0] amo_rsp_rid;
  wire                         amo_rsp_half;
  wire [ `WBL_LINE_ATAG_W-1:0] amo_rsp_atags;
  wire [                 63:0] amo_rsp_old;

  wbl_l2_amo u_amo (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s6_amo_valid),
      .s_op          (s6_amo_op),
      .s_wide        (s6_amo_wide),
      .s_word        (s6_amo_word),
      .s_set         (s6_set),
      .s_way         (s6_way),
      .s_tenant      (s6_rsp_tenant),
      .s_dst         (s6_rsp_dst),
      .s_rid         (s6_rsp_rid),
      .s_atags       (s6_rsp_atags),
      .s_operand     (s6_amo_operand),
      .s_compare     (s6_amo_compare),
      .s_line        (ram_rdata),
      .s_fill        (s6_amo_fill),
      .s_fill_line   (s6_data),
      .s_ram         (s6_amo_ram),
      .s_wbb         (s6_amo_wbb),
      .s_sys         (s6_wbb_sys),
      .s_local       (s6_wbb_local),
      .m_write_valid (amo_write),
      .m_write_set   (amo_write_set),
      .m_write_way   (amo_write_way),
      .m_write_sector(amo_write_sector),
      .m_write_data  (amo_write_data),
      .m_wbb_soon    (amo_wbb_soon),
      .m_wbb_tenant  (amo_wbb_tenant),
      .m_wbb_local   (amo_wbb_local),
      .m_wbb_data    (amo_wbb_data),
      .m_wbb_strb    (amo_wbb_strb),
      .m_wbb_sys     (amo_wbb_sys),
      .m_rsp_soon    (amo_rsp_soon),
      .m_rsp_tenant  (amo_rsp_tenant),
      .m_rsp_dst     (amo_rsp_dst),
      .m_rsp_rid     (amo_rsp_rid),
      .m_rsp_half    (amo_rsp_half),
      .m_rsp_atags   (amo_rsp_atags),
      .m_rsp_old     (amo_rsp_old)
  );

  // ram port: the slot after a store never uses the rams, so the s6 write has them alone, and
  // the five slots after an atomic stay off them, so its write-back has them alone too.
  // The atomic's sector write comes three cycles after the alu takes its operands, and its
  // place is held in the atomic unit from then on
  reg [2:0] amo_slot_pipe;
  wire amo_slot_next = amo_slot_pipe[2];
  wire s6_write_next = |s5_w6_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      amo_slot_pipe <= 3'd0;
    end else begin
      amo_slot_pipe <= {amo_slot_pipe[1:0], s6_amo_valid && s6_amo_ram};
    end
  end

  // the atomic and s6 writes are known a cycle ahead, so their address is registered per group
  // of macros and their enables per sector. The copies are kept apart, because one shared net to
  // every macro pin is the path that this register breaks.
  (* keep *) reg [GROUPS-1:0] port_alt_reg;
  (* keep *) reg [7:0] port_addr_reg[0:GROUPS-1];
  (* keep *) reg [`WBL_SECTORS-1:0] sector_alt_reg;
  (* keep *) reg [`WBL_SECTORS-1:0] sector_amo_reg;
  (* keep *) reg [`WBL_SECTORS-1:0] sector_on_reg;
  (* keep *) reg [`WBL_SECTORS*4-1:0] sector_way_reg;
  (* keep *) reg [`WBL_SECTORS-1:0] data_amo_reg;
  (* keep *) reg [`WBL_SECTORS-1:0] data_s6_reg;

  integer g;
  always @(posedge clk) begin
    if (!rst_n) begin
      port_alt_reg   <= {GROUPS{1'b0}};
      sector_alt_reg <= {`WBL_SECTORS{1'b0}};
      sector_amo_reg <= {`WBL_SECTORS{1'b0}};
      data_amo_reg   <= {`WBL_SECTORS{1'b0}};
      data_s6_reg    <= {`WBL_SECTORS{1'b0}};
    end else begin
      port_alt_reg   <= {GROUPS{amo_slot_next || s6_write_next}};
      sector_alt_reg <= {`WBL_SECTORS{amo_slot_next || s6_write_next}};
      sector_amo_reg <= {`WBL_SECTORS{amo_slot_next}};
      data_amo_reg   <= {`WBL_SECTORS{amo_slot_next}};
      data_s6_reg    <= {`WBL_SECTORS{!amo_slot_next && s6_write_next}};
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      port_addr_reg[g] <= amo_slot_next ? amo_write_set : s5_set;
    end
    for (g = 0; g < `WBL_SECTORS; g = g + 1) begin
      sector_on_reg[g] <= amo_slot_next ? (amo_write_sector == g[1:0]) : s5_w6_mask[g];
      sector_way_reg[g*4+:4] <= amo_slot_next ? amo_write_way : s5_way;
    end
  end

  genvar s, w;
  generate
    for (s = 0; s < `WBL_SECTORS; s = s + 1) begin : g_sector
      for (w = 0; w < WAYS; w = w + 1) begin : g_way
        wire s5_hit = (s5_way == w) && (s5_rd_mask[s] || s5_wr_mask[s]);
        wire alt_hit = sector_on_reg[s] && (sector_way_reg[s*4+:4] == w) && (!sector_amo_reg[s] || amo_write);
        assign ram_en[s*WAYS+w] = sector_alt_reg[s] ? alt_hit : s5_hit;
        assign ram_we[s*WAYS+w] = sector_alt_reg[s] ? alt_hit : (s5_hit && s5_wr_mask[s]);
      end
      assign ram_wdata[s*256+:256] = data_amo_reg[s] ? amo_write_data :
                                     data_s6_reg[s] ? merged[s*256+:256] : s5_data[s*256+:256];
    end
    for (w = 0; w < GROUPS; w = w + 1) begin : g_group
      assign ram_addr[w*8+:8] = port_alt_reg[w] ? port_addr_reg[w] : s5_set;
    end
  endgenerate
  assign ram_rd_way = s6_way;

  // write-back push in s6, or an atomic's result in a slot its gap left free
  //
  // The push control reaches the write-back buffer, the release check and the line gate of
  // commit, so it is chosen a cycle ahead and leaves from registers. The data and strobe select
  // has its own register, because its load is the width of the line. It holds the inverse of
  // the atomic flag, so that synthesis does not merge the two.
  reg                         push_valid_reg;
  reg                         push_amo_reg;
  reg [    `WBL_TENANT_W-1:0] push_tenant_reg;
  reg [`WBL_LOCAL_LINE_W-1:0] push_local_reg;
  reg                         push_sys_reg;
  reg                         push_data_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid_reg     <= 1'b0;
      push_amo_reg       <= 1'b0;
      push_data_pipe_reg <= 1'b1;
    end else begin
      push_valid_reg     <= s5_wbb_valid || amo_wbb_soon;
      push_amo_reg       <= amo_wbb_soon;
      push_data_pipe_reg <= !amo_wbb_soon;
    end
  end

  always @(posedge clk) begin
    push_tenant_reg <= amo_wbb_soon ? amo_wbb_tenant : s5_wbb_tenant;
    push_local_reg  <= amo_wbb_soon ? amo_wbb_local : s5_wbb_local;
    push_sys_reg    <= amo_wbb_soon ? amo_wbb_sys : s5_wbb_sys;
  end

  assign m_wbb_push_valid = push_valid_reg;
  assign m_wbb_push_tenant = push_tenant_reg;
  assign m_wbb_push_local = push_local_reg;
  assign m_wbb_push_data = push_data_pipe_reg ? (s6_wbb_victim ? ram_rdata : s6_data) : amo_wbb_data;
  assign m_wbb_push_strb = push_data_pipe_reg ? (s6_wbb_victim ? sector_bytes(
      s6_wbb_mask
  ) : (s6_be & sector_bytes(
      s6_wbb_mask
  ))) : amo_wbb_strb;
  assign m_wbb_push_sys = push_sys_reg;
  assign m_wbb_push_amo = push_amo_reg;

  // response flits
  wire h0 = |s6_rsp_sect[1:0];
  wire h1 = |s6_rsp_sect[3:2];
  wire data_rsp = h0 || h1;
  wire first_half = !h0;

  function [`WBL_RSP_FLIT_W-1:0] flit;
    input [3:0] dst;
    input [6:0] rid;
    input [1:0] status;
    input async;
    input half;
    input last;
    input [3:0] sect;
    input [15:0] atags;
    input [1:0] fsect;
    input [3:0] fatag;
    input [HB-1:0] data;
    begin
      flit = {dst, rid, async, status, half, last, sect, atags, fsect, fatag, data};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_rsp_valid <= 1'b0;
      s6_amo_valid <= 1'b0;
      s7_valid <= 1'b0;
    end else begin
      s6_rsp_valid <= s5_rsp_valid;
      s6_amo_valid <= s5_amo_valid;
      s7_valid <= s6_rsp_valid || rsp_amo_reg;
    end
  end

  always @(posedge clk) begin
    s6_set <= s5_set;
    s6_way <= s5_way;
    s6_pipe_mask <= s5_pipe_mask;
    s6_be <= s5_be;
    s6_data <= s5_data;
    s6_wbb_victim <= s5_wbb_victim;
    s6_wbb_local <= s5_wbb_local;
    s6_wbb_mask <= s5_wbb_mask;
    s6_wbb_sys <= s5_wbb_sys;
    s6_rsp_tenant <= s5_rsp_tenant;
    s6_rsp_dst <= s5_rsp_dst;
    s6_rsp_rid <= s5_rsp_rid;
    s6_rsp_status <= s5_rsp_status;
    s6_rsp_sect <= s5_rsp_sect;
    s6_rsp_atags <= s5_rsp_atags;
    s6_rsp_fsect <= s5_rsp_fsect;
    s6_rsp_fatag <= s5_rsp_fatag;
    s6_rsp_async <= s5_rsp_async;
    s6_amo_op <= s5_amo_op;
    s6_amo_wide <= s5_amo_wide;
    s6_amo_word <= s5_amo_word;
    s6_amo_operand <= s5_amo_operand;
    s6_amo_compare <= s5_amo_compare;
    s6_amo_ram <= s5_amo_ram;
    s6_amo_wbb <= s5_amo_wbb;
    s6_amo_fill <= s5_amo_fill;
  end

  // an atomic answer comes back from the alu in a slot that the atomic's gap left free
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_amo_reg <= 1'b0;
    end else begin
      rsp_amo_reg <= amo_rsp_soon;
    end
  end

  always @(posedge clk) begin
    if (rsp_amo_reg) begin
      s7_tenant <= amo_rsp_tenant;
      s7_two <= 1'b0;
      s7_flit0 <= flit(
          amo_rsp_dst,
          amo_rsp_rid,
          `WBL_ST_OKAY,
          1'b0,
          amo_rsp_half,
          1'b1,
          4'd0,
          amo_rsp_atags,
          2'd0,
          4'd0,
          {
            {(HB - 64) {1'b0}}, amo_rsp_old
          }
      );
    end else begin
      s7_tenant <= s6_rsp_tenant;
      s7_two <= h0 && h1;
      s7_flit0 <= flit(
          s6_rsp_dst,
          s6_rsp_rid,
          s6_rsp_status,
          s6_rsp_async,
          first_half,
          !(h0 && h1),
          s6_rsp_sect & (first_half ? 4'b1100 : 4'b0011),
          s6_rsp_atags,
          s6_rsp_fsect,
          s6_rsp_fatag,
          data_rsp ? (first_half ? answer[HB+:HB] : answer[0+:HB]) : {HB{1'b0}}
      );
    end
    s7_flit1 <= flit(
        s6_rsp_dst,
        s6_rsp_rid,
        s6_rsp_status,
        s6_rsp_async,
        1'b1,
        1'b1,
        s6_rsp_sect & 4'b1100,
        s6_rsp_atags,
        s6_rsp_fsect,
        s6_rsp_fatag,
        answer[HB+:HB]
    );
  end

  assign m_push_valid = s7_valid;
  assign m_push_tenant = s7_tenant;
  assign m_push_two = s7_two;
  assign m_push_flit0 = s7_flit0;
  assign m_push_flit1 = s7_flit1;

endmodule
