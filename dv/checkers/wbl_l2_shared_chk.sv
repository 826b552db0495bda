`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_shared_drain_chk (
    input wire              clk,
    input wire              rst_n,
    input wire [`L2K_W-1:0] kind,
    input wire              query_stale,
    input wire [      28:0] query_entry,
    input wire              tag_write,
    input wire [`L2E_W-1:0] tag_write_entry
);

  localparam ENTRY_VALID = `L2E_VALID_LSB - `L2E_OWNER_LSB;
  localparam ENTRY_DIRTY = `L2E_DIRTY_LSB - `L2E_OWNER_LSB;

  wire [3:0] written = query_entry[ENTRY_DIRTY+:4] & query_entry[ENTRY_VALID+:4];
  wire [3:0] kept = tag_write_entry[`L2E_DIRTY_LSB+:4] & tag_write_entry[`L2E_VALID_LSB+:4];

  // another tenant's writes in the line of a stale mshr stay
  a_stale_keeps_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((kind == `L2K_INSTALL) || (kind == `L2K_ANSWER)) && query_stale && tag_write |->
      (written & ~kept) == 4'd0)
  else $error("shared: a stale mshr dropped written sectors %b of its line", written & ~kept);

endmodule

module wbl_l2_shared_front_chk (
    input wire                 clk,
    input wire                 rst_n,
    input wire [   `L2K_W-1:0] s3_kind,
    input wire [         15:0] s3_old_ways,
    input wire [16*`L2E_W-1:0] s3_entries
);

  function automatic logic [15:0] written_ways(input logic [16*`L2E_W-1:0] entries);
    for (int w = 0; w < 16; w++) begin
      written_ways[w] = |(entries[w*`L2E_W+`L2E_DIRTY_LSB+:4] & entries[w*`L2E_W+`L2E_VALID_LSB+:4]);
    end
  endfunction

  // a walk step clears only clean lines
  a_walk_spares_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3_kind == `L2K_WALK) |-> (s3_old_ways & written_ways(s3_entries)) == 16'd0)
  else $error("shared: a walk step would clear a way holding written sectors");

endmodule

bind wbl_l2_commit wbl_l2_shared_drain_chk u_wbl_l2_shared_drain_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .kind           (s4_header[`L2H_KIND_LSB+:`L2K_W]),
    .query_stale    (query_stale),
    .query_entry    (query_entry),
    .tag_write      (drain_tag_write),
    .tag_write_entry(drain_tag_write_entry)
);

bind wbl_l2_pipe_front wbl_l2_shared_front_chk u_wbl_l2_shared_front_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s3_kind    (s3_kind),
    .s3_old_ways(s3_old_ways),
    .s3_entries (s3_entries)
);
