`include "wbl_defs.vh"

module wbl_l1_miss_chk (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        alloc_valid,
    input wire [                 4:0] alloc_entry,
    input wire                        fill_entry_flit,
    input wire [                 4:0] fill_entry,
    input wire [                 3:0] fill_sectors,
    input wire                        fill_half,
    input wire [ `WBL_HALF_BITS-1:0] fill_data,
    input wire                        copy_valid,
    input wire [                 4:0] copy_entry,
    input wire [                 3:0] copy_sectors,
    input wire [ `WBL_LINE_BITS-1:0] copy_data,
    input wire [              32*4-1:0] ent_arrived,
    input wire [                31:0] ent_installable,
    input wire                        rbuf_valid,
    input wire [                 4:0] rbuf_entry,
    input wire [                 3:0] rbuf_sectors,
    input wire                        rbuf_ready,
    input wire [ `WBL_LINE_BITS-1:0] rbuf_data,
    input wire                        inst_start,
    input wire                        inst_cand,
    input wire                        inst_done,
    input wire [                 4:0] inst_done_entry,
    input wire [                 4:0] ibuf_entry,
    input wire [ `WBL_LINE_BITS-1:0] ibuf_data,
    input wire                        both_write
);

  // line buffer as the flop version held it
  logic [255:0] shadow [32][4];
  logic [  3:0] written[32];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < 32; e++) written[e] <= 4'd0;
    end else begin
      for (int e = 0; e < 32; e++) begin
        if (alloc_valid && (alloc_entry == e[4:0])) written[e] <= 4'd0;
        for (int s = 0; s < 4; s++) begin
          if (fill_entry_flit && (fill_entry == e[4:0]) && fill_sectors[s] && (fill_half == s[1])) begin
            shadow[e][s]  <= s[0] ? fill_data[511:256] : fill_data[255:0];
            written[e][s] <= 1'b1;
          end else if (copy_valid && (copy_entry == e[4:0]) && copy_sectors[s]) begin
            shadow[e][s]  <= copy_data[s*256+:256];
            written[e][s] <= 1'b1;
          end
        end
      end
    end
  end

  function automatic logic line_matches(input logic [1023:0] data, input logic [4:0] entry,
                                        input logic [3:0] sectors);
    line_matches = 1'b1;
    for (int s = 0; s < 4; s++) begin
      if (sectors[s] && written[entry][s] && (data[s*256+:256] !== shadow[entry][s])) begin
        line_matches = 1'b0;
      end
    end
  endfunction

  // response data
  a_rbuf_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_valid && rbuf_ready |-> line_matches(rbuf_data, rbuf_entry, rbuf_sectors));

  // install data in the third stage
  a_ibuf_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      inst_done && ent_installable[inst_done_entry] |->
      line_matches(ibuf_data, ibuf_entry, ent_arrived[inst_done_entry*4+:4]));
  a_ibuf_entry :
  assert property (@(posedge clk) disable iff (!rst_n) inst_done |-> (ibuf_entry == inst_done_entry));

  // an install starts only from a slot that has read its line
  a_inst_start :
  assert property (@(posedge clk) disable iff (!rst_n) inst_start |-> inst_cand);

  // a ready response never waits long for its read
  a_rbuf_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_valid && !rbuf_ready |-> ##[1:64] (!rbuf_valid || rbuf_ready));

  cp_response_waits_rbuf :
  cover property (@(posedge clk) disable iff (!rst_n) rbuf_valid && !rbuf_ready ##1 rbuf_valid && !rbuf_ready);
  cp_fill_and_copy :
  cover property (@(posedge clk) disable iff (!rst_n) both_write);

endmodule

bind wbl_l1_miss wbl_l1_miss_chk u_wbl_l1_miss_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_valid     (alloc_valid),
    .alloc_entry     (alloc_entry),
    .fill_entry_flit (fill_entry_flit),
    .fill_entry      (fill_entry),
    .fill_sectors    (fill_sectors),
    .fill_half       (fill_half),
    .fill_data       (fill_data),
    .copy_valid      (copy_valid),
    .copy_entry      (copy_entry),
    .copy_sectors    (copy_sectors),
    .copy_data       (copy_data),
    .ent_arrived     (ent_arrived),
    .ent_installable (ent_installable),
    .rbuf_valid      (rbuf_valid),
    .rbuf_entry      (rbuf_entry),
    .rbuf_sectors    (rbuf_sectors),
    .rbuf_ready      (rbuf_ready),
    .rbuf_data       (rbuf_data),
    .inst_start      (inst_start),
    .inst_cand       (inst_cand),
    .inst_done       (inst_done),
    .inst_done_entry (inst_done_entry),
    .ibuf_entry      (ibuf_entry),
    .ibuf_data       (ibuf_data),
    .both_write      (u_lbuf.g_sector[0].both_write)
);
