`include "wbl_defs.vh"

module wbl_l1_marks #(
    parameter [0:0] TAG = 1'b0
) (
    input wire clk,
    input wire rst_n,

    input  wire                    start,
    output wire                    want,
    input  wire                    go,
    output wire [`WBL_SLICE_W-1:0] slice,

    // acknowledgments, matched on rid {2'b10, 1'b0, TAG, slice}
    input wire                       flit_valid,
    // an acknowledgment carries only its rid and status
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`WBL_RSP_FLIT_W-1:0] flit,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                     done,
    output reg  [`WBL_STATUS_W-1:0] status
);

  localparam SLICES = `WBL_NUM_SLICE;
  localparam [`WBL_SLICE_W-1:0] LAST = {`WBL_SLICE_W{1'b1}};

  reg                      sending_reg;
  reg [  `WBL_SLICE_W-1:0] sent_reg;
  reg [`WBL_NUM_SLICE-1:0] wait_reg;

  wire [`WBL_RID_W-1:0] rid = flit[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB];
  wire [`WBL_STATUS_W-1:0] ack_status = flit[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB];
  wire ack = flit_valid && (rid[`WBL_RID_W-1-:4] == {3'b100, TAG});
  wire [`WBL_SLICE_W-1:0] ack_slice = rid[`WBL_SLICE_W-1:0];

  // one marker per slice, slices 0 to 7 in turn
  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg <= 1'b0;
      sent_reg    <= {`WBL_SLICE_W{1'b0}};
    end else if (start) begin
      sending_reg <= 1'b1;
      sent_reg    <= {`WBL_SLICE_W{1'b0}};
    end else if (go) begin
      sent_reg <= sent_reg + 1'b1;
      if (sent_reg == LAST) begin
        sending_reg <= 1'b0;
      end
    end
  end

  // one acknowledgment place per slice
  always @(posedge clk) begin : b_wait
    integer s;

    if (!rst_n) begin
      wait_reg <= {SLICES{1'b0}};
    end else begin
      for (s = 0; s < SLICES; s = s + 1) begin
        if (go && (sent_reg == s[`WBL_SLICE_W-1:0])) begin
          wait_reg[s] <= 1'b1;
        end else if (ack && (ack_slice == s[`WBL_SLICE_W-1:0])) begin
          wait_reg[s] <= 1'b0;
        end
      end
    end
  end

  // the highest status among the answers of one round
  always @(posedge clk) begin
    if (!rst_n || start) begin
      status <= `WBL_ST_OKAY;
    end else if (ack && (ack_status > status)) begin
      status <= ack_status;
    end
  end

  assign want  = sending_reg;
  assign slice = sent_reg;
  assign done  = !sending_reg && (wait_reg == {SLICES{1'b0}});

endmodule
