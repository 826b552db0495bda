module wbl_fault_unit_chk (
    input wire             clk,
    input wire             rst_n,
    input wire [     15:0] s_fault_valid,
    input wire [     15:0] s_fault_ready,
    input wire [16*67-1:0] s_fault_rec,
    input wire             s_read_valid,
    input wire             s_read_ready,
    input wire             m_data_valid,
    input wire [  8*6-1:0] queue_count,
    input wire [ 8*16-1:0] overflow_count,
    input wire [      7:0] fault_event,
    input wire [      7:0] irq_fault,
    input wire [      5:0] count_reg     [0:7],
    input wire [      5:0] ram_count_reg [0:7],
    input wire [      7:0] head_valid_reg,
    input wire [      7:0] landing_reg
);

  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_fault_ready))
  else $error("more than one fault record taken in a cycle");

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (s_fault_ready & ~s_fault_valid) == 16'd0)
  else $error("fault ready without valid");

  a_event_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fault_event))
  else $error("more than one fault event in a cycle");

  a_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n) m_data_valid == $past(
      s_read_valid && s_read_ready
  ))
  else $error("head data not one cycle after the read");

  genvar p, t;
  generate
    for (p = 0; p < 16; p = p + 1) begin : g_port
      // l1 side holds its record, and every record is taken within sixteen cycles
      wbl_handshake_chk #(
          .WIDTH(67)
      ) u_handshake (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(s_fault_valid[p]),
          .ready(s_fault_ready[p]),
          .data (s_fault_rec[67*p+:67])
      );

      int unsigned waited;
      always @(posedge clk) begin
        if (!rst_n || !s_fault_valid[p] || s_fault_ready[p]) begin
          waited <= 0;
        end else begin
          waited <= waited + 1;
        end
      end

      a_drain :
      assert property (@(posedge clk) disable iff (!rst_n) waited < 16)
      else $error("fault port %0d waited %0d cycles", p, waited);
    end

    for (t = 0; t < 8; t = t + 1) begin : g_tenant
      a_count_max :
      assert property (@(posedge clk) disable iff (!rst_n) queue_count[6*t+:6] <= 6'd32)
      else $error("tenant %0d queue count above 32", t);

      // every record is in one place: the head flops, the ram, or between them
      a_conservation :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(count_reg[t]) == 32'(ram_count_reg[t]) + 32'(head_valid_reg[t]) + 32'(landing_reg[t]))
      else $error("tenant %0d queue count does not match its storage", t);

      a_landing_empty_head :
      assert property (@(posedge clk) disable iff (!rst_n) landing_reg[t] |-> !head_valid_reg[t])
      else $error("tenant %0d refill lands on a valid head", t);

      a_irq_level :
      assert property (@(posedge clk) disable iff (!rst_n)
          irq_fault[t] == (queue_count[6*t+:6] != 6'd0))
      else $error("tenant %0d irq_fault differs from queue state", t);
    end
  endgenerate

  cp_fault_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_count != '0);

endmodule

bind wbl_fault_unit wbl_fault_unit_chk u_wbl_fault_unit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_fault_valid (s_fault_valid),
    .s_fault_ready (s_fault_ready),
    .s_fault_rec   (s_fault_rec),
    .s_read_valid  (s_read_valid),
    .s_read_ready  (s_read_ready),
    .m_data_valid  (m_data_valid),
    .queue_count   (queue_count),
    .overflow_count(overflow_count),
    .fault_event   (fault_event),
    .irq_fault     (irq_fault),
    .count_reg     (count_reg),
    .ram_count_reg (ram_count_reg),
    .head_valid_reg(head_valid_reg),
    .landing_reg   (landing_reg)
);
