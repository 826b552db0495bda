module wbl_tag_scrub #(
    parameter SETS = 16,
    parameter WAYS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [SETS*WAYS-1:0] s_valid,
    input wire [SETS*WAYS-1:0] s_pending,
    input wire [SETS*WAYS-1:0] s_dirty,

    // clean op for one dirty way
    output wire                                 m_want,
    output wire [$clog2(SETS*WAYS)-1:0] m_index,
    input  wire                                 s_take
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  // a set keeps this many clean ways that no miss holds
  localparam CLEAN_KEEP = 2;

  reg [SET_W-1:0] set_reg;

  // one set per cycle, in turn
  reg [WAYS-1:0] dirty_ways;
  reg [WAYS-1:0] clean_ways;
  reg [WAY_W:0] clean_count;
  reg [WAY_W-1:0] way;
  integer i;
  always @(*) begin
    clean_count = {(WAY_W + 1) {1'b0}};
    way = {WAY_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      dirty_ways[i] = s_valid[{set_reg, i[WAY_W-1:0]}] && s_dirty[{set_reg, i[WAY_W-1:0]}] &&
          !s_pending[{set_reg, i[WAY_W-1:0]}];
      clean_ways[i] = !s_pending[{set_reg, i[WAY_W-1:0]}] && !dirty_ways[i];
      clean_count = clean_count + {{WAY_W{1'b0}}, clean_ways[i]};
    end
    for (i = WAYS - 1; i >= 0; i = i - 1) begin
      if (dirty_ways[i]) begin
        way = i[WAY_W-1:0];
      end
    end
  end

  assign m_want  = (clean_count < CLEAN_KEEP) && (|dirty_ways);
  assign m_index = {set_reg, way};

  always @(posedge clk) begin
    if (!rst_n) begin
      set_reg <= {SET_W{1'b0}};
    end else if (!m_want || s_take) begin
      set_reg <= set_reg + 1'b1;
    end
  end

endmodule
