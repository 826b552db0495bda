`include "wbl_defs.vh"

module wbl_xbar_req (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [                   `WBL_NUM_SM-1:0] s_flit_valid,
    output wire [                   `WBL_NUM_SM-1:0] s_flit_ready,
    input  wire [   `WBL_NUM_SM*`WBL_REQ_FLIT_W-1:0] s_flit,
    output wire [                `WBL_NUM_SLICE-1:0] m_flit_valid,
    output wire [`WBL_NUM_SLICE*`WBL_REQ_FLIT_W-1:0] m_flit,
    input  wire [                `WBL_NUM_SLICE-1:0] s_credit_valid,
    input  wire [  `WBL_NUM_SLICE*`WBL_TENANT_W-1:0] s_credit_tenant,
    input  wire [              `WBL_NUM_SLICE*2-1:0] s_credit_count,
    input  wire [ `WBL_NUM_TENANT*`WBL_WEIGHT_W-1:0] cfg_weight
);

  localparam SM = `WBL_NUM_SM;
  localparam SLICES = `WBL_NUM_SLICE;
  localparam TENANTS = `WBL_NUM_TENANT;

  wire [SM*`WBL_REQ_FLIT_W-1:0] head;
  wire [                SM-1:0] request;
  wire [                SM-1:0] two;
  wire [        SM*TENANTS-1:0] tenant;
  wire [         SM*SLICES-1:0] dest;
  wire [         SM*SLICES-1:0] pop_by_output;
  reg  [                SM-1:0] pop;

  genvar i, o;
  integer k;

  // input registers
  generate
    for (i = 0; i < SM; i = i + 1) begin : g_input
      wbl_xbar_req_input u_input (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_flit_valid(s_flit_valid[i]),
          .s_flit_ready(s_flit_ready[i]),
          .s_flit      (s_flit[i*`WBL_REQ_FLIT_W+:`WBL_REQ_FLIT_W]),
          .m_head      (head[i*`WBL_REQ_FLIT_W+:`WBL_REQ_FLIT_W]),
          .m_request   (request[i]),
          .m_dest      (dest[i*SLICES+:SLICES]),
          .m_tenant    (tenant[i*TENANTS+:TENANTS]),
          .m_two       (two[i]),
          .s_pop       (pop[i])
      );
    end
  endgenerate

  // output arbitration and output registers
  generate
    for (o = 0; o < SLICES; o = o + 1) begin : g_output
      wire [SM-1:0] output_request;

      for (i = 0; i < SM; i = i + 1) begin : g_route
        assign output_request[i] = request[i] && dest[i*SLICES+o];
      end

      wbl_xbar_req_output u_output (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_request      (output_request),
          .s_tenant       (tenant),
          .s_two          (two),
          .s_head         (head),
          .m_pop          (pop_by_output[o*SM+:SM]),
          .m_flit_valid   (m_flit_valid[o]),
          .m_flit         (m_flit[o*`WBL_REQ_FLIT_W+:`WBL_REQ_FLIT_W]),
          .s_credit_valid (s_credit_valid[o]),
          .s_credit_tenant(s_credit_tenant[o*`WBL_TENANT_W+:`WBL_TENANT_W]),
          .s_credit_count (s_credit_count[o*2+:2]),
          .cfg_weight     (cfg_weight)
      );
    end
  endgenerate

  always @(*) begin
    pop = {SM{1'b0}};
    for (k = 0; k < SLICES; k = k + 1) begin
      pop = pop | pop_by_output[k*SM+:SM];
    end
  end

endmodule
