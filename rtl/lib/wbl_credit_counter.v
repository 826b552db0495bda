module wbl_credit_counter #(
    parameter WIDTH  = 4,
    parameter INIT   = 10,
    parameter STEP_W = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [STEP_W-1:0] take,
    input  wire [STEP_W-1:0] give,
    output wire [ WIDTH-1:0] count
);

  localparam [WIDTH-1:0] INIT_COUNT = INIT;

  reg  [WIDTH-1:0] count_reg;
  wire [WIDTH-1:0] count_next;

  assign count_next = count_reg - {{(WIDTH - STEP_W) {1'b0}}, take} + {{(WIDTH - STEP_W) {1'b0}}, give};
  assign count = count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= INIT_COUNT;
    end else begin
      count_reg <= count_next;
    end
  end

endmodule
