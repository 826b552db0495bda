`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_query (
    input wire clk,
    input wire rst_n,

    // entry queried next, and its state now
    input wire [       `L2M_ID_W-1:0] next_id,
    input wire                        next_new,
    input wire                        base_valid,
    input wire [   `WBL_TENANT_W-1:0] base_tenant,
    input wire                        base_tag_only,
    input wire                        base_stale,
    input wire                        base_sys,
    input wire                        base_tag_own,
    input wire                        base_tag_foreign,
    input wire                        base_tag_err,
    input wire                        base_tag_wait,
    input wire                        base_data_err,
    input wire                        base_installed,
    input wire                        base_done,
    input wire                        base_has_amo,
    input wire                        base_alloc,
    input wire [                 3:0] base_way,
    input wire [                 3:0] base_fetched,
    input wire [`WBL_LINE_ATAG_W-1:0] base_atags,
    input wire [                28:0] base_entry,
    input wire [                 2:0] base_count,

    // changes of the cycle
    input wire [    `WBL_TENANT_W-1:0] a_tenant,
    input wire                         c_alloc_way_valid,
    input wire [                  3:0] c_alloc_way,
    input wire                         c_alloc_tag_only,
    input wire [                  1:0] c_alloc_tstate,
    input wire [                  3:0] c_alloc_fetched,
    input wire [                 28:0] c_alloc_entry,
    input wire                         c_alloc_tgt_valid,
    input wire                         c_alloc_tgt_amo,
    input wire                         c_park_valid,
    input wire [        `L2M_ID_W-1:0] c_park_id,
    input wire                         c_park_tgt_amo,
    input wire                         c_rearm_valid,
    input wire [        `L2M_ID_W-1:0] c_rearm_id,
    input wire [                  1:0] c_rearm_tstate,
    input wire                         c_inst_valid,
    input wire [        `L2M_ID_W-1:0] c_inst_id,
    input wire                         c_inst_ok,
    input wire [ `WBL_LINE_ATAG_W-1:0] c_inst_atags,
    input wire                         c_pop_valid,
    input wire [        `L2M_ID_W-1:0] c_pop_id,
    input wire                         c_entry_valid,
    input wire [        `L2M_ID_W-1:0] c_entry_id,
    input wire [                 28:0] c_entry,
    input wire                         free_now,
    input wire [        `L2M_ID_W-1:0] freed_id,
    input wire                         s_flip_valid,
    input wire [    `WBL_TENANT_W-1:0] s_flip_tenant,
    input wire                         s_tcf_valid,
    input wire [        `L2M_ID_W-1:0] s_tcf_id,
    input wire                         s_tcf_error,
    input wire                         s_tcl_any,
    input wire                         fill_last,
    input wire [        `L2M_ID_W-1:0] s_fill_id,
    input wire                         fill_err,

    // registered state of the entry queried now
    output reg                         q_valid,
    output reg  [   `WBL_TENANT_W-1:0] q_tenant,
    output reg                         q_tag_only,
    output reg                         q_stale,
    output reg                         q_done,
    output wire                        q_error,
    output wire                        q_park_ok,
    output reg                         q_installed,
    output reg                         q_has_amo,
    output reg  [                 2:0] q_count,
    output reg                         q_alloc,
    output reg  [                 3:0] q_way,
    output reg  [                 3:0] q_fetched,
    output wire                        q_waiting_tags,
    output reg  [`WBL_LINE_ATAG_W-1:0] q_atags,
    output reg  [                28:0] q_entry
);

  // The updates of the entry block are applied in the same order, each condition on the state
  // before the clock edge, so the register holds what the entry will hold.
  reg                        valid;
  reg [   `WBL_TENANT_W-1:0] tenant;
  reg                        tag_only;
  reg                        stale;
  reg                        tag_own;
  reg                        tag_foreign;
  reg                        tag_err;
  reg                        tag_wait;
  reg                        data_err;
  reg                        installed;
  reg                        done;
  reg                        has_amo;
  reg                        alloc;
  reg [                 3:0] way;
  reg [                 3:0] fetched;
  reg [`WBL_LINE_ATAG_W-1:0] atags;
  reg [                28:0] entry;
  reg [                 2:0] count;
  always @(*) begin
    valid = base_valid;
    tenant = base_tenant;
    tag_only = base_tag_only;
    stale = base_stale;
    tag_own = base_tag_own;
    tag_foreign = base_tag_foreign;
    tag_err = base_tag_err;
    tag_wait = base_tag_wait;
    data_err = base_data_err;
    installed = base_installed;
    done = base_done;
    has_amo = base_has_amo;
    alloc = base_alloc;
    way = base_way;
    fetched = base_fetched;
    atags = base_atags;
    entry = base_entry;
    count = base_count;

    // epoch flip
    if (s_flip_valid && base_valid && base_sys && !base_tag_only && (base_tenant == s_flip_tenant)) begin
      stale = 1'b1;
    end

    // tag lines
    if ((s_tcf_valid || s_tcl_any) && base_valid && base_tag_foreign) begin
      tag_foreign = 1'b0;
      if (base_tag_only) begin
        done = 1'b1;
      end
    end
    if (s_tcf_valid && (s_tcf_id == next_id) && base_valid && base_tag_own) begin
      tag_own = 1'b0;
      tag_err = s_tcf_error;
      if (base_tag_only) begin
        done = 1'b1;
      end
    end

    // fills
    if (fill_last && (s_fill_id == next_id)) begin
      data_err = fill_err;
    end

    // install
    if (c_inst_valid && c_inst_ok && (c_inst_id == next_id)) begin
      installed = 1'b1;
      atags = c_inst_atags;
    end
    if (c_entry_valid && (c_entry_id == next_id)) begin
      entry = c_entry;
    end

    // answer and park
    if (c_pop_valid && (c_pop_id == next_id)) begin
      count = base_count - 3'd1;
    end
    if (c_park_valid && (c_park_id == next_id)) begin
      if (c_park_tgt_amo) begin
        has_amo = 1'b1;
      end
      count = base_count + 3'd1;
    end

    // tag wait rearmed
    if (c_rearm_valid && (c_rearm_id == next_id)) begin
      done = base_tag_only && (c_rearm_tstate == `L2TS_OK);
      tag_own = (c_rearm_tstate == `L2TS_OWN);
      tag_foreign = (c_rearm_tstate == `L2TS_FOREIGN);
      tag_err = 1'b0;
      tag_wait = (c_rearm_tstate == `L2TS_WAIT);
    end

    // free, then allocate
    if (free_now && (freed_id == next_id)) begin
      valid = 1'b0;
    end
    if (next_new) begin
      valid = 1'b1;
      tenant = a_tenant;
      alloc = c_alloc_way_valid;
      way = c_alloc_way;
      tag_only = c_alloc_tag_only;
      stale = 1'b0;
      tag_own = (c_alloc_tstate == `L2TS_OWN);
      tag_foreign = (c_alloc_tstate == `L2TS_FOREIGN);
      tag_err = 1'b0;
      tag_wait = (c_alloc_tstate == `L2TS_WAIT);
      fetched = c_alloc_fetched;
      entry = c_alloc_entry;
      data_err = 1'b0;
      installed = 1'b0;
      done = c_alloc_tag_only && (c_alloc_tstate == `L2TS_OK);
      count = {2'b00, c_alloc_tgt_valid};
      has_amo = c_alloc_tgt_valid && c_alloc_tgt_amo;
    end
  end

  reg q_tag_err;
  reg q_data_err;
  reg q_tag_own;
  reg q_tag_foreign;
  reg q_tag_wait;
  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= valid;
    end
    q_tenant <= tenant;
    q_tag_only <= tag_only;
    q_stale <= stale;
    q_done <= done;
    q_tag_err <= tag_err;
    q_data_err <= data_err;
    q_installed <= installed;
    q_has_amo <= has_amo;
    q_count <= count;
    q_alloc <= alloc;
    q_way <= way;
    q_fetched <= fetched;
    q_tag_own <= tag_own;
    q_tag_foreign <= tag_foreign;
    q_tag_wait <= tag_wait;
    q_atags <= atags;
    q_entry <= entry;
  end

  assign q_error = q_tag_err || q_data_err;
  assign q_park_ok = q_valid && !q_tag_only && !q_stale && (q_count < 3'd4);
  assign q_waiting_tags = q_tag_own || q_tag_foreign || q_tag_wait;

endmodule
