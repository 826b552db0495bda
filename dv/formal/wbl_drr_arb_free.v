`include "wbl_defs.vh"

// Stands in for the arbiter: any one request may win while the pick stage has room. Every
// order the weighted round robin can give is one of these, and the solver is spared its
// deficit arithmetic.
module wbl_drr_arb #(
    parameter N           = `WBL_NUM_TENANT,
    parameter DEFICIT_W   = 12,
    parameter COST_SHIFT  = 3,
    parameter LATE_CHARGE = 0,
    parameter DEBT_LIMIT  = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [              N-1:0] req,
    input  wire [              N-1:0] backlog,
    input  wire                       enable,
    input  wire                       advance,
    input  wire [                1:0] cost,
    input  wire                       charge_valid,
    input  wire [      $clog2(N)-1:0] charge_index,
    input  wire [N*`WBL_WEIGHT_W-1:0] cfg_weight,
    output wire [              N-1:0] grant,
    output wire [              N-1:0] credit
);

  (* anyseq *) reg [N-1:0] choice;
  (* anyseq *) reg [N-1:0] any_credit;

  assign credit = any_credit;

  assign grant = enable ? (choice & req) : {N{1'b0}};

  always @(*) begin
    assume ((choice & (choice - 1'b1)) == {N{1'b0}});
  end

endmodule
