`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_reads #(
    parameter N = `L2M_N
) (
    input wire clk,
    input wire rst_n,

    // entries with a read pending
    input wire [                    N-1:0] rd_pend,
    input wire [    N*`WBL_TENANT_W-1:0] tenant,
    input wire [N*`WBL_LOCAL_LINE_W-1:0] line,
    input wire [                  N*2-1:0] halves,
    input wire [     `WBL_NUM_TENANT-1:0] rd_space_ok,

    // read offer
    output wire                         m_rd_valid,
    input  wire                         m_rd_ready,
    output wire [        `L2M_ID_W-1:0] m_rd_id,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_rd_local,
    output wire [                  1:0] m_rd_halves,
    output wire [    `WBL_TENANT_W-1:0] m_rd_tenant,
    output wire                         rd_fire
);

  localparam IDW = `L2M_ID_W;
  localparam TW = `WBL_TENANT_W;
  localparam LLW = `WBL_LOCAL_LINE_W;

  // the offer is chosen again every cycle among tenants with fill-buffer space
  reg valid_reg;
  reg [IDW-1:0] id_reg;
  reg [N-1:0] cand;
  wire [IDW-1:0] enc;
  wire any;
  integer i;
  assign rd_fire = valid_reg && m_rd_ready;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      cand[i] = rd_pend[i] && rd_space_ok[tenant[i*TW+:TW]] && !(rd_fire && (id_reg == i[IDW-1:0]));
    end
  end

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_enc (
      .bits (cand),
      .any  (any),
      .index(enc)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      id_reg <= {IDW{1'b0}};
    end else begin
      valid_reg <= any;
      id_reg <= enc;
    end
  end

  assign m_rd_valid = valid_reg;
  assign m_rd_id = id_reg;
  assign m_rd_local = line[id_reg*LLW+:LLW];
  assign m_rd_halves = halves[id_reg*2+:2];
  assign m_rd_tenant = tenant[id_reg*TW+:TW];

endmodule
