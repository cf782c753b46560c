// Unit testbench for the near-data atomic ALU, checked against a byte-level model

module tb;
  import hs_pkg::*;
  import hs_tb_atomic_pkg::*;

  localparam int unsigned TRIALS = 40000;
  localparam int unsigned LATENCY = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int unsigned errors;
  int unsigned checks;

  logic        in_valid;
  hs_data_t    old_row;
  hs_data_t    operand;
  hs_atomic_t  atomic;
  logic        fail;
  logic        out_valid;
  hs_data_t    result;
  hs_strb_t    strb;
  logic        out_fail;

  hs_atomic_alu u_alu (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .old_i      (old_row),
      .operand_i  (operand),
      .atomic_i   (atomic),
      .fail_i     (fail),
      .out_valid_o(out_valid),
      .result_o   (result),
      .strb_o     (strb),
      .fail_o     (out_fail)
  );

  // Bytes near the edges of the signed and unsigned ranges come up often
  function automatic logic [7:0] pick_byte();
    unique case ($urandom_range(
        0, 5
    ))
      0: return 8'h00;
      1: return 8'hFF;
      2: return 8'h7F;
      3: return 8'h80;
      default: return 8'($urandom);
    endcase
  endfunction

  task automatic one_trial(input hs_atomic_t op, input logic fail_in);
    hs_data_t expect_row;
    hs_strb_t expect_strb;
    int unsigned n;
    for (int unsigned j = 0; j < BEAT_BYTES; j++) begin
      old_row[8*j+:8] = pick_byte();
      operand[8*j+:8] = pick_byte();
    end
    n = atomic_value_bytes(op);
    // Half the compares see their compare value in memory
    if ((op.kind == ATOMIC_COMPARE) && $urandom_range(0, 1)) begin
      for (int unsigned i = 0; i < n; i++) begin
        operand[8*(32'(op.offset)+i)+:8] = old_row[8*(32'(op.offset)+i)+:8];
      end
      if ($urandom_range(0, 3) == 0) begin
        operand[8*(32'(op.offset)+$urandom_range(0, n-1))+:8] ^= 8'h01;
      end
    end
    atomic_model(old_row, operand, op, expect_row, expect_strb);

    // Inputs change on the falling edge, away from the sampling edge
    @(negedge clk);
    atomic   = op;
    fail     = fail_in;
    in_valid = 1'b1;
    @(negedge clk);
    in_valid = 1'b0;
    atomic   = '0;
    old_row  = '0;
    operand  = '0;
    repeat (LATENCY - 1) @(negedge clk);
    if (!out_valid) begin
      errors++;
      $display("MISMATCH %0t: no result after %0d cycles", $time, LATENCY);
    end
    @(negedge clk);
    checks++;
    if ((result !== expect_row) || (strb !== expect_strb) || (out_fail !== fail_in)) begin
      errors++;
      if (errors <= 20) begin
        $display("MISMATCH %0t: kind %s fn %s be %0d size %0d offset %0d", $time, op.kind.name(),
                 op.fn.name(), op.big_endian, op.size, op.offset);
        $display("  got    %h strb %h fail %0d", result, strb, out_fail);
        $display("  expect %h strb %h fail %0d", expect_row, expect_strb, fail_in);
      end
    end
    // The result is held until the next atomic
    repeat ($urandom_range(0, 2)) @(negedge clk);
    if (result !== expect_row) begin
      errors++;
      $display("MISMATCH %0t: result not held", $time);
    end
  endtask

  initial begin
    hs_atomic_t op;
    errors   = 0;
    checks   = 0;
    in_valid = 1'b0;
    old_row  = '0;
    operand  = '0;
    atomic   = '0;
    fail     = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Every kind, function, endianness, size and offset once
    for (int k = 0; k < 4; k++) begin
      for (int f = 0; f < 8; f++) begin
        for (int e = 0; e < 2; e++) begin
          for (int s = 0; s < 6; s++) begin
            op.kind = hs_atomic_kind_e'(k);
            op.fn = hs_atomic_fn_e'(f);
            op.big_endian = 1'(e);
            op.size = 3'(s);
            if ((op.kind == ATOMIC_COMPARE) ? (s == 0) : (s > 3)) continue;
            for (int o = 0; o < BEAT_BYTES; o += atomic_value_bytes(op)) begin
              op.offset = BEAT_OFFSET_W'(o);
              one_trial(op, 1'b0);
            end
          end
        end
      end
    end

    for (int unsigned t = 0; t < TRIALS; t++) begin
      one_trial(atomic_random_op(), ($urandom_range(0, 15) == 0));
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", errors, checks);
      $error("alu unit test failed");
    end else begin
      $display("TEST PASSED: %0d checks", checks);
    end
    $finish;
  end

endmodule
