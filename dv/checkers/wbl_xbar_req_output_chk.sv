`include "wbl_defs.vh"

module wbl_xbar_req_output_chk (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                `WBL_NUM_SM-1:0] s_request,
    input wire [                `WBL_NUM_SM-1:0] m_pop,
    input wire                                   hold_reg,
    input wire [                `WBL_NUM_SM-1:0] hold_input_reg,
    input wire [            `WBL_NUM_TENANT-1:0] tenant_grant,
    input wire [            `WBL_NUM_TENANT-1:0] lock_reg,
    input wire [`WBL_NUM_TENANT*`WBL_NUM_SM-1:0] lock_inputs,
    input wire [`WBL_NUM_TENANT*`WBL_NUM_SM-1:0] candidates,
    input wire [            `WBL_NUM_TENANT-1:0] channel_busy,
    input wire [            `WBL_NUM_TENANT-1:0] channel_ok,
    input wire [            `WBL_NUM_TENANT-1:0] starved_store
);

  localparam int SM = `WBL_NUM_SM;
  localparam int TENANTS = `WBL_NUM_TENANT;

  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_pop))
  else $error("xbar_req output: more than one input popped");

  a_tenant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tenant_grant))
  else $error("xbar_req output: more than one tenant granted");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_reg |-> (m_pop == hold_input_reg) && (tenant_grant == '0))
  else $error("xbar_req output: second flit of a store not taken from its input");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_reg |-> ((m_pop & ~s_request) == '0))
  else $error("xbar_req output: input granted without a request");

  // while a starved store holds its channel, nobody else of that channel is granted
  for (genvar t = 0; t < TENANTS; t++) begin : g_lock
    a_lock :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_reg[t] |-> (candidates[t*SM+:SM] == lock_inputs[t*SM+:SM]))
    else $error("xbar_req output: tenant %0d lock bypassed", t);
  end


  // credits
  cp_channel_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) (channel_busy & ~channel_ok & ~starved_store) != '0);
  cp_store_one_credit_locked :
  cover property (@(posedge clk) disable iff (!rst_n) (starved_store & lock_reg) != '0);

endmodule

bind wbl_xbar_req_output wbl_xbar_req_output_chk u_wbl_xbar_req_output_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_request(s_request),
    .m_pop(pop),
    .hold_reg(hold_reg),
    .hold_input_reg(hold_input_reg),
    .tenant_grant(tenant_grant),
    .lock_reg(lock_reg),
    .lock_inputs({
      lock_input_reg[7],
      lock_input_reg[6],
      lock_input_reg[5],
      lock_input_reg[4],
      lock_input_reg[3],
      lock_input_reg[2],
      lock_input_reg[1],
      lock_input_reg[0]
    }),
    .candidates({
      candidate[7],
      candidate[6],
      candidate[5],
      candidate[4],
      candidate[3],
      candidate[2],
      candidate[1],
      candidate[0]
    }),
    .channel_busy(channel_busy),
    .channel_ok(channel_ok),
    .starved_store(starved_store)
);
