`include "wbl_defs.vh"

module tb_amo;

  localparam int TAG_W = 16;
  localparam longint LATENCY = 3;
  localparam int MAX_VECTORS = 65536;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  typedef struct packed {
    logic [63:0]      new_value;
    logic             write;
    logic [63:0]      old_value;
    logic [TAG_W-1:0] tag;
    longint           cycle;
  } expect_t;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  s_valid = 1'b0;
  logic [`WBL_AMO_W-1:0] s_op = '0;
  logic                  s_wide = 1'b0;
  logic [          63:0] s_old = '0;
  logic [          63:0] s_operand = '0;
  logic [          63:0] s_compare = '0;
  logic [     TAG_W-1:0] s_tag = '0;
  wire                   m_valid;
  wire  [          63:0] m_new;
  wire                   m_write;
  wire  [          63:0] m_old;
  wire  [     TAG_W-1:0] m_tag;

  wbl_atomic_alu #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (s_valid),
      .s_op     (s_op),
      .s_wide   (s_wide),
      .s_old    (s_old),
      .s_operand(s_operand),
      .s_compare(s_compare),
      .s_tag    (s_tag),
      .m_valid  (m_valid),
      .m_new    (m_new),
      .m_write  (m_write),
      .m_old    (m_old),
      .m_tag    (m_tag)
  );

  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // reference model, written from the operation definitions
  function automatic expect_t model(input logic [3:0] op, input logic wide,
                                    input logic [63:0] old_value, input logic [63:0] operand,
                                    input logic [63:0] compare, input logic [31:0] fp_sum);
    expect_t result;
    logic [63:0] a, b, c;
    a = wide ? old_value : {32'b0, old_value[31:0]};
    b = wide ? operand : {32'b0, operand[31:0]};
    c = wide ? compare : {32'b0, compare[31:0]};
    result.old_value = a;
    result.write = 1'b1;
    result.tag = '0;
    result.cycle = 0;
    case (op)
      `WBL_AMO_ADD: result.new_value = a + b;
      `WBL_AMO_SMIN:
      if (wide) result.new_value = ($signed(a) < $signed(b)) ? a : b;
      else result.new_value = ($signed(a[31:0]) < $signed(b[31:0])) ? a : b;
      `WBL_AMO_SMAX:
      if (wide) result.new_value = ($signed(a) > $signed(b)) ? a : b;
      else result.new_value = ($signed(a[31:0]) > $signed(b[31:0])) ? a : b;
      `WBL_AMO_UMIN: result.new_value = (a < b) ? a : b;
      `WBL_AMO_UMAX: result.new_value = (a > b) ? a : b;
      `WBL_AMO_AND: result.new_value = a & b;
      `WBL_AMO_OR: result.new_value = a | b;
      `WBL_AMO_XOR: result.new_value = a ^ b;
      `WBL_AMO_XCHG: result.new_value = b;
      `WBL_AMO_CAS: begin
        result.new_value = b;
        result.write = (a == c);
      end
      `WBL_AMO_FADD: begin
        result.new_value = {32'b0, fp_sum};
        result.old_value = {32'b0, old_value[31:0]};
      end
      default: $fatal(1, "model: op %0d not legal", op);
    endcase
    if (!wide) result.new_value[63:32] = 32'b0;
    return result;
  endfunction

  // scoreboard
  expect_t staged             [$];
  expect_t expected           [$];
  int      checked = 0;
  int      errors = 0;
  int      writes_seen = 0;
  int      cas_fails_seen = 0;

  always @(posedge clk) begin
    if (rst_n && s_valid) begin
      expect_t e;
      if (staged.size() == 0) $fatal(1, "request driven without a model result");
      e = staged.pop_front();
      e.cycle = cycle;
      expected.push_back(e);
    end
    if (rst_n && m_valid) begin
      if (expected.size() == 0) begin
        $display("TB ERROR: output valid with nothing expected");
        errors++;
      end else begin
        expect_t e;
        e = expected.pop_front();
        if (cycle != e.cycle + LATENCY || m_new !== e.new_value || m_write !== e.write ||
            m_old !== e.old_value || m_tag !== e.tag) begin
          errors++;
          if (errors <= 20)
            $display(
                "TB ERROR: mismatch at cycle %0d (issued %0d): new %h/%h write %b/%b old %h/%h tag %h/%h",
                cycle,
                e.cycle,
                m_new,
                e.new_value,
                m_write,
                e.write,
                m_old,
                e.old_value,
                m_tag,
                e.tag
            );
        end
        checked++;
        if (e.write) writes_seen++;
        else cas_fails_seen++;
      end
    end
    if (rst_n && !m_valid && expected.size() != 0 && cycle > expected[0].cycle + LATENCY) begin
      $display("TB ERROR: result of cycle %0d missing", expected[0].cycle);
      errors++;
      void'(expected.pop_front());
    end
  end

  // one request per call, with the model result queued for the edge that samples it
  task automatic issue(input logic [3:0] op, input logic wide, input logic [63:0] old_value,
                       input logic [63:0] operand, input logic [63:0] compare,
                       input logic [31:0] fp_sum);
    expect_t e;
    logic [TAG_W-1:0] tag;
    tag = TAG_W'($urandom);
    e = model(op, wide, old_value, operand, compare, fp_sum);
    e.tag = tag;
    s_valid <= 1'b1;
    s_op <= op;
    s_wide <= wide;
    s_old <= old_value;
    s_operand <= operand;
    s_compare <= compare;
    s_tag <= tag;
    staged.push_back(e);
    @(posedge clk);
  endtask

  // inputs carry garbage while idle
  task automatic idle(input int cycles);
    s_valid <= 1'b0;
    s_op <= 4'($urandom);
    s_old <= {$urandom, $urandom};
    s_operand <= {$urandom, $urandom};
    repeat (cycles) @(posedge clk);
  endtask

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // integer corner values
  logic [63:0] corners[] = '{
      64'h0,
      64'h1,
      64'hffff_ffff_ffff_ffff,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'hffff_ffff_0000_0000,
      64'h8000_0000_7fff_ffff,
      64'h7fff_ffff_8000_0000,
      64'h0000_0001_ffff_ffff,
      64'hffff_fffe_0000_0001
  };

  function automatic logic [63:0] pick_value();
    case ($urandom_range(
        3
    ))
      0: return corners[$urandom_range(corners.size()-1)];
      1: return corners[$urandom_range(corners.size()-1)] ^ (64'h1 << $urandom_range(63));
      2: return {32'($urandom_range(3) == 0 ? 0 : $urandom), $urandom};
      default: return random64();
    endcase
  endfunction

  function automatic logic [63:0] pick_compare(input logic [63:0] old_value, input logic wide);
    case ($urandom_range(
        3
    ))
      0: return old_value;
      1: return wide ? old_value : {$urandom, old_value[31:0]};
      2: return old_value ^ (64'h1 << $urandom_range(63));
      default: return random64();
    endcase
  endfunction

  task automatic run_int(input int count, input bit gaps);
    logic [3:0] op;
    logic wide;
    logic [63:0] a, b;
    foreach (corners[i]) begin
      foreach (corners[j]) begin
        for (int k = 0; k <= `WBL_AMO_CAS; k++) begin
          for (int w = 0; w < 2; w++) begin
            issue(4'(k), w[0], corners[i], corners[j], (j % 2 == 1) ? corners[i] : corners[j],
                  32'b0);
          end
        end
      end
    end
    for (int n = 0; n < count; n++) begin
      op = 4'($urandom_range(`WBL_AMO_CAS));
      wide = 1'($urandom_range(1));
      a = pick_value();
      b = pick_value();
      issue(op, wide, a, b, pick_compare(a, wide), 32'b0);
      if (gaps && $urandom_range(3) == 0) idle($urandom_range(1, 4));
    end
  endtask

  // fp32 vectors
  logic [95:0] vectors[MAX_VECTORS];
  int vector_count = 0;

  task automatic load_vectors();
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<path> is required");
    $readmemh(path, vectors);
    if ($isunknown(vectors[0])) $fatal(1, "no vectors read from %s", path);
    vector_count = int'(vectors[0][31:0]);
    if (vector_count < 1 || vector_count >= MAX_VECTORS)
      $fatal(1, "vector count %0d in %s", vector_count, path);
    $display("read %0d fp32 vectors from %s", vector_count, path);
  endtask

  task automatic issue_fp(input int index);
    logic [31:0] a, b, sum;
    {a, b, sum} = vectors[index];
    if ($isunknown({a, b, sum})) $fatal(1, "vector %0d unknown", index);
    issue(`WBL_AMO_FADD, 1'b0, {$urandom, a}, {$urandom, b}, random64(), sum);
  endtask

  task automatic run_fp(input bit gaps);
    for (int n = 1; n <= vector_count; n++) begin
      issue_fp(n);
      if (gaps && $urandom_range(7) == 0) idle($urandom_range(1, 3));
    end
  endtask

  task automatic run_mixed(input int count);
    logic [3:0] op;
    logic wide;
    logic [63:0] a;
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(1) == 1) begin
        issue_fp($urandom_range(1, vector_count));
      end else begin
        op = 4'($urandom_range(`WBL_AMO_CAS));
        wide = 1'($urandom_range(1));
        a = pick_value();
        issue(op, wide, a, pick_value(), pick_compare(a, wide), 32'b0);
      end
    end
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "int";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      "int": begin
        run_int(20000, 1'b0);
        run_int(5000, 1'b1);
      end
      "fp32": begin
        load_vectors();
        run_fp(1'b0);
        run_fp(1'b1);
      end
      "mixed": begin
        load_vectors();
        run_mixed(20000);
        idle(2);
        // results in flight are dropped by reset
        issue(`WBL_AMO_ADD, 1'b1, 64'd1, 64'd2, 64'd0, 32'b0);
        rst_n <= 1'b0;
        idle(1);
        expected.delete();
        idle(2);
        rst_n <= 1'b1;
        idle(2);
        run_mixed(2000);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    idle(int'(LATENCY) + 2);
    if (expected.size() != 0) begin
      $display("TB ERROR: %0d results never arrived", expected.size());
      errors++;
    end
    $display("checked %0d results (%0d writes, %0d failed compares), %0d errors", checked,
             writes_seen, cas_fails_seen, errors);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
