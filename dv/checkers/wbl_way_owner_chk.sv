`include "wbl_l2_fields.vh"

module wbl_way_owner_chk (
    input wire                clk,
    input wire                rst_n,
    input wire                tag_ready,
    input wire                tag_wr_en,
    input wire [         7:0] tag_wr_set,
    input wire [        15:0] tag_wr_ways,
    input wire [  `L2E_W-1:0] tag_wr_entry,
    input wire [      8*16-1:0] cfg_way_mask,
    input wire [           7:0] epoch
);

  // shadow of the owner, address tag and presence of every way
  logic [           2:0] owner  [256][16];
  logic [`L2E_TAG_W-1:0] tag    [256][16];
  bit                    present[256][16];
  bit                    system [256][16];
  bit                    era    [256][16];
  bit                    dirty  [256][16];
  bit                    shrink_dirty;
  logic [      8*16-1:0] mask_before;
  logic [          15:0] evicts;
  logic [          15:0] violation;

  function automatic bit entry_present(input logic [`L2E_W-1:0] e);
    return (|e[`L2E_VALID_LSB+:4]) || e[`L2E_PEND];
  endfunction

  // a tag write carries one entry and a mask of ways
  always_comb begin
    for (int way = 0; way < 16; way++) begin
      automatic int set = tag_wr_set;
      automatic logic [`L2E_W-1:0] e = tag_wr_entry;
      evicts[way] = tag_ready && tag_wr_en && tag_wr_ways[way] && entry_present(e) &&
          present[set][way] && (tag[set][way] != e[`L2E_TAG_LSB+:`L2E_TAG_W]);
      violation[way] = evicts[way] && (owner[set][way] != e[`L2E_OWNER_LSB+:3]) &&
          cfg_way_mask[owner[set][way]*16+way] &&
          !(system[set][way] && (era[set][way] != epoch[owner[set][way]]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !tag_ready) begin
      foreach (present[s, w]) present[s][w] = 0;
    end else begin
      for (int way = 0; way < 16; way++) begin
        if (tag_wr_en && tag_wr_ways[way]) begin
          automatic int set = tag_wr_set;
          automatic logic [`L2E_W-1:0] e = tag_wr_entry;
          present[set][way] = entry_present(e);
          owner[set][way] = e[`L2E_OWNER_LSB+:3];
          tag[set][way] = e[`L2E_TAG_LSB+:`L2E_TAG_W];
          system[set][way] = e[`L2E_SYS];
          era[set][way] = e[`L2E_EPOCH];
          dirty[set][way] = |(e[`L2E_DIRTY_LSB+:4] & e[`L2E_VALID_LSB+:4]);
        end
      end
    end
  end

  // a fill replaces another tenant's line only in a way that the owner's mask excludes, or a
  // system line of the owner's previous epoch, which no longer hits and is never dirty
  a_fill_keeps_owned_ways :
  assert property (@(posedge clk) disable iff (!rst_n) violation == 16'd0)
  else $error("a fill evicted another tenant's line from a way that tenant owns");

  // a way taken from a tenant's mask while it holds a dirty line of that tenant
  always @(posedge clk) begin
    mask_before  <= cfg_way_mask;
    shrink_dirty <= 1'b0;
    if (rst_n && tag_ready && ((mask_before & ~cfg_way_mask) != '0)) begin
      for (int set = 0; set < 256; set++) begin
        for (int way = 0; way < 16; way++) begin
          if (present[set][way] && dirty[set][way] && mask_before[owner[set][way]*16+way] &&
              !cfg_way_mask[owner[set][way]*16+way]) begin
            shrink_dirty <= 1'b1;
          end
        end
      end
    end
  end

  cp_way_shrink_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) shrink_dirty);

  c_eviction :
  cover property (@(posedge clk) disable iff (!rst_n) evicts != 16'd0);

endmodule

bind wbl_l2_lookup wbl_way_owner_chk u_wbl_way_owner_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tag_ready   (ready),
    .tag_wr_en   (tag_wr_en),
    .tag_wr_set  (tag_wr_set),
    .tag_wr_ways (tag_wr_ways),
    .tag_wr_entry(tag_wr_entry),
    .cfg_way_mask(cfg_way_mask),
    .epoch       (epoch)
);
