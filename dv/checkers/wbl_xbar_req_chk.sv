`include "wbl_defs.vh"

module wbl_xbar_req_chk (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire [                   `WBL_NUM_SM-1:0] s_flit_valid,
    input wire [                   `WBL_NUM_SM-1:0] s_flit_ready,
    input wire [   `WBL_NUM_SM*`WBL_REQ_FLIT_W-1:0] s_flit,
    input wire [                `WBL_NUM_SLICE-1:0] m_flit_valid,
    input wire [`WBL_NUM_SLICE*`WBL_REQ_FLIT_W-1:0] m_flit,
    input wire [                 2*`WBL_NUM_SM-1:0] occupancy
);

  localparam int SM = `WBL_NUM_SM;
  localparam int SLICES = `WBL_NUM_SLICE;
  localparam int W = `WBL_REQ_FLIT_W;

  function automatic int slice_of(input logic [`WBL_LINE_W-1:0] line);
    return int'(line[2:0] ^ line[5:3] ^ line[8:6] ^ line[11:9] ^ line[14:12]);
  endfunction

  int unsigned accepted;
  int unsigned delivered;
  int unsigned buffered;

  always_comb begin
    buffered = 0;
    for (int i = 0; i < 2 * SM; i++) buffered += occupancy[i];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= 0;
      delivered <= 0;
    end else begin
      accepted  <= accepted + $countones(s_flit_valid & s_flit_ready);
      delivered <= delivered + $countones(m_flit_valid);
    end
  end

  // every accepted flit is buffered, in an output register or delivered, exactly once
  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) accepted == delivered + buffered + $countones(
      m_flit_valid
  ))
  else $error("xbar_req: %0d accepted, %0d delivered, %0d buffered", accepted, delivered, buffered);

  // Every delivered flit is the oldest one accepted at some input for that slice and not yet
  // delivered, so no flit is duplicated, altered or reordered. With a_conserved none is lost.
  logic [W-1:0] sent[SM][SLICES][$];
  logic [SLICES-1:0] matched;

  always_comb begin
    for (int o = 0; o < SLICES; o++) begin
      matched[o] = 1'b0;
      for (int i = 0; i < SM; i++) begin
        if ((sent[i][o].size() != 0) && (sent[i][o][0] == m_flit[o*W+:W])) matched[o] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SM; i++) begin
        for (int o = 0; o < SLICES; o++) sent[i][o].delete();
      end
    end else begin
      for (int o = 0; o < SLICES; o++) begin
        if (m_flit_valid[o]) begin
          for (int i = 0; i < SM; i++) begin
            if ((sent[i][o].size() != 0) && (sent[i][o][0] == m_flit[o*W+:W])) begin
              void'(sent[i][o].pop_front());
              break;
            end
          end
        end
      end
      for (int i = 0; i < SM; i++) begin
        if (s_flit_valid[i] && s_flit_ready[i]) begin
          sent[i][slice_of(s_flit[i*W+`WBL_RQ_LINE_LSB+:`WBL_LINE_W])].push_back(s_flit[i*W+:W]);
        end
      end
    end
  end

  for (genvar o = 0; o < SLICES; o++) begin : g_match
    a_delivered_once :
    assert property (@(posedge clk) disable iff (!rst_n) m_flit_valid[o] |-> matched[o])
    else $error("xbar_req: flit at output %0d was not accepted or was already delivered", o);
  end

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> (s_flit_ready == '0))
  else $error("xbar_req: input ready in the first cycle after reset");

  for (genvar i = 0; i < SM; i++) begin : g_in
    wbl_handshake_chk #(
        .WIDTH(W)
    ) u_handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(s_flit_valid[i]),
        .ready(s_flit_ready[i]),
        .data (s_flit[i*W+:W])
    );
  end

  for (genvar o = 0; o < SLICES; o++) begin : g_out
    wire [W-1:0] flit = m_flit[o*W+:W];
    wire [`WBL_LINE_W-1:0] line = flit[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB];
    wire first_of_two = flit[`WBL_RQ_TWO] && !flit[`WBL_RQ_HALF];

    a_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_flit_valid[o] |-> ((line[2:0] ^ line[5:3] ^ line[8:6] ^ line[11:9] ^ line[14:12]) == o))
    else $error("xbar_req: flit at output %0d belongs to another slice", o);

    logic pair_open;
    logic [`WBL_SM_W-1:0] pair_src;
    logic [`WBL_LINE_W-1:0] pair_line;

    always @(posedge clk) begin
      pair_open <= rst_n && m_flit_valid[o] && first_of_two;
      pair_src  <= flit[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB];
      pair_line <= line;
    end

    // the two flits of a store leave back to back
    a_store_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        pair_open |-> m_flit_valid[o] && flit[`WBL_RQ_TWO] && flit[`WBL_RQ_HALF] &&
        (flit[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB] == pair_src) && (line == pair_line))
    else $error("xbar_req: second flit of a store did not follow at output %0d", o);
  end

  cp_blocked_beside_receiver :
  cover property (@(posedge clk) disable iff (!rst_n)
      ((s_flit_valid & ~s_flit_ready) != '0) && (m_flit_valid != '0));

endmodule

bind wbl_xbar_req wbl_xbar_req_chk u_wbl_xbar_req_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_flit_valid(s_flit_valid),
    .s_flit_ready(s_flit_ready),
    .s_flit(s_flit),
    .m_flit_valid(m_flit_valid),
    .m_flit(m_flit),
    .occupancy({
      g_input[15].u_input.valid_reg,
      g_input[14].u_input.valid_reg,
      g_input[13].u_input.valid_reg,
      g_input[12].u_input.valid_reg,
      g_input[11].u_input.valid_reg,
      g_input[10].u_input.valid_reg,
      g_input[9].u_input.valid_reg,
      g_input[8].u_input.valid_reg,
      g_input[7].u_input.valid_reg,
      g_input[6].u_input.valid_reg,
      g_input[5].u_input.valid_reg,
      g_input[4].u_input.valid_reg,
      g_input[3].u_input.valid_reg,
      g_input[2].u_input.valid_reg,
      g_input[1].u_input.valid_reg,
      g_input[0].u_input.valid_reg
    })
);
