`include "wbl_defs.vh"

module wbl_l1_lbuf #(
    parameter ENT_N   = 32,
    parameter ENT_W   = 5,
    parameter READERS = 3
) (
    input wire clk,
    input wire rst_n,

    // fill and copy writes
    input wire                      fill_valid,
    input wire [         ENT_W-1:0] fill_entry,
    input wire [               3:0] fill_sectors,
    input wire                      fill_half,
    input wire [`WBL_HALF_BITS-1:0] fill_data,
    input wire                      copy_valid,
    input wire [         ENT_W-1:0] copy_entry,
    input wire [               3:0] copy_sectors,
    input wire [`WBL_LINE_BITS-1:0] copy_data,

    // readers, sector by sector, reader 0 first
    input  wire [         READERS*ENT_W-1:0] read_entry,
    input  wire [             READERS*4-1:0] read_want,
    output wire [             READERS*4-1:0] read_grant,
    output wire [                       3:0] first_inflight,
    output wire [        `WBL_LINE_BITS-1:0] first_landed,
    output wire [READERS*`WBL_LINE_BITS-1:0] read_held
);

  localparam SECTOR_BITS = 256;
  localparam LINE_BITS = `WBL_LINE_BITS;

  wire [      READERS*4-1:0] read_bank;
  wire [4*2*SECTOR_BITS-1:0] bank_rdata;
  reg  [      READERS*4-1:0] inflight_reg;
  reg  [      READERS*4-1:0] from_reg;
  reg  [      LINE_BITS-1:0] held_reg     [0:READERS-1];

  // line buffer, two banks per sector
  // Each sector has a pair of single-port banks, and a write goes to the bank that the first
  // waiting read does not need. A fill and a copy in the same cycle take one bank each, so
  // writes never wait and reads wait only for a cycle with two writes to their sector.
  genvar s, b;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_sector
      wire fill_write = fill_valid && fill_sectors[s] && (fill_half == s[1]);
      // the fill wins when both write the same sector of one entry
      wire copy_write = copy_valid && copy_sectors[s] && !(fill_write && (copy_entry == fill_entry));
      wire both_write = fill_write && copy_write;
      wire [SECTOR_BITS-1:0] fill_word = s[0] ? fill_data[2*SECTOR_BITS-1:SECTOR_BITS] :
          fill_data[SECTOR_BITS-1:0];
      wire [SECTOR_BITS-1:0] copy_word = copy_data[s*SECTOR_BITS+:SECTOR_BITS];
      reg [ENT_N-1:0] bank_of_reg;
      reg [READERS-1:0] want_bank;
      reg [READERS-1:0] grant;
      reg first_want;
      reg first_bank;
      reg [1:0] bank_write;
      reg [1:0] bank_fill;
      reg [1:0] bank_read;
      reg [ENT_W-1:0] bank_read_entry[0:1];

      always @(*) begin : b_arbitrate
        integer r;

        first_want = 1'b0;
        first_bank = 1'b0;
        for (r = READERS - 1; r >= 0; r = r - 1) begin
          want_bank[r] = bank_of_reg[read_entry[r*ENT_W+:ENT_W]];
          if (read_want[r*4+s]) begin
            first_want = 1'b1;
            first_bank = want_bank[r];
          end
        end

        if (both_write) begin
          bank_write = 2'b11;
          bank_fill  = 2'b01;
        end else if (fill_write || copy_write) begin
          bank_write = (first_want && !first_bank) ? 2'b10 : 2'b01;
          bank_fill  = fill_write ? bank_write : 2'b00;
        end else begin
          bank_write = 2'b00;
          bank_fill  = 2'b00;
        end

        grant = {READERS{1'b0}};
        bank_read = 2'b00;
        bank_read_entry[0] = {ENT_W{1'b0}};
        bank_read_entry[1] = {ENT_W{1'b0}};
        for (r = 0; r < READERS; r = r + 1) begin
          if (read_want[r*4+s] && !bank_write[want_bank[r]] && !bank_read[want_bank[r]]) begin
            grant[r] = 1'b1;
            bank_read[want_bank[r]] = 1'b1;
            bank_read_entry[want_bank[r]] = read_entry[r*ENT_W+:ENT_W];
          end
        end
      end

      for (b = 0; b < READERS; b = b + 1) begin : g_reader
        assign read_grant[b*4+s] = grant[b];
        assign read_bank[b*4+s]  = want_bank[b];
      end

      for (b = 0; b < 2; b = b + 1) begin : g_bank
        wire [ENT_W-1:0] write_entry = bank_fill[b] ? fill_entry : copy_entry;

        wbl_ram_sp #(
            .DEPTH(ENT_N),
            .WIDTH(SECTOR_BITS)
        ) u_ram (
            .clk  (clk),
            .en   (bank_write[b] || bank_read[b]),
            .we   (bank_write[b]),
            .addr (bank_write[b] ? write_entry : bank_read_entry[b]),
            .wdata(bank_fill[b] ? fill_word : copy_word),
            .rdata(bank_rdata[(s*2+b)*SECTOR_BITS+:SECTOR_BITS])
        );
      end

      always @(posedge clk) begin : b_bank_of
        integer i;

        if (!rst_n) begin
          bank_of_reg <= {ENT_N{1'b0}};
        end else begin
          for (i = 0; i < ENT_N; i = i + 1) begin
            if (bank_write[0] && ((bank_fill[0] ? fill_entry : copy_entry) == i[ENT_W-1:0])) begin
              bank_of_reg[i] <= 1'b0;
            end
            if (bank_write[1] && ((bank_fill[1] ? fill_entry : copy_entry) == i[ENT_W-1:0])) begin
              bank_of_reg[i] <= 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  // read data lands one cycle after the grant and is held per reader
  function automatic [SECTOR_BITS-1:0] landing;
    input [4*2*SECTOR_BITS-1:0] rdata;
    input integer sector;
    input bank;
    begin
      landing = rdata[(sector*2+{31'd0, bank})*SECTOR_BITS+:SECTOR_BITS];
    end
  endfunction

  always @(posedge clk) begin : b_held
    integer r, k;

    if (!rst_n) begin
      inflight_reg <= {READERS * 4{1'b0}};
    end else begin
      inflight_reg <= read_grant;
    end
    from_reg <= read_bank;
    for (r = 0; r < READERS; r = r + 1) begin
      for (k = 0; k < 4; k = k + 1) begin
        if (inflight_reg[r*4+k]) begin
          held_reg[r][k*SECTOR_BITS+:SECTOR_BITS] <= landing(bank_rdata, k, from_reg[r*4+k]);
        end
      end
    end
  end

  // the response register also takes the data of the cycle it lands
  assign first_inflight = inflight_reg[3:0];

  genvar gr, gk;
  generate
    for (gr = 0; gr < READERS; gr = gr + 1) begin : g_held
      assign read_held[gr*LINE_BITS+:LINE_BITS] = held_reg[gr];
    end
    for (gk = 0; gk < 4; gk = gk + 1) begin : g_first
      assign first_landed[gk*SECTOR_BITS+:SECTOR_BITS] = landing(bank_rdata, gk, from_reg[gk]);
    end
  endgenerate

endmodule
