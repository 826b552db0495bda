module wbl_tag_state #(
    parameter SETS = 16,
    parameter WAYS = 8,
    parameter FRESH_AGE_W = 9
) (
    input wire clk,
    input wire rst_n,

    // events of the cycle, later ones taking precedence on the same line
    input wire                         s_hit_valid,
    input wire [$clog2(SETS*WAYS)-1:0] s_hit_index,
    input wire                         s_load_valid,
    input wire [$clog2(SETS*WAYS)-1:0] s_load_index,
    input wire                         s_fill_valid,
    input wire [$clog2(SETS*WAYS)-1:0] s_fill_index,
    input wire                         s_fill_error,
    input wire                         s_store_valid,
    input wire [$clog2(SETS*WAYS)-1:0] s_store_index,
    input wire                         s_clean_valid,
    input wire [$clog2(SETS*WAYS)-1:0] s_clean_index,
    input wire                         s_alloc_valid,
    input wire [$clog2(SETS*WAYS)-1:0] s_alloc_index,

    output reg [SETS*WAYS-1:0] m_valid,
    output reg [SETS*WAYS-1:0] m_pending,
    output reg [SETS*WAYS-1:0] m_dirty,
    output reg [SETS*WAYS-1:0] m_fetch,
    output reg [SETS*WAYS-1:0] m_used,
    output reg [SETS*WAYS-1:0] m_fresh,
    output reg                 m_fresh_end
);

  localparam LINES = SETS * WAYS;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);

  reg [LINES-1:0] valid_next;
  reg [LINES-1:0] pending_next;
  reg [LINES-1:0] dirty_next;
  reg [LINES-1:0] fetch_next;
  reg [LINES-1:0] used_next;

  always @(*) begin : b_next
    integer i;

    valid_next   = m_valid;
    pending_next = m_pending;
    dirty_next   = m_dirty;
    fetch_next   = m_fetch;
    used_next    = m_used;

    if (s_hit_valid) begin
      used_next[s_hit_index] = 1'b1;
    end

    if (s_load_valid) begin
      fetch_next[s_load_index] = 1'b0;
    end

    if (s_fill_valid) begin
      valid_next[s_fill_index]   = !s_fill_error;
      pending_next[s_fill_index] = 1'b0;
      dirty_next[s_fill_index]   = 1'b0;
    end

    if (s_store_valid) begin
      dirty_next[s_store_index] = 1'b1;
    end

    if (s_clean_valid) begin
      dirty_next[s_clean_index] = 1'b0;
    end

    if (s_alloc_valid) begin
      valid_next[s_alloc_index]   = 1'b0;
      pending_next[s_alloc_index] = 1'b1;
      dirty_next[s_alloc_index]   = 1'b0;
      fetch_next[s_alloc_index]   = 1'b1;
      used_next[s_alloc_index]    = 1'b1;
    end

    // not-recently-used bits of a set clear once every way is used
    for (i = 0; i < SETS; i = i + 1) begin
      if (&used_next[i*WAYS+:WAYS]) begin
        used_next[i*WAYS+:WAYS] = {WAYS{1'b0}};
        if (s_alloc_valid && (s_alloc_index[SET_W+WAY_W-1:WAY_W] == i[SET_W-1:0])) begin
          used_next[s_alloc_index] = 1'b1;
        end
      end
    end
  end

  // A filled line stays fresh until a lookup hits it, or for one to two ages of FRESH_AGE_W bits
  // of cycles.
  reg [      LINES-1:0] fresh_next;
  reg [      LINES-1:0] fresh_old_reg;
  reg [      LINES-1:0] fresh_old_next;
  reg [FRESH_AGE_W-1:0] fresh_age_reg;
  wire                  fresh_tick = &fresh_age_reg;

  always @(*) begin : b_fresh
    integer i;

    for (i = 0; i < LINES; i = i + 1) begin
      fresh_next[i] = m_fresh[i];
      fresh_old_next[i] = fresh_old_reg[i];
      if (s_fill_valid && !s_fill_error && (s_fill_index == i[SET_W+WAY_W-1:0])) begin
        fresh_next[i] = 1'b1;
        fresh_old_next[i] = 1'b0;
      end else if ((s_hit_valid && (s_hit_index == i[SET_W+WAY_W-1:0]))
                   || (s_alloc_valid && (s_alloc_index == i[SET_W+WAY_W-1:0]))
                   || (fresh_tick && fresh_old_reg[i])) begin
        fresh_next[i] = 1'b0;
        fresh_old_next[i] = 1'b0;
      end else if (fresh_tick) begin
        fresh_old_next[i] = m_fresh[i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_fresh       <= {LINES{1'b0}};
      m_fresh_end   <= 1'b0;
      fresh_old_reg <= {LINES{1'b0}};
      fresh_age_reg <= {FRESH_AGE_W{1'b0}};
    end else begin
      m_fresh       <= fresh_next;
      m_fresh_end   <= |(m_fresh & ~fresh_next);
      fresh_old_reg <= fresh_old_next;
      fresh_age_reg <= fresh_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid   <= {LINES{1'b0}};
      m_pending <= {LINES{1'b0}};
      m_dirty   <= {LINES{1'b0}};
      m_fetch   <= {LINES{1'b0}};
      m_used    <= {LINES{1'b0}};
    end else begin
      m_valid   <= valid_next;
      m_pending <= pending_next;
      m_dirty   <= dirty_next;
      m_fetch   <= fetch_next;
      m_used    <= used_next;
    end
  end

endmodule
