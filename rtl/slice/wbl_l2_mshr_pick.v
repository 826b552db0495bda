`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_pick #(
    parameter N = `L2M_N
) (
    input  wire [          N-1:0] inst,
    input  wire [          N-1:0] ans,
    input  wire [          N-1:0] talloc,
    output wire                   any,
    output wire [     `L2K_W-1:0] kind,
    output wire [`L2M_ID_W-1:0] id
);

  localparam IDW = `L2M_ID_W;

  wire [IDW-1:0] inst_id;
  wire [IDW-1:0] ans_id;
  wire [IDW-1:0] talloc_id;
  wire           inst_any;
  wire           ans_any;
  wire           talloc_any;

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_inst_enc (
      .bits (inst),
      .any  (inst_any),
      .index(inst_id)
  );

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_ans_enc (
      .bits (ans),
      .any  (ans_any),
      .index(ans_id)
  );

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_talloc_enc (
      .bits (talloc),
      .any  (talloc_any),
      .index(talloc_id)
  );

  // installs, then answers, then tag-line allocations of waiting entries
  assign any = inst_any || ans_any || talloc_any;
  assign kind = inst_any ? `L2K_INSTALL : (ans_any ? `L2K_ANSWER : `L2K_TALLOC);
  assign id = inst_any ? inst_id : (ans_any ? ans_id : talloc_id);

endmodule
