`include "wbl_defs.vh"

module wbl_xbar_req #(
    parameter SM      = `WBL_NUM_SM,
    parameter SLICES  = `WBL_NUM_SLICE,
    parameter TENANTS = `WBL_NUM_TENANT,
    parameter CREDITS = `WBL_CHANNEL_FLITS
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                    SM-1:0] s_flit_valid,
    output wire [                    SM-1:0] s_flit_ready,
    input  wire [    SM*`WBL_REQ_FLIT_W-1:0] s_flit,
    output wire [                SLICES-1:0] m_flit_valid,
    output wire [SLICES*`WBL_REQ_FLIT_W-1:0] m_flit,
    input  wire [                SLICES-1:0] s_credit_valid,
    input  wire [  SLICES*`WBL_TENANT_W-1:0] s_credit_tenant,
    input  wire [              SLICES*2-1:0] s_credit_count,
    input  wire [ TENANTS*`WBL_WEIGHT_W-1:0] cfg_weight
);

  wire [SM*`WBL_REQ_FLIT_W-1:0] head;
  wire [                SM-1:0] request;
  wire [                SM-1:0] two;
  wire [        SM*TENANTS-1:0] tenant;
  wire [         SM*SLICES-1:0] dest;
  wire [         SM*SLICES-1:0] grant_by_output;
  wire [         SM*SLICES-1:0] pop_by_output;
  reg  [                SM-1:0] grant;
  reg  [                SM-1:0] pop;

  genvar i, o;
  integer k;

  // input registers
  generate
    for (i = 0; i < SM; i = i + 1) begin : g_input
      wbl_xbar_req_input #(
          .SLICES (SLICES),
          .TENANTS(TENANTS)
      ) u_input (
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
          .s_grant     (grant[i]),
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

      wbl_xbar_req_output #(
          .SM     (SM),
          .TENANTS(TENANTS),
          .CREDITS(CREDITS)
      ) u_output (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_request      (output_request),
          .s_tenant       (tenant),
          .s_two          (two),
          .s_head         (head),
          .m_grant        (grant_by_output[o*SM+:SM]),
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

  // grants and pops of all outputs, per input
  always @(*) begin
    grant = {SM{1'b0}};
    pop   = {SM{1'b0}};
    for (k = 0; k < SLICES; k = k + 1) begin
      grant = grant | grant_by_output[k*SM+:SM];
      pop   = pop | pop_by_output[k*SM+:SM];
    end
  end

endmodule
