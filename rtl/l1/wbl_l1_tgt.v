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

    // entry state when a target is added
    input wire [                 ENT_N-1:0] ent_valid,
    input wire [                 ENT_N-1:0] ent_idle,
    input wire [               ENT_N*4-1:0] ent_avail,
    input wire [               ENT_N*4-1:0] ent_errors,
    input wire [   ENT_N*`WBL_STATUS_W-1:0] ent_status,
    input wire [ENT_N*`WBL_LINE_ATAG_W-1:0] ent_atags,

    // entry updates
    input wire                        arrive_valid,
    input wire [           ENT_W-1:0] arrive_entry,
    input wire [                 3:0] arrive_sectors,
    input wire [                 3:0] arrive_errors,
    input wire [                 3:0] arrive_tagged,
    input wire [`WBL_LINE_ATAG_W-1:0] arrive_atags,
    input wire                        arrive_idle,
    input wire [   `WBL_STATUS_W-1:0] arrive_status,
    input wire                        copy_valid,
    input wire [           ENT_W-1:0] copy_entry,
    input wire [                 3:0] copy_sectors,
    input wire [`WBL_LINE_ATAG_W-1:0] copy_atags,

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
    output wire [       TGT_W-1:0] offer_slot,
    input  wire                    offer_hold,
    input  wire                    offer_take,

    output wire [TGT_W-1:0] free_slot,
    output wire             free_ok
);

  reg  [       TGT_N-1:0] valid_reg;
  wire [       TGT_N-1:0] ready;
  wire [       TGT_N-1:0] record;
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


  // readiness and fault need
  // Each slot follows the fills and copies of its own entry instead of reading the entry state
  // every cycle. The entry state is read once, when the target is added.
  reg [3:0] missing_reg [0:TGT_N-1];
  reg [3:0] mismatch_reg[0:TGT_N-1];
  reg [TGT_N-1:0] errored_reg;
  reg [TGT_N-1:0] done_reg;
  reg [TGT_N-1:0] fault_reg;

  wire add_fresh = !ent_valid[add_entry];
  wire [3:0] add_avail = add_fresh ? 4'd0 : ent_avail[add_entry*4+:4];
  wire [3:0] add_errors = add_fresh ? 4'd0 : ent_errors[add_entry*4+:4];
  wire [`WBL_LINE_ATAG_W-1:0] add_atags = ent_atags[add_entry*`WBL_LINE_ATAG_W+:`WBL_LINE_ATAG_W];
  wire add_idle = !add_fresh && ent_idle[add_entry];
  wire [`WBL_STATUS_W-1:0] add_status = add_fresh ? `WBL_ST_OKAY :
      ent_status[add_entry*`WBL_STATUS_W+:`WBL_STATUS_W];

  always @(*) begin : b_ready
    integer i;

    for (i = 0; i < TGT_N; i = i + 1) begin
      if (bypass_reg[i]) begin
        ready_next[i]  = done_reg[i];
        record_next[i] = fault_reg[i];
      end else begin
        ready_next[i] = (missing_reg[i] == 4'd0);
        record_next[i] = (mode_reg[i] != `WBL_MODE_OFF) && !errored_reg[i] &&
            (|(mismatch_reg[i] & sectors_reg[i]));
      end
    end
  end

  assign ready  = ready_next & valid_reg;
  assign record = record_next;

  always @(posedge clk) begin : b_follow
    integer i, s;
    reg [ENT_W-1:0] entry;
    reg [3:0] sectors;
    reg [`WBL_ATAG_W-1:0] ptag;
    reg [3:0] missing;
    reg [3:0] mismatch;
    reg errored;
    reg done;
    reg fault;
    reg fill_hit;
    reg copy_hit;

    for (i = 0; i < TGT_N; i = i + 1) begin
      if (add_valid && (add_slot == i[TGT_W-1:0])) begin
        entry = add_entry;
        sectors = add_sectors;
        ptag = add_ptag;
        missing = add_sectors & ~add_avail;
        errored = |(add_sectors & add_errors);
        done = add_idle;
        fault = (add_status == `WBL_ST_TAG_FAULT);
        for (s = 0; s < 4; s = s + 1) begin
          mismatch[s] = (add_atags[s*4+:4] != add_ptag);
        end
      end else begin
        entry = entry_reg[i];
        sectors = sectors_reg[i];
        ptag = ptag_reg[i];
        missing = missing_reg[i];
        errored = errored_reg[i];
        done = done_reg[i];
        fault = fault_reg[i];
        mismatch = mismatch_reg[i];
      end

      fill_hit = arrive_valid && (arrive_entry == entry);
      copy_hit = copy_valid && (copy_entry == entry);
      if (fill_hit) begin
        missing = missing & ~arrive_sectors;
        errored = errored || (|(sectors & arrive_errors));
        done = done || arrive_idle;
        fault = (arrive_status == `WBL_ST_TAG_FAULT);
      end
      if (copy_hit) begin
        missing = missing & ~copy_sectors;
      end
      for (s = 0; s < 4; s = s + 1) begin
        if (fill_hit && arrive_tagged[s]) begin
          mismatch[s] = (arrive_atags[s*4+:4] != ptag);
        end else if (copy_hit && copy_sectors[s]) begin
          mismatch[s] = (copy_atags[s*4+:4] != ptag);
        end
      end

      if (!rst_n) begin
        missing_reg[i]  <= 4'd0;
        mismatch_reg[i] <= 4'd0;
        errored_reg[i]  <= 1'b0;
        done_reg[i]     <= 1'b0;
        fault_reg[i]    <= 1'b0;
      end else begin
        missing_reg[i]  <= missing;
        mismatch_reg[i] <= mismatch;
        errored_reg[i]  <= errored;
        done_reg[i]     <= done;
        fault_reg[i]    <= fault;
      end
    end
  end

  always @(posedge clk) begin : b_valid
    integer i;

    if (!rst_n) begin
      valid_reg <= {TGT_N{1'b0}};
    end else begin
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
  wire [TGT_N-1:0] candidates = ready & ~offered & ~(record & {TGT_N{record_blocked}});
  wire [TGT_N-1:0] candidates_above = candidates & above_reg;
  wire [TGT_N-1:0] pick = (|candidates_above) ? lowest_one(
      candidates_above
  ) : lowest_one(
      candidates
  );
  // an offer held for a system acquire steps aside while others are ready
  wire offer_stuck = offer_valid_reg && ((record[offer_slot_reg] && record_blocked) ||
      (offer_hold && (|candidates)));
  wire reload = !offer_valid_reg || offer_take || offer_stuck;
  reg [TGT_W-1:0] pick_slot;
  reg [TGT_N-1:0] pick_above;
  reg [ENT_W-1:0] pick_entry;
  reg [`WBL_ID_W-1:0] pick_id;
  reg [`WBL_WARP_W-1:0] pick_warp;
  reg [3:0] pick_sectors;
  reg [`WBL_ATAG_W-1:0] pick_ptag;
  reg [`WBL_MODE_W-1:0] pick_mode;
  reg [`WBL_SCOPE_W-1:0] pick_scope;
  reg pick_bypass;

  // the picked slot is one-hot, so its fields are an and-or select
  always @(*) begin : b_pick_slot
    integer i;

    pick_slot = {TGT_W{1'b0}};
    pick_entry = {ENT_W{1'b0}};
    pick_id = {`WBL_ID_W{1'b0}};
    pick_warp = {`WBL_WARP_W{1'b0}};
    pick_sectors = 4'd0;
    pick_ptag = {`WBL_ATAG_W{1'b0}};
    pick_mode = {`WBL_MODE_W{1'b0}};
    pick_scope = {`WBL_SCOPE_W{1'b0}};
    pick_bypass = 1'b0;
    for (i = 0; i < TGT_N; i = i + 1) begin
      pick_slot = pick_slot | ({TGT_W{pick[i]}} & i[TGT_W-1:0]);
      pick_entry = pick_entry | ({ENT_W{pick[i]}} & entry_reg[i]);
      pick_id = pick_id | ({`WBL_ID_W{pick[i]}} & id_reg[i]);
      pick_warp = pick_warp | ({`WBL_WARP_W{pick[i]}} & warp_reg[i]);
      pick_sectors = pick_sectors | ({4{pick[i]}} & sectors_reg[i]);
      pick_ptag = pick_ptag | ({`WBL_ATAG_W{pick[i]}} & ptag_reg[i]);
      pick_mode = pick_mode | ({`WBL_MODE_W{pick[i]}} & mode_reg[i]);
      pick_scope = pick_scope | ({`WBL_SCOPE_W{pick[i]}} & scope_reg[i]);
      pick_bypass = pick_bypass | (pick[i] & bypass_reg[i]);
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

  // copies of the offered slot's fields, which stay fixed while the slot is valid, so the
  // response port does not wait on a 64-way select
  reg [ENT_W-1:0] offer_entry_reg;
  reg [`WBL_ID_W-1:0] offer_id_reg;
  reg [`WBL_WARP_W-1:0] offer_warp_reg;
  reg [3:0] offer_sectors_reg;
  reg [`WBL_ATAG_W-1:0] offer_ptag_reg;
  reg [`WBL_MODE_W-1:0] offer_mode_reg;
  reg [`WBL_SCOPE_W-1:0] offer_scope_reg;
  reg offer_bypass_reg;

  always @(posedge clk) begin
    if (reload && (|candidates)) begin
      offer_entry_reg   <= pick_entry;
      offer_id_reg      <= pick_id;
      offer_warp_reg    <= pick_warp;
      offer_sectors_reg <= pick_sectors;
      offer_ptag_reg    <= pick_ptag;
      offer_mode_reg    <= pick_mode;
      offer_scope_reg   <= pick_scope;
      offer_bypass_reg  <= pick_bypass;
    end
  end

  assign offer_valid = offer_valid_reg;
  assign offer_entry = offer_entry_reg;
  assign offer_id = offer_id_reg;
  assign offer_warp = offer_warp_reg;
  assign offer_sectors = offer_sectors_reg;
  assign offer_ptag = offer_ptag_reg;
  assign offer_mode = offer_mode_reg;
  assign offer_scope = offer_scope_reg;
  assign offer_bypass = offer_bypass_reg;
  assign offer_slot = offer_slot_reg;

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
