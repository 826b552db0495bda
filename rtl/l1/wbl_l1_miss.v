`include "wbl_defs.vh"

module wbl_l1_miss #(
    parameter ENT_N = 32,
    parameter ENT_W = 5
) (
    input wire clk,
    input wire rst_n,

    // commit stage
    input wire                   alloc_valid,
    input wire [      ENT_W-1:0] alloc_entry,
    input wire [`WBL_LINE_W-1:0] alloc_line,
    input wire [            3:0] alloc_sectors,
    input wire                   alloc_bypass,
    input wire [            3:0] claim_sectors,
    input wire                   alloc_present,
    input wire [            1:0] alloc_way,
    input wire [`WBL_LINE_ATAG_W-1:0] alloc_atags,
    input wire                   merge_valid,
    input wire [      ENT_W-1:0] merge_entry,
    input wire [            3:0] merge_sectors,
    input wire [      ENT_N-1:0] stale_mask,
    input wire                   flash,
    input wire                   inst_start,
    input wire [      ENT_W-1:0] inst_start_entry,
    input wire                   inst_done,
    input wire [      ENT_W-1:0] inst_done_entry,
    input wire                   inst_done_ok,

    // tag word written by an install
    input wire       tag_wr_valid,
    input wire [6:0] tag_wr_set,
    input wire [1:0] tag_wr_way,

    // target count
    input wire             tgt_add,
    input wire [ENT_W-1:0] tgt_add_entry,
    input wire             tgt_done,
    input wire [ENT_W-1:0] tgt_done_entry,

    // hit sectors of a partial hit
    input wire                        copy_valid,
    input wire [           ENT_W-1:0] copy_entry,
    input wire [                 3:0] copy_sectors,
    input wire [  `WBL_LINE_BITS-1:0] copy_data,
    input wire [`WBL_LINE_ATAG_W-1:0] copy_atags,

    // fill flits
    input wire                       fill_valid,
    // the destination field is spent by the crossbar
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`WBL_RSP_FLIT_W-1:0] fill_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // state
    output wire [     ENT_N*`WBL_LINE_W-1:0] ent_line,
    output wire [                 ENT_N-1:0] ent_valid,
    output wire [                 ENT_N-1:0] ent_open,
    output wire [                 ENT_N-1:0] ent_stale,
    output wire [                 ENT_N-1:0] ent_installable,
    output wire [                 ENT_N-1:0] ent_idle,
    output wire [               ENT_N*4-1:0] ent_covered,
    output wire [               ENT_N*4-1:0] ent_arrived,
    output wire [               ENT_N*4-1:0] ent_avail,
    output wire [               ENT_N*4-1:0] ent_errors,
    output wire [   ENT_N*`WBL_STATUS_W-1:0] ent_status,
    output wire [ENT_N*`WBL_LINE_ATAG_W-1:0] ent_atags,
    output reg  [                 ENT_W-1:0] free_entry,
    output reg                               free_ok,
    output wire                              any_valid,
    output wire                              inst_cand,
    output wire [                 ENT_W-1:0] inst_cand_entry,
    output wire [           `WBL_LINE_W-1:0] inst_cand_line,
    output wire                              inst_cand_present,
    output wire [                       1:0] inst_cand_way,
    output wire [      `WBL_LINE_ATAG_W-1:0] inst_cand_keep_atags,
    output wire [      `WBL_LINE_ATAG_W-1:0] inst_cand_atags,
    output wire [                       3:0] inst_cand_sectors,

    // line buffer read ports
    input  wire [           ENT_W-1:0] ibuf_entry,
    output wire [  `WBL_LINE_BITS-1:0] ibuf_data,
    input  wire                        rbuf_valid,
    input  wire [           ENT_W-1:0] rbuf_entry,
    input  wire [                 3:0] rbuf_sectors,
    output wire                        rbuf_ready,
    output wire [  `WBL_LINE_BITS-1:0] rbuf_data,
    output wire [     `WBL_LINE_W-1:0] rbuf_line,
    output wire [`WBL_LINE_ATAG_W-1:0] rbuf_atags,
    output wire [                 3:0] rbuf_errors,
    output wire [   `WBL_STATUS_W-1:0] rbuf_status,
    output wire [                 1:0] rbuf_fault_sector,
    output wire [     `WBL_ATAG_W-1:0] rbuf_fault_atag,

    // fill arrival, for the target slots
    output wire                        arrive_valid,
    output wire [           ENT_W-1:0] arrive_entry,
    output wire [                 3:0] arrive_sectors,
    output wire [                 3:0] arrive_errors,
    output wire [                 3:0] arrive_tagged,
    output wire [`WBL_LINE_ATAG_W-1:0] arrive_atags,
    output wire                        arrive_idle,
    output wire [   `WBL_STATUS_W-1:0] arrive_status
);

  localparam LINE_W = `WBL_LINE_W;
  localparam ATAG_W = `WBL_LINE_ATAG_W;
  localparam SECTOR_BITS = 256;
  localparam [5:0] RESERVE = 6'd5;
  localparam INST_N = 2;
  localparam READERS = 1 + INST_N;
  localparam [1:0] SLOT_IDLE = 2'd0;
  localparam [1:0] SLOT_LOAD = 2'd1;
  localparam [1:0] SLOT_READY = 2'd2;
  localparam [1:0] SLOT_START = 2'd3;

  reg [ENT_N-1:0] valid_reg;
  reg [ENT_N-1:0] stale_reg;
  reg [ENT_N-1:0] bypass_reg;
  reg [ENT_N-1:0] installed_reg;
  reg [ENT_N-1:0] busy_reg;
  reg [ENT_N-1:0] error_reg;
  reg [LINE_W-1:0] line_reg[0:ENT_N-1];
  reg [3:0] requested_reg[0:ENT_N-1];
  reg [3:0] arrived_reg[0:ENT_N-1];
  reg [3:0] copied_reg[0:ENT_N-1];
  reg [3:0] claimed_reg[0:ENT_N-1];
  reg [3:0] errors_reg[0:ENT_N-1];
  reg [2:0] pending_reg[0:ENT_N-1];
  reg [6:0] targets_reg[0:ENT_N-1];
  reg [`WBL_STATUS_W-1:0] status_reg[0:ENT_N-1];
  reg [1:0] fault_sector_reg[0:ENT_N-1];
  reg [`WBL_ATAG_W-1:0] fault_atag_reg[0:ENT_N-1];
  reg [ATAG_W-1:0] atags_reg[0:ENT_N-1];
  reg [ENT_N-1:0] present_reg;
  reg [1:0] present_way_reg[0:ENT_N-1];
  reg [ATAG_W-1:0] present_atags_reg[0:ENT_N-1];

  // fill flit fields
  wire fill_entry_flit = fill_valid && (fill_flit[`WBL_RS_RID_MSB-:2] == 2'b00);
  wire [ENT_W-1:0] fill_entry = fill_flit[`WBL_RS_RID_LSB+:ENT_W];
  wire [`WBL_STATUS_W-1:0] fill_status = fill_flit[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB];
  wire fill_half = fill_flit[`WBL_RS_HALF];
  wire fill_last = fill_flit[`WBL_RS_LAST];
  wire [3:0] fill_sectors = fill_flit[`WBL_RS_SECT_MSB:`WBL_RS_SECT_LSB];
  wire [ATAG_W-1:0] fill_atags = fill_flit[`WBL_RS_ATAGS_MSB:`WBL_RS_ATAGS_LSB];
  wire [1:0] fill_fault_sector = fill_flit[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB];
  wire [`WBL_ATAG_W-1:0] fill_fault_atag = fill_flit[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB];
  wire [`WBL_HALF_BITS-1:0] fill_data = fill_flit[`WBL_RS_DATA_MSB:`WBL_RS_DATA_LSB];
  wire fill_bad = (fill_status != `WBL_ST_OKAY);

  reg [6:0] targets_added[0:ENT_N-1];

  always @(*) begin : b_targets_added
    integer i;

    for (i = 0; i < ENT_N; i = i + 1) begin
      targets_added[i] = targets_reg[i] + {6'd0, tgt_add && (tgt_add_entry == i[ENT_W-1:0])};
    end
  end

  // entry control
  always @(posedge clk) begin : b_valid
    integer i;

    if (!rst_n) begin
      valid_reg     <= {ENT_N{1'b0}};
      stale_reg     <= {ENT_N{1'b0}};
      bypass_reg    <= {ENT_N{1'b0}};
      installed_reg <= {ENT_N{1'b0}};
      busy_reg      <= {ENT_N{1'b0}};
      error_reg     <= {ENT_N{1'b0}};
      for (i = 0; i < ENT_N; i = i + 1) begin
        requested_reg[i] <= 4'd0;
        arrived_reg[i]   <= 4'd0;
        copied_reg[i]    <= 4'd0;
        claimed_reg[i]   <= 4'd0;
        errors_reg[i]    <= 4'd0;
        pending_reg[i]   <= 3'd0;
        targets_reg[i]   <= 7'd0;
        status_reg[i]    <= `WBL_ST_OKAY;
      end
    end else begin
      for (i = 0; i < ENT_N; i = i + 1) begin
        // release
        if (valid_reg[i] && (targets_reg[i] == 7'd0) && (pending_reg[i] == 3'd0) &&
            !busy_reg[i] && (installed_reg[i] || stale_reg[i] || error_reg[i])) begin
          valid_reg[i] <= 1'b0;
        end

        // allocation
        if (alloc_valid && (alloc_entry == i[ENT_W-1:0])) begin
          valid_reg[i]     <= 1'b1;
          stale_reg[i]     <= alloc_bypass;
          bypass_reg[i]    <= alloc_bypass;
          installed_reg[i] <= 1'b0;
          error_reg[i]     <= 1'b0;
          requested_reg[i] <= alloc_sectors;
          arrived_reg[i]   <= 4'd0;
          copied_reg[i]    <= 4'd0;
          claimed_reg[i]   <= claim_sectors;
          errors_reg[i]    <= 4'd0;
          status_reg[i]    <= `WBL_ST_OKAY;
        end

        // staleness
        if (flash || stale_mask[i]) begin
          stale_reg[i] <= 1'b1;
        end

        // merge
        if (merge_valid && (merge_entry == i[ENT_W-1:0])) begin
          requested_reg[i] <= requested_reg[i] | merge_sectors;
          claimed_reg[i]   <= claimed_reg[i] | claim_sectors;
        end

        // requests in flight
        if (alloc_valid && (alloc_entry == i[ENT_W-1:0])) begin
          pending_reg[i] <= 3'd1;
        end else begin
          pending_reg[i] <= pending_reg[i] +
              {2'b0, merge_valid && (merge_entry == i[ENT_W-1:0]) && (|merge_sectors)} -
              {2'b0, fill_entry_flit && (fill_entry == i[ENT_W-1:0]) && fill_last};
        end

        // merged loads, with the late answer choosing between two sums
        if (tgt_done && (tgt_done_entry == i[ENT_W-1:0])) begin
          targets_reg[i] <= targets_added[i] - 7'd1;
        end else begin
          targets_reg[i] <= targets_added[i];
        end

        // install
        if (inst_start && (inst_start_entry == i[ENT_W-1:0])) begin
          busy_reg[i] <= 1'b1;
        end
        if (inst_done && (inst_done_entry == i[ENT_W-1:0])) begin
          busy_reg[i] <= 1'b0;
          if (inst_done_ok) begin
            installed_reg[i] <= 1'b1;
          end
        end

        // partial hit copy
        if (copy_valid && (copy_entry == i[ENT_W-1:0])) begin
          copied_reg[i] <= copied_reg[i] | copy_sectors;
        end

        // fill arrival, where an error flit without sectors stands for every sector still due
        if (fill_entry_flit && (fill_entry == i[ENT_W-1:0])) begin
          if (fill_bad) begin
            if (!bypass_reg[i]) begin
              error_reg[i] <= 1'b1;
            end
            if (status_reg[i] == `WBL_ST_OKAY) begin
              status_reg[i] <= fill_status;
            end
            if (fill_sectors == 4'd0) begin
              errors_reg[i]  <= errors_reg[i] | (requested_reg[i] & ~arrived_reg[i]);
              arrived_reg[i] <= arrived_reg[i] | requested_reg[i];
            end else begin
              errors_reg[i]  <= errors_reg[i] | fill_sectors;
              arrived_reg[i] <= arrived_reg[i] | fill_sectors;
            end
          end else begin
            arrived_reg[i] <= arrived_reg[i] | fill_sectors;
          end
        end
      end
    end
  end

  // entry payload
  always @(posedge clk) begin : b_line
    integer i, s;

    for (i = 0; i < ENT_N; i = i + 1) begin
      if (alloc_valid && (alloc_entry == i[ENT_W-1:0])) begin
        line_reg[i] <= alloc_line;
      end
      if (fill_entry_flit && (fill_entry == i[ENT_W-1:0]) && fill_bad &&
          (status_reg[i] == `WBL_ST_OKAY)) begin
        fault_sector_reg[i] <= fill_fault_sector;
        fault_atag_reg[i]   <= fill_fault_atag;
      end
      for (s = 0; s < 4; s = s + 1) begin
        if (fill_entry_flit && (fill_entry == i[ENT_W-1:0]) && fill_sectors[s] && (fill_half == s[1])) begin
          atags_reg[i][s*4+:4] <= fill_atags[s*4+:4];
        end else if (copy_valid && (copy_entry == i[ENT_W-1:0]) && copy_sectors[s]) begin
          atags_reg[i][s*4+:4] <= copy_atags[s*4+:4];
        end
      end
    end
  end

  // where the line sits in the array
  // The way and tags are taken from the lookup that allocated the entry. Only installs rewrite tag
  // words, so the record holds until an install writes the same set and way.
  always @(posedge clk) begin : b_present
    integer i;

    if (!rst_n) begin
      present_reg <= {ENT_N{1'b0}};
    end else begin
      for (i = 0; i < ENT_N; i = i + 1) begin
        if (alloc_valid && (alloc_entry == i[ENT_W-1:0])) begin
          present_reg[i] <= alloc_present;
        end else if (tag_wr_valid && (line_reg[i][6:0] == tag_wr_set) &&
                     (present_way_reg[i] == tag_wr_way)) begin
          present_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : b_present_way
    integer i;

    for (i = 0; i < ENT_N; i = i + 1) begin
      if (alloc_valid && (alloc_entry == i[ENT_W-1:0])) begin
        present_way_reg[i]   <= alloc_way;
        present_atags_reg[i] <= alloc_atags;
      end
    end
  end

  // fill arrival as the target slots see it
  wire [3:0] fill_due = requested_reg[fill_entry] & ~arrived_reg[fill_entry];
  wire fill_merge = merge_valid && (merge_entry == fill_entry) && (|merge_sectors);
  wire [`WBL_STATUS_W-1:0] fill_old_status = status_reg[fill_entry];

  assign arrive_valid = fill_entry_flit;
  assign arrive_entry = fill_entry;
  assign arrive_sectors = (fill_bad && (fill_sectors == 4'd0)) ? fill_due : fill_sectors;
  assign arrive_errors = fill_bad ? arrive_sectors : 4'd0;
  assign arrive_tagged = fill_sectors & (fill_half ? 4'b1100 : 4'b0011);
  assign arrive_atags = fill_atags;
  assign arrive_idle = fill_last && (pending_reg[fill_entry] == 3'd1) && !fill_merge;
  assign arrive_status = (fill_bad && (fill_old_status == `WBL_ST_OKAY)) ? fill_status :
      fill_old_status;

  // state vectors
  wire [ENT_N-1:0] installable;
  wire [ENT_N-1:0] install_stale;

  genvar e;
  generate
    for (e = 0; e < ENT_N; e = e + 1) begin : g_state
      assign ent_line[e*LINE_W+:LINE_W] = line_reg[e];
      assign ent_idle[e] = (pending_reg[e] == 3'd0);
      assign ent_open[e] = valid_reg[e] && !stale_reg[e] && !installed_reg[e] && !error_reg[e];
      assign installable[e] = valid_reg[e] && !stale_reg[e] && !bypass_reg[e] &&
          !installed_reg[e] && !error_reg[e] && ent_idle[e];
      // hit sectors count as covered from the commit stage on, before their copy lands, so a
      // write right behind the load still makes the entry stale
      assign ent_covered[e*4+:4] = requested_reg[e] | claimed_reg[e];
      assign ent_arrived[e*4+:4] = arrived_reg[e];
      assign ent_avail[e*4+:4] = arrived_reg[e] | copied_reg[e];
      assign ent_errors[e*4+:4] = errors_reg[e];
      assign ent_status[e*`WBL_STATUS_W+:`WBL_STATUS_W] = status_reg[e];
      assign ent_atags[e*ATAG_W+:ATAG_W] = atags_reg[e];
    end
  endgenerate

  // an install whose line was refilled after it was read must not write the old copy
  assign ent_installable = installable & ~install_stale;
  assign ent_valid = valid_reg;
  assign ent_stale = stale_reg;
  assign any_valid = |valid_reg;

  // free entry
  reg [5:0] free_count;
  reg [ENT_N-1:0] free_first;

  // lowest set bit, with a log-depth prefix or
  function automatic [ENT_N-1:0] below_of;
    input [ENT_N-1:0] bits;
    integer d;
    begin
      below_of = bits << 1;
      for (d = 1; d < ENT_N; d = d * 2) begin
        below_of = below_of | (below_of << d);
      end
    end
  endfunction

  function automatic [ENT_N-1:0] lowest_one;
    input [ENT_N-1:0] bits;
    begin
      lowest_one = bits & ~below_of(bits);
    end
  endfunction

  function automatic [ENT_W-1:0] index_of;
    input [ENT_N-1:0] one_hot;
    integer i;
    begin
      index_of = {ENT_W{1'b0}};
      for (i = 0; i < ENT_N; i = i + 1) begin
        index_of = index_of | ({ENT_W{one_hot[i]}} & i[ENT_W-1:0]);
      end
    end
  endfunction

  always @(*) begin : b_free_entry
    integer i;

    free_first = lowest_one(~valid_reg);
    free_entry = index_of(free_first);
    free_count = 6'd0;
    for (i = 0; i < ENT_N; i = i + 1) begin
      free_count = free_count + {5'd0, !valid_reg[i]};
    end
  end

  // room for every request the pipeline may still commit
  always @(posedge clk) begin
    if (!rst_n) begin
      free_ok <= 1'b1;
    end else begin
      free_ok <= (free_count >= RESERVE);
    end
  end

  // line buffer readers: the response register first, then the install slots
  wire [         READERS*ENT_W-1:0] read_entry;
  wire [             READERS*4-1:0] read_want;
  wire [             READERS*4-1:0] read_grant;
  wire [                       3:0] inflight;
  wire [        `WBL_LINE_BITS-1:0] landed;
  wire [                       3:0] unused_resp_grant;
  wire [READERS*`WBL_LINE_BITS-1:0] held;

  // line buffer, two banks per sector
  wbl_l1_lbuf #(
      .ENT_N  (ENT_N),
      .ENT_W  (ENT_W),
      .READERS(READERS)
  ) u_lbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_valid    (fill_entry_flit),
      .fill_entry    (fill_entry),
      .fill_sectors  (fill_sectors),
      .fill_half     (fill_half),
      .fill_data     (fill_data),
      .copy_valid    (copy_valid),
      .copy_entry    (copy_entry),
      .copy_sectors  (copy_sectors),
      .copy_data     (copy_data),
      .read_entry    (read_entry),
      .read_want     (read_want),
      .read_grant    (read_grant),
      .first_inflight(inflight),
      .first_landed  (landed),
      .read_held     (held)
  );

  // response register, kept for its entry until the next offer of another entry
  reg              resp_valid_reg;
  reg  [ENT_W-1:0] resp_entry_reg;
  reg  [      3:0] resp_loaded_reg;
  wire             resp_same = resp_valid_reg && (resp_entry_reg == rbuf_entry);
  wire [      3:0] resp_have = resp_same ? (resp_loaded_reg | inflight[3:0]) : 4'd0;
  wire [      3:0] resp_want = rbuf_valid ? (rbuf_sectors & ~resp_have) : 4'd0;

  assign read_entry[ENT_W-1:0] = rbuf_entry;
  assign read_want[3:0] = resp_want;
  assign rbuf_ready = rbuf_valid && (resp_want == 4'd0);
  assign unused_resp_grant = read_grant[3:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg  <= 1'b0;
      resp_entry_reg  <= {ENT_W{1'b0}};
      resp_loaded_reg <= 4'd0;
    end else if (rbuf_valid && !resp_same) begin
      resp_valid_reg  <= 1'b1;
      resp_entry_reg  <= rbuf_entry;
      resp_loaded_reg <= 4'd0;
    end else if (alloc_valid && (alloc_entry == resp_entry_reg)) begin
      resp_valid_reg <= 1'b0;
    end else begin
      resp_loaded_reg <= resp_loaded_reg | inflight[3:0];
    end
  end

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_rbuf
      assign rbuf_data[k*SECTOR_BITS+:SECTOR_BITS] = (resp_same && inflight[k]) ?
          landed[k*SECTOR_BITS+:SECTOR_BITS] : held[k*SECTOR_BITS+:SECTOR_BITS];
    end
  endgenerate

  // install slots
  // An installable entry is read into a slot before it is offered to the pipeline, which
  // takes the line in its third stage. The slot is held until that stage is done.
  reg  [       1:0] slot_state_reg                                      [0:INST_N-1];
  reg  [ ENT_W-1:0] slot_entry_reg                                      [0:INST_N-1];
  reg  [       3:0] slot_need_reg                                       [0:INST_N-1];
  reg  [       3:0] slot_issued_reg                                     [0:INST_N-1];
  reg  [INST_N-1:0] slot_stale_reg;
  reg  [ ENT_N-1:0] slot_held;
  reg  [ ENT_N-1:0] slot_stale;
  reg  [INST_N-1:0] slot_choose;
  reg  [ ENT_W-1:0] cand_entry;
  reg               cand_valid;
  reg  [INST_N-1:0] ibuf_slot;
  wire [ ENT_N-1:0] choose_ready = installable & ~busy_reg & ~slot_held;
  wire [ ENT_W-1:0] choose_entry = index_of(lowest_one(choose_ready));

  always @(*) begin : b_slots
    integer j;
    reg chosen;
    reg offered;

    slot_held = {ENT_N{1'b0}};
    slot_stale = {ENT_N{1'b0}};
    slot_choose = {INST_N{1'b0}};
    cand_entry = {ENT_W{1'b0}};
    cand_valid = 1'b0;
    ibuf_slot = {INST_N{1'b0}};
    chosen = 1'b0;
    offered = 1'b0;
    for (j = 0; j < INST_N; j = j + 1) begin
      if (slot_state_reg[j] != SLOT_IDLE) begin
        slot_held[slot_entry_reg[j]] = 1'b1;
      end
      if ((slot_state_reg[j] == SLOT_START) && slot_stale_reg[j]) begin
        slot_stale[slot_entry_reg[j]] = 1'b1;
      end
      if ((slot_state_reg[j] == SLOT_IDLE) && !chosen && (|choose_ready)) begin
        slot_choose[j] = 1'b1;
        chosen = 1'b1;
      end
      if ((slot_state_reg[j] == SLOT_READY) && installable[slot_entry_reg[j]] && !offered) begin
        cand_entry = slot_entry_reg[j];
        cand_valid = 1'b1;
        offered = 1'b1;
      end
      if ((slot_state_reg[j] == SLOT_START) && (slot_entry_reg[j] == ibuf_entry)) begin
        ibuf_slot = {INST_N{1'b0}};
        ibuf_slot[j] = 1'b1;
      end
    end
  end

  assign install_stale = slot_stale;
  assign inst_cand = cand_valid;
  assign inst_cand_entry = cand_entry;

  generate
    for (k = 0; k < INST_N; k = k + 1) begin : g_slot
      wire [3:0] want = (slot_state_reg[k] == SLOT_LOAD) ? (slot_need_reg[k] & ~slot_issued_reg[k]) :
          4'd0;
      wire [3:0] granted = slot_issued_reg[k] | read_grant[(k+1)*4+:4];
      wire gone = !installable[slot_entry_reg[k]];

      assign read_entry[(k+1)*ENT_W+:ENT_W] = slot_entry_reg[k];
      assign read_want[(k+1)*4+:4] = want;

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_state_reg[k]  <= SLOT_IDLE;
          slot_entry_reg[k]  <= {ENT_W{1'b0}};
          slot_need_reg[k]   <= 4'd0;
          slot_issued_reg[k] <= 4'd0;
          slot_stale_reg[k]  <= 1'b0;
        end else begin
          case (slot_state_reg[k])
            SLOT_IDLE: begin
              if (slot_choose[k]) begin
                slot_state_reg[k]  <= SLOT_LOAD;
                slot_entry_reg[k]  <= choose_entry;
                slot_need_reg[k]   <= arrived_reg[choose_entry];
                slot_issued_reg[k] <= 4'd0;
                slot_stale_reg[k]  <= 1'b0;
              end
            end
            SLOT_LOAD: begin
              slot_issued_reg[k] <= granted;
              if (gone) begin
                slot_state_reg[k] <= SLOT_IDLE;
              end else if ((slot_need_reg[k] & ~granted) == 4'd0) begin
                slot_state_reg[k] <= SLOT_READY;
              end
            end
            SLOT_READY: begin
              if (inst_start && (inst_start_entry == slot_entry_reg[k])) begin
                slot_state_reg[k] <= SLOT_START;
              end else if (gone) begin
                slot_state_reg[k] <= SLOT_IDLE;
              end
            end
            default: begin
              if (fill_entry_flit && (fill_entry == slot_entry_reg[k])) begin
                slot_stale_reg[k] <= 1'b1;
              end
              if (inst_done && (inst_done_entry == slot_entry_reg[k])) begin
                slot_state_reg[k] <= SLOT_IDLE;
              end
            end
          endcase
        end
      end
    end
  endgenerate

  // read ports
  reg [`WBL_LINE_BITS-1:0] ibuf_line_data;

  always @(*) begin : b_ibuf
    integer j;

    ibuf_line_data = held[`WBL_LINE_BITS+:`WBL_LINE_BITS];
    for (j = 1; j < INST_N; j = j + 1) begin
      if (ibuf_slot[j]) begin
        ibuf_line_data = held[(j+1)*`WBL_LINE_BITS+:`WBL_LINE_BITS];
      end
    end
  end

  assign ibuf_data = ibuf_line_data;
  assign inst_cand_line = line_reg[inst_cand_entry];
  assign inst_cand_present = present_reg[inst_cand_entry];
  assign inst_cand_way = present_way_reg[inst_cand_entry];
  assign inst_cand_keep_atags = present_atags_reg[inst_cand_entry];
  assign inst_cand_atags = atags_reg[inst_cand_entry];
  assign inst_cand_sectors = arrived_reg[inst_cand_entry];
  assign rbuf_line = line_reg[rbuf_entry];
  assign rbuf_atags = atags_reg[rbuf_entry];
  assign rbuf_errors = errors_reg[rbuf_entry];
  assign rbuf_status = status_reg[rbuf_entry];
  assign rbuf_fault_sector = fault_sector_reg[rbuf_entry];
  assign rbuf_fault_atag = fault_atag_reg[rbuf_entry];

endmodule
