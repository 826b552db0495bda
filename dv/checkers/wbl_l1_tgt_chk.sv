`include "wbl_defs.vh"

// the slots follow entry updates; check them against the entry state itself
module wbl_l1_tgt_chk (
    input wire                         clk,
    input wire                         rst_n,
    input wire [                 63:0] valid_reg,
    input wire [                 63:0] bypass_reg,
    input wire [                 63:0] ready_next,
    input wire [                 63:0] record_next,
    input wire [                  4:0] entry_reg  [0:63],
    input wire [                  3:0] sectors_reg[0:63],
    input wire [    `WBL_ATAG_W-1:0] ptag_reg   [0:63],
    input wire [    `WBL_MODE_W-1:0] mode_reg   [0:63],
    input wire [                 31:0] ent_idle,
    input wire [               32*4-1:0] ent_avail,
    input wire [               32*4-1:0] ent_errors,
    input wire [ 32*`WBL_STATUS_W-1:0] ent_status,
    input wire [32*`WBL_LINE_ATAG_W-1:0] ent_atags
);

  function automatic logic [1:0] expected(input int i);
    logic [4:0] entry;
    logic [3:0] sectors;
    logic ready;
    logic record;
    entry   = entry_reg[i];
    sectors = sectors_reg[i];
    record  = 1'b0;
    if (bypass_reg[i]) begin
      ready  = ent_idle[entry];
      record = (ent_status[entry*`WBL_STATUS_W+:`WBL_STATUS_W] == `WBL_ST_TAG_FAULT);
    end else begin
      ready = ((sectors & ~ent_avail[entry*4+:4]) == 4'd0);
      if ((mode_reg[i] != `WBL_MODE_OFF) &&
          ((sectors & ent_errors[entry*4+:4]) == 4'd0)) begin
        for (int s = 0; s < 4; s++) begin
          if (sectors[s] && (ent_atags[entry*16+s*4+:4] != ptag_reg[i])) record = 1'b1;
        end
      end
    end
    expected = {ready, record};
  endfunction

  genvar i;
  generate
    for (i = 0; i < 64; i++) begin : g_slot
      a_follow :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_reg[i] |-> ({ready_next[i], record_next[i]} == expected(i)));
    end
  endgenerate

endmodule

bind wbl_l1_tgt wbl_l1_tgt_chk u_wbl_l1_tgt_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid_reg  (valid_reg),
    .bypass_reg (bypass_reg),
    .ready_next (ready_next),
    .record_next(record_next),
    .entry_reg  (entry_reg),
    .sectors_reg(sectors_reg),
    .ptag_reg   (ptag_reg),
    .mode_reg   (mode_reg),
    .ent_idle   (ent_idle),
    .ent_avail  (ent_avail),
    .ent_errors (ent_errors),
    .ent_status (ent_status),
    .ent_atags  (ent_atags)
);
