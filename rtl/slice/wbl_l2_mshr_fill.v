`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_fill #(
    parameter N  = `L2M_N,
    parameter FB = 8
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] alloc,

    // fill beats
    input  wire                      s_fill_valid,
    output wire                      s_fill_ready,
    input  wire [     `L2M_ID_W-1:0] s_fill_id,
    input  wire                      s_fill_half,
    input  wire                      s_fill_last,
    input  wire                      s_fill_error,
    input  wire [`WBL_HALF_BITS-1:0] s_fill_data,
    output wire                      fill_fire,
    output wire                      fill_err,

    // buffer lines
    output reg  [           N-1:0] fb_owned,
    output reg  [N*$clog2(FB)-1:0] fb_index,

    // release by a taken install with data, or a cycle after the free of the entry
    input wire                 release_valid,
    input wire                 free_late,
    input wire [`L2M_ID_W-1:0] freed_late_id,

    // line read for the drain offer being loaded
    input  wire                      load_with_data,
    input  wire [    $clog2(FB)-1:0] load_line,
    output wire [    $clog2(FB)-1:0] rd_line,
    output wire [`WBL_LINE_BITS-1:0] rd_data
);

  localparam IDW = `L2M_ID_W;
  localparam FB_W = $clog2(FB);
  localparam FB_NOALLOC = 2;

  reg [ FB-1:0] collect_reg;
  reg [ FB-1:0] full_reg;
  reg [IDW-1:0] id_reg      [0:FB-1];
  reg [ FB-1:0] err_reg;
  reg [FB_W-1:0] rd_line_reg;

  // Line held by each entry, registered so that the drain choice starts at flops. A line is
  // seen one cycle after it is complete. A released or freed line belongs to an entry that is
  // in flight or free, which the drain leaves out until the register has caught up. The line of
  // a freed entry stays full a cycle longer, and is left out here in that cycle because the
  // entry can be allocated again.
  reg [FB-1:0] line_kept;
  reg [N-1:0] owned_next;
  reg [N*FB_W-1:0] index_next;
  integer i;
  integer e0;
  always @(*) begin
    for (e0 = 0; e0 < FB; e0 = e0 + 1) begin
      line_kept[e0] = full_reg[e0] && !(free_late && (id_reg[e0] == freed_late_id));
    end
    for (i = 0; i < N; i = i + 1) begin
      owned_next[i] = 1'b0;
      index_next[i*FB_W+:FB_W] = {FB_W{1'b0}};
      for (e0 = 0; e0 < FB; e0 = e0 + 1) begin
        if (line_kept[e0] && (id_reg[e0] == i[IDW-1:0])) begin
          owned_next[i] = 1'b1;
          index_next[i*FB_W+:FB_W] = index_next[i*FB_W+:FB_W] | e0[FB_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fb_owned <= {N{1'b0}};
    end else begin
      fb_owned <= owned_next;
    end
    fb_index <= index_next;
  end

  // a beat joins the line collecting its read, or opens a free line
  reg [FB-1:0] beat_join;
  reg [FB-1:0] beat_open;
  integer e1;
  always @(*) begin
    beat_join = {FB{1'b0}};
    beat_open = {FB{1'b0}};
    for (e1 = 0; e1 < FB; e1 = e1 + 1) begin
      beat_join[e1] = collect_reg[e1] && (id_reg[e1] == s_fill_id);
    end
    for (e1 = FB - 1; e1 >= 0; e1 = e1 - 1) begin
      if (!collect_reg[e1] && !full_reg[e1]) begin
        beat_open = {FB{1'b0}};
        beat_open[e1] = 1'b1;
      end
    end
  end

  // lines kept by misses served without allocation are capped, so other fills keep flowing
  reg [FB_W:0] noalloc;
  integer e2;
  always @(*) begin
    noalloc = {(FB_W + 1) {1'b0}};
    for (e2 = 0; e2 < FB; e2 = e2 + 1) begin
      if ((collect_reg[e2] || full_reg[e2]) && !alloc[id_reg[e2]]) begin
        noalloc = noalloc + 1'b1;
      end
    end
  end

  wire open_ok = alloc[s_fill_id] || (noalloc < FB_NOALLOC);
  wire [FB-1:0] take = (|beat_join) ? beat_join : (open_ok ? beat_open : {FB{1'b0}});
  assign s_fill_ready = |take;
  assign fill_fire = s_fill_valid && s_fill_ready;
  assign fill_err = s_fill_error || (|(beat_join & err_reg));

  integer e3;
  always @(posedge clk) begin
    if (!rst_n) begin
      collect_reg <= {FB{1'b0}};
      full_reg <= {FB{1'b0}};
      err_reg <= {FB{1'b0}};
    end else begin
      for (e3 = 0; e3 < FB; e3 = e3 + 1) begin
        if (fill_fire && take[e3]) begin
          err_reg[e3] <= fill_err;
          collect_reg[e3] <= !s_fill_last;
          full_reg[e3] <= s_fill_last;
        end else if (full_reg[e3] && release_valid && (rd_line_reg == e3[FB_W-1:0])) begin
          full_reg[e3] <= 1'b0;
        end else if (full_reg[e3] && free_late && (id_reg[e3] == freed_late_id)) begin
          full_reg[e3] <= 1'b0;
        end
      end
    end
  end

  integer e4;
  always @(posedge clk) begin
    for (e4 = 0; e4 < FB; e4 = e4 + 1) begin
      if (fill_fire && take[e4]) begin
        id_reg[e4] <= s_fill_id;
      end
    end
  end

  // Line data, written by half lines and read as whole lines. The write address leaves out the
  // beat_open check, which only gates the enable.
  wire [FB-1:0] wr_line = (|beat_join) ? beat_join : beat_open;
  reg [FB_W-1:0] wr_entry;
  integer e5;
  always @(*) begin
    wr_entry = {FB_W{1'b0}};
    for (e5 = 0; e5 < FB; e5 = e5 + 1) begin
      wr_entry = wr_entry | ({FB_W{wr_line[e5]}} & e5[FB_W-1:0]);
    end
  end

  // The read address is a register, which follows the line of the offer being loaded. Between
  // offers with data it moves to a line that has just become full, so that line is read in the
  // cycle before its entry can first be loaded. A taken offer with data releases the line read.
  reg [FB-1:0] full_seen_reg;
  reg [FB_W-1:0] new_line;
  integer e6;
  always @(*) begin
    new_line = {FB_W{1'b0}};
    for (e6 = FB - 1; e6 >= 0; e6 = e6 - 1) begin
      if (full_reg[e6] && !full_seen_reg[e6]) begin
        new_line = e6[FB_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    full_seen_reg <= full_reg;
    if (load_with_data) begin
      rd_line_reg <= load_line;
    end else if (|(full_reg & ~full_seen_reg)) begin
      rd_line_reg <= new_line;
    end
  end

  assign rd_line = rd_line_reg;

  wbl_rf_1r1w #(
      .DEPTH (FB),
      .WIDTH (`WBL_LINE_BITS),
      .GROUPS(2)
  ) u_data (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(rd_line_reg),
      .rd_data(rd_data),
      .wr_en  ({fill_fire && s_fill_half, fill_fire && !s_fill_half}),
      .wr_addr(wr_entry),
      .wr_data({s_fill_data, s_fill_data})
  );

endmodule
