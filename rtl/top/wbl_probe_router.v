`include "wbl_defs.vh"

module wbl_probe_router (
    input wire clk,
    input wire rst_n,
    input wire enable,

    // host port
    input  wire                       s_probe_req_valid,
    output wire                       s_probe_req_ready,
    input  wire [`WBL_PROBE_ID_W-1:0] s_probe_req_id,
    input  wire [    `WBL_LINE_W-1:0] s_probe_req_line,
    output wire                       m_probe_rsp_valid,
    input  wire                       m_probe_rsp_ready,
    output wire [`WBL_PROBE_ID_W-1:0] m_probe_rsp_id,
    output wire [  `WBL_STATUS_W-1:0] m_probe_rsp_status,

    // slices
    output wire [                     `WBL_NUM_SLICE-1:0] m_slice_valid,
    input  wire [                     `WBL_NUM_SLICE-1:0] s_slice_ready,
    output wire [   `WBL_NUM_SLICE*`WBL_PROBE_ID_W-1:0] m_slice_id,
    output wire [`WBL_NUM_SLICE*`WBL_LOCAL_LINE_W-1:0] m_slice_local,
    input  wire [                     `WBL_NUM_SLICE-1:0] s_done_valid,
    output wire [                     `WBL_NUM_SLICE-1:0] m_done_ready,
    input  wire [ `WBL_NUM_SLICE*`WBL_PROBE_ID_W-1:0] s_done_id,
    input  wire [   `WBL_NUM_SLICE*`WBL_STATUS_W-1:0] s_done_status
);

  `include "wbl_functions.vh"

  localparam NS = `WBL_NUM_SLICE;
  localparam IDW = `WBL_PROBE_ID_W;

  localparam LLW = `WBL_LOCAL_LINE_W;
  localparam DEPTH = 4;

  // port register
  reg                    req_valid_reg;
  reg [`WBL_SLICE_W-1:0] req_slice_reg;
  reg [         IDW-1:0] req_id_reg;
  reg [         LLW-1:0] req_local_reg;

  // four places per slice behind the slice's own four probe entries
  wire [NS-1:0] place_ready;
  wire req_move = req_valid_reg && place_ready[req_slice_reg];
  wire req_take = s_probe_req_valid && s_probe_req_ready;

  assign s_probe_req_ready = enable && (!req_valid_reg || req_move);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (req_take) begin
      req_valid_reg <= 1'b1;
    end else if (req_move) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (req_take) begin
      req_slice_reg <= wbl_slice_of(s_probe_req_line);
      req_id_reg    <= s_probe_req_id;
      req_local_reg <= wbl_local_of(s_probe_req_line);
    end
  end

  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_place
      wire [$clog2(DEPTH+1)-1:0] unused_count;

      wbl_fifo #(
          .DEPTH(DEPTH),
          .WIDTH(IDW + LLW)
      ) u_places (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(req_move && (req_slice_reg == s)),
          .s_ready(place_ready[s]),
          .s_data ({req_id_reg, req_local_reg}),
          .m_valid(m_slice_valid[s]),
          .m_ready(s_slice_ready[s]),
          .m_data ({m_slice_id[s*IDW+:IDW], m_slice_local[s*LLW+:LLW]}),
          .count  (unused_count)
      );
    end
  endgenerate

  // responses, round-robin over the slices into one output register
  reg            rsp_valid_reg;
  reg  [IDW-1:0] rsp_id_reg;
  reg  [    1:0] rsp_status_reg;
  wire [ NS-1:0] done_grant;
  wire           rsp_room = !rsp_valid_reg || m_probe_rsp_ready;
  wire           rsp_load = rsp_room && (|s_done_valid);

  wbl_rr_arb #(
      .N(NS)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (s_done_valid),
      .advance(rsp_load),
      .grant  (done_grant)
  );

  assign m_done_ready = rsp_room ? done_grant : {NS{1'b0}};

  reg [IDW-1:0] done_id;
  reg [    1:0] done_status;
  integer i;
  always @(*) begin
    done_id = {IDW{1'b0}};
    done_status = 2'd0;
    for (i = 0; i < NS; i = i + 1) begin
      if (done_grant[i]) begin
        done_id = s_done_id[i*IDW+:IDW];
        done_status = s_done_status[i*2+:2];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid_reg <= 1'b1;
    end else if (m_probe_rsp_ready) begin
      rsp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rsp_load) begin
      rsp_id_reg     <= done_id;
      rsp_status_reg <= done_status;
    end
  end

  assign m_probe_rsp_valid  = rsp_valid_reg;
  assign m_probe_rsp_id     = rsp_id_reg;
  assign m_probe_rsp_status = rsp_status_reg;

endmodule
