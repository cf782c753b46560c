// Byte-level model of the atomic functions, shared by the testbenches

package hs_tb_atomic_pkg;
  import hs_pkg::*;

  // Bytes of the value: half the container for AtomicCompare
  function automatic int unsigned atomic_value_bytes(hs_atomic_t op);
    return (op.kind == ATOMIC_COMPARE) ? (1 << (op.size - 1)) : (1 << op.size);
  endfunction

  // Byte lane of the value's byte of significance i
  function automatic int unsigned atomic_lane(hs_atomic_t op, int unsigned i);
    int unsigned n;
    n = atomic_value_bytes(op);
    return op.big_endian ? (32'(op.offset) + n - 1 - i) : (32'(op.offset) + i);
  endfunction

  function automatic longint signed atomic_sign_extend(logic [63:0] value, int unsigned n);
    int unsigned shift;
    shift = 64 - 8 * n;
    return $signed(value << shift) >>> shift;
  endfunction

  // New value of AtomicStore and AtomicLoad on n-byte integers
  function automatic logic [63:0] atomic_combine(hs_atomic_fn_e fn, logic [63:0] m, logic [63:0] d,
                                                 int unsigned n);
    logic [63:0] r;
    logic [63:0] mask;
    mask = (n >= 8) ? '1 : ((64'd1 << (8 * n)) - 1);
    unique case (fn)
      ATOMIC_ADD:  r = m + d;
      ATOMIC_CLR:  r = m & ~d;
      ATOMIC_EOR:  r = m ^ d;
      ATOMIC_SET:  r = m | d;
      ATOMIC_SMAX: r = (atomic_sign_extend(m, n) > atomic_sign_extend(d, n)) ? m : d;
      ATOMIC_SMIN: r = (atomic_sign_extend(m, n) < atomic_sign_extend(d, n)) ? m : d;
      ATOMIC_UMAX: r = (m > d) ? m : d;
      default:     r = (m < d) ? m : d;
    endcase
    return r & mask;
  endfunction

  // Row after the atomic, and the bytes it writes. The value is gathered byte
  // by byte in order of significance, computed on integers of 8n bits and
  // scattered back.
  function automatic void atomic_model(input hs_data_t old_value, input hs_data_t operand_value,
                                       input hs_atomic_t op, output hs_data_t expect_row,
                                       output hs_strb_t expect_strb);
    int unsigned n;
    logic [63:0] m;
    logic [63:0] d;
    logic [63:0] r;
    logic equal;
    n = atomic_value_bytes(op);
    expect_row = old_value;
    expect_strb = '0;
    for (int unsigned i = 0; i < n; i++) begin
      expect_strb[32'(op.offset)+i] = 1'b1;
    end
    unique case (op.kind)
      ATOMIC_SWAP: begin
        for (int unsigned i = 0; i < n; i++) begin
          expect_row[8*(32'(op.offset)+i)+:8] = operand_value[8*(32'(op.offset)+i)+:8];
        end
      end
      ATOMIC_COMPARE: begin
        equal = 1'b1;
        for (int unsigned i = 0; i < n; i++) begin
          if (old_value[8*(32'(op.offset)+i)+:8] != operand_value[8*(32'(op.offset)+i)+:8]) begin
            equal = 1'b0;
          end
        end
        if (equal) begin
          for (int unsigned i = 0; i < n; i++) begin
            expect_row[8*(32'(op.offset)+i)+:8] = operand_value[8*((32'(op.offset)^n)+i)+:8];
          end
        end
      end
      default: begin
        m = '0;
        d = '0;
        for (int unsigned i = 0; i < n; i++) begin
          m[8*i+:8] = old_value[8*atomic_lane(op, i)+:8];
          d[8*i+:8] = operand_value[8*atomic_lane(op, i)+:8];
        end
        r = atomic_combine(op.fn, m, d, n);
        for (int unsigned i = 0; i < n; i++) begin
          expect_row[8*atomic_lane(op, i)+:8] = r[8*i+:8];
        end
      end
    endcase
  endfunction

  // Any accepted form: kind, function, endianness, size and an aligned offset
  function automatic hs_atomic_t atomic_random_op();
    hs_atomic_t  op;
    int unsigned n;
    op.kind = hs_atomic_kind_e'($urandom_range(0, 3));
    op.fn = hs_atomic_fn_e'($urandom_range(0, 7));
    op.big_endian = 1'($urandom);
    if (op.kind == ATOMIC_COMPARE) begin
      op.size = 3'($urandom_range(1, 5));
      n = 1 << (op.size - 1);
    end else begin
      op.size = 3'($urandom_range(0, 3));
      n = 1 << op.size;
    end
    op.offset = BEAT_OFFSET_W'($urandom_range(0, BEAT_BYTES / n - 1) * n);
    return op;
  endfunction

endpackage
