`include "wbl_defs.vh"

module wbl_l1_tgt #(
    parameter ENT_N = 32,
    parameter ENT_W = 5,
    parameter TGT_N = 64,
    parameter TGT_W = 6
) (
    input wire clk,
    input wire rst_n,

    // new target from the commit stage
    input wire                    add_valid,
    input wire [       TGT_W-1:0] add_slot,
    input wire [       ENT_W-1:0] add_entry,
    input wire [   `WBL_ID_W-1:0] add_id,
    input wire [ `WBL_WARP_W-1:0] add_warp,
    input wire [             3:0] add_sectors,
    input wire [ `WBL_ATAG_W-1:0] add_ptag,
    input wire [ `WBL_MODE_W-1:0] add_mode,
    input wire [`WBL_SCOPE_W-1:0] add_scope,
    input wire                    add_bypass,

    // entry state
    input wire [                 ENT_N-1:0] ent_idle,
    input wire [               ENT_N*4-1:0] ent_avail,
    input wire [               ENT_N*4-1:0] ent_errors,
    input wire [   ENT_N*`WBL_STATUS_W-1:0] ent_status,
    input wire [ENT_N*`WBL_LINE_ATAG_W-1:0] ent_atags,

    // offer to the response port
    input  wire                    record_blocked,
    output wire                    offer_valid,
    output wire [       ENT_W-1:0] offer_entry,
    output wire [   `WBL_ID_W-1:0] offer_id,
    output wire [ `WBL_WARP_W-1:0] offer_warp,
    output wire [             3:0] offer_sectors,
    output wire [ `WBL_ATAG_W-1:0] offer_ptag,
    output wire [ `WBL_MODE_W-1:0] offer_mode,
    output wire [`WBL_SCOPE_W-1:0] offer_scope,
    output wire                    offer_bypass,
    input  wire                    offer_take,

    output wire [TGT_W-1:0] free_slot,
    output wire             free_ok
);

  reg  [       TGT_N-1:0] valid_reg;
  reg  [       TGT_N-1:0] ready_reg;
  reg  [       TGT_N-1:0] record_reg;
  reg  [       ENT_W-1:0] entry_reg       [0:TGT_N-1];
  reg  [   `WBL_ID_W-1:0] id_reg          [0:TGT_N-1];
  reg  [ `WBL_WARP_W-1:0] warp_reg        [0:TGT_N-1];
  reg  [             3:0] sectors_reg     [0:TGT_N-1];
  reg  [ `WBL_ATAG_W-1:0] ptag_reg        [0:TGT_N-1];
  reg  [ `WBL_MODE_W-1:0] mode_reg        [0:TGT_N-1];
  reg  [`WBL_SCOPE_W-1:0] scope_reg       [0:TGT_N-1];
  reg  [       TGT_N-1:0] bypass_reg;
  reg                     offer_valid_reg;
  reg  [       TGT_W-1:0] offer_slot_reg;
  wire [       TGT_N-1:0] offered;

  reg  [       TGT_N-1:0] ready_next;
  reg  [       TGT_N-1:0] record_next;


  // readiness and fault need, registered because they never change once a target is ready
  always @(*) begin : b_ready
    integer i, s;

    s = 0;
    for (i = 0; i < TGT_N; i = i + 1) begin
      ready_next[i]  = 1'b0;
      record_next[i] = 1'b0;
      if (bypass_reg[i]) begin
        ready_next[i] = ent_idle[entry_reg[i]];
        record_next[i] = (ent_status[entry_reg[i]*`WBL_STATUS_W+:`WBL_STATUS_W] ==
                          `WBL_ST_TAG_FAULT);
      end else begin
        ready_next[i] = ((sectors_reg[i] & ~ent_avail[entry_reg[i]*4+:4]) == 4'd0);
        if ((mode_reg[i] != `WBL_MODE_OFF) &&
            ((sectors_reg[i] & ent_errors[entry_reg[i]*4+:4]) == 4'd0)) begin
          for (s = 0; s < 4; s = s + 1) begin
            if (sectors_reg[i][s] &&
                (ent_atags[{entry_reg[i], s[1:0], 2'b00}+:4] != ptag_reg[i])) begin
              record_next[i] = 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin : b_valid
    integer i;

    if (!rst_n) begin
      valid_reg  <= {TGT_N{1'b0}};
      ready_reg  <= {TGT_N{1'b0}};
      record_reg <= {TGT_N{1'b0}};
    end else begin
      ready_reg  <= ready_next & valid_reg;
      record_reg <= record_next;
      for (i = 0; i < TGT_N; i = i + 1) begin
        if (offer_take && offered[i]) begin
          valid_reg[i] <= 1'b0;
        end
        if (add_valid && (add_slot == i[TGT_W-1:0])) begin
          valid_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (add_valid) begin
      entry_reg[add_slot]   <= add_entry;
      id_reg[add_slot]      <= add_id;
      warp_reg[add_slot]    <= add_warp;
      sectors_reg[add_slot] <= add_sectors;
      ptag_reg[add_slot]    <= add_ptag;
      mode_reg[add_slot]    <= add_mode;
      scope_reg[add_slot]   <= add_scope;
      bypass_reg[add_slot]  <= add_bypass;
    end
  end

  // registered offer, picked round-robin among ready targets other than the one on offer
  assign offered = {{(TGT_N - 1) {1'b0}}, offer_valid_reg} << offer_slot_reg;

  reg [TGT_N-1:0] above_reg;
  wire [TGT_N-1:0] candidates = ready_reg & valid_reg & ~offered &
      ~(record_reg & {TGT_N{record_blocked}});
  wire [TGT_N-1:0] candidates_above = candidates & above_reg;
  wire [TGT_N-1:0] pick = (|candidates_above) ? lowest_one(
      candidates_above
  ) : lowest_one(
      candidates
  );
  wire offer_stuck = offer_valid_reg && record_reg[offer_slot_reg] && record_blocked;
  wire reload = !offer_valid_reg || offer_take || offer_stuck;
  reg [TGT_W-1:0] pick_slot;
  reg [TGT_N-1:0] pick_above;

  always @(*) begin : b_pick_slot
    integer i;

    pick_slot = {TGT_W{1'b0}};
    for (i = 0; i < TGT_N; i = i + 1) begin
      pick_slot = pick_slot | ({TGT_W{pick[i]}} & i[TGT_W-1:0]);
    end
    pick_above = below_of(pick);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      offer_slot_reg  <= {TGT_W{1'b0}};
      above_reg       <= {TGT_N{1'b1}};
    end else if (reload) begin
      offer_valid_reg <= |candidates;
      if (|candidates) begin
        offer_slot_reg <= pick_slot;
        above_reg      <= pick_above;
      end
    end
  end

  assign offer_valid = offer_valid_reg;
  assign offer_entry = entry_reg[offer_slot_reg];
  assign offer_id = id_reg[offer_slot_reg];
  assign offer_warp = warp_reg[offer_slot_reg];
  assign offer_sectors = sectors_reg[offer_slot_reg];
  assign offer_ptag = ptag_reg[offer_slot_reg];
  assign offer_mode = mode_reg[offer_slot_reg];
  assign offer_scope = scope_reg[offer_slot_reg];
  assign offer_bypass = bypass_reg[offer_slot_reg];

  function automatic [TGT_N-1:0] below_of;
    input [TGT_N-1:0] bits;
    integer d;
    begin
      below_of = bits << 1;
      for (d = 1; d < TGT_N; d = d * 2) begin
        below_of = below_of | (below_of << d);
      end
    end
  endfunction

  function automatic [TGT_N-1:0] lowest_one;
    input [TGT_N-1:0] bits;
    begin
      lowest_one = bits & ~below_of(bits);
    end
  endfunction

  wbl_l1_free #(
      .SLOTS  (TGT_N),
      .SLOT_W (TGT_W),
      .RESERVE(5)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .busy     (valid_reg),
      .free_slot(free_slot),
      .free_ok  (free_ok)
  );

endmodule
