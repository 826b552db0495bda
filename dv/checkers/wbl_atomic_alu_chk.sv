`include "wbl_defs.vh"

module wbl_atomic_alu_chk #(
    parameter TAG_W = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire [      3:0] s_op,
    input wire             s_wide,
    input wire [     63:0] s_old,
    input wire [     63:0] s_operand,
    input wire [     63:0] s_compare,
    input wire [TAG_W-1:0] s_tag,
    input wire             m_valid,
    input wire [     63:0] m_new,
    input wire             m_write,
    input wire [     63:0] m_old,
    input wire [TAG_W-1:0] m_tag
);

  localparam LATENCY = 3;
  localparam [3:0] OP_XCHG = `WBL_AMO_XCHG;
  localparam [3:0] OP_CAS = `WBL_AMO_CAS;
  localparam [3:0] OP_FADD = `WBL_AMO_FADD;

  // legal requests only
  a_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_op <= OP_FADD)
  else $error("atomic alu: op %0d above fadd", s_op);

  a_fadd_narrow :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_op == OP_FADD |-> !s_wide)
  else $error("atomic alu: wide fadd");

  a_known_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> !$isunknown(
      {s_op, s_wide, s_tag}
  ))
  else $error("atomic alu: unknown control input");

  // fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_valid)
  else $error("atomic alu: result missing %0d cycles after its request", LATENCY);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, LATENCY))
  else $error("atomic alu: result without a request");

  a_tag_passes :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_tag == $past(
      s_tag, LATENCY
  ))
  else $error("atomic alu: tag changed in the pipeline");

  // write flag and returned value
  a_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_write |-> m_valid)
  else $error("atomic alu: write without a result");

  a_write_unless_cas :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_op != OP_CAS |-> ##LATENCY
      m_write)
  else $error("atomic alu: non-cas result not written");

  a_cas_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_op == OP_CAS |-> ##LATENCY
      m_write == $past(
      s_wide ? (s_old == s_compare) : (s_old[31:0] == s_compare[31:0]), LATENCY
  ))
  else $error("atomic alu: cas write flag wrong");

  a_old_returned :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_old == $past(
      s_wide ? s_old : {32'b0, s_old[31:0]}, LATENCY
  ))
  else $error("atomic alu: old value not returned");

  a_xchg_new :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_op == OP_XCHG |-> ##LATENCY
      m_new == $past(
      s_wide ? s_operand : {32'b0, s_operand[31:0]}, LATENCY
  ))
  else $error("atomic alu: exchange did not write the operand");

  a_narrow_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_wide |-> ##LATENCY
      m_new[63:32] == 32'b0)
  else $error("atomic alu: 32-bit result has upper bits set");

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !m_valid && !m_write)
  else $error("atomic alu: valid after reset");

endmodule

bind wbl_atomic_alu wbl_atomic_alu_chk #(
    .TAG_W(TAG_W)
) u_wbl_atomic_alu_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid),
    .s_op     (s_op),
    .s_wide   (s_wide),
    .s_old    (s_old),
    .s_operand(s_operand),
    .s_compare(s_compare),
    .s_tag    (s_tag),
    .m_valid  (m_valid),
    .m_new    (m_new),
    .m_write  (m_write),
    .m_old    (m_old),
    .m_tag    (m_tag)
);
