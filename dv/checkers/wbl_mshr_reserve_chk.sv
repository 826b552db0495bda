module wbl_mshr_reserve_chk #(
    parameter N = 96,
    parameter TN = 8
) (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] a_tenant,
    input wire [6:0] a_quota,
    input wire       a_ok,
    input wire [6:0] a_id,
    input wire       c_alloc_valid,
    input wire [6:0] owned_reg    [0:TN-1],
    input wire [2:0] tenant_reg   [ 0:N-1],
    input wire [N-1:0] valid_reg
);

  // a tenant holding fewer than its four reserved entries can always allocate, up to its quota
  a_reserved_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owned_reg[a_tenant] < 7'd4) && (owned_reg[a_tenant] < a_quota) |-> a_ok)
  else $error("tenant %0d holds %0d mshrs and cannot allocate", a_tenant, owned_reg[a_tenant]);

  // the same, counted over the live entries rather than the tenant's own count
  logic [6:0] held;
  always_comb begin
    held = 7'd0;
    for (int i = 0; i < N; i++) begin
      if (valid_reg[i] && (tenant_reg[i] == a_tenant)) begin
        held = held + 7'd1;
      end
    end
  end

  a_reserve_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held < 7'd4) && (owned_reg[a_tenant] < a_quota) |-> a_ok)
  else $error("tenant %0d holds %0d live mshrs and cannot allocate", a_tenant, held);

  // a reserved entry only ever belongs to its own tenant
  for (genvar i = 0; i < 32; i++) begin : g_reserved
    a_reserved_owner :
    assert property (@(posedge clk) disable iff (!rst_n) valid_reg[i] |-> tenant_reg[i] == i / 4)
    else $error("reserved mshr %0d held by tenant %0d", i, tenant_reg[i]);
  end

  // the shared entries are all taken while a tenant still allocates
  cp_reserved_under_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      c_alloc_valid && (&valid_reg[N-1:32]) && (a_id < 7'd32));

  cp_tenant_at_quota :
  cover property (@(posedge clk) disable iff (!rst_n) !a_ok && (owned_reg[a_tenant] >= a_quota));

endmodule

bind wbl_l2_mshr wbl_mshr_reserve_chk u_wbl_mshr_reserve_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .a_tenant     (a_tenant),
    .a_quota      (a_quota),
    .a_ok         (a_ok),
    .a_id         (a_id),
    .c_alloc_valid(c_alloc_valid),
    .owned_reg    (u_tenants.owned_reg),
    .tenant_reg   (tenant_reg),
    .valid_reg    (valid_reg)
);
