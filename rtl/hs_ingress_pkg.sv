// Ingress types: address channel payloads, burst walk and AWATOP decode

package hs_ingress_pkg;
  import hs_pkg::*;

  localparam int unsigned LEN_W = 8;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned TAG_BANK_W = $clog2(NUM_TAG_BANKS);
  localparam int unsigned BURST_BYTES_W = 16;
  localparam int unsigned MAX_SIZE = $clog2(BEAT_BYTES);

  typedef enum logic [1:0] {
    BURST_FIXED    = 2'b00,
    BURST_INCR     = 2'b01,
    BURST_WRAP     = 2'b10,
    BURST_RESERVED = 2'b11
  } hs_burst_e;

  // AR or AW after its skid buffer (atop is zero on AR)
  typedef struct packed {
    logic [S_ID_W-1:0]   id;
    hs_addr_t            addr;
    logic [LEN_W-1:0]    len;
    logic [SIZE_W-1:0]   size;
    hs_burst_e           burst;
    logic [5:0]          atop;
    logic [S_USER_W-1:0] user;
  } hs_ax_t;

  typedef struct packed {
    hs_data_t data;
    hs_strb_t strb;
    logic     last;
  } hs_w_t;

  // Position of a burst inside its line
  typedef struct packed {
    hs_offset_t        addr;       // this beat
    logic [SIZE_W-1:0] size;
    hs_burst_e         burst;
    hs_offset_t        wrap_mask;  // WRAP container size minus one
    logic [LEN_W-1:0]  left;       // beats after this one
  } hs_walk_t;

  typedef struct packed {
    logic          refuse;
    hs_beat_mask_t beats;
    hs_offset_t    wrap_mask;
  } hs_burst_info_t;

  // AR with its burst decoded on the way into the skid buffer
  typedef struct packed {
    hs_ax_t         ax;
    hs_burst_info_t info;
  } hs_ar_t;

  // Read request in the push stage, bank and tracker fields already decoded
  typedef struct packed {
    logic [TAG_BANK_W-1:0] bank;
    hs_req_t               req;
  } hs_rd_push_t;

  // R burst of one read tracker entry
  typedef struct packed {
    logic [S_ID_W-1:0]                        id;
    hs_walk_t                                 walk;
    logic [BEATS_PER_LINE-1:0][RDB_ROW_W-1:0] rows;
    logic                                     two;    // second row held
    logic                                     error;  // SLVERR beats, no data
  } hs_rd_desc_t;

  // AWATOP
  typedef enum logic [2:0] {
    ATOM_NONE     = 3'd0,
    ATOM_STORE    = 3'd1,
    ATOM_LOAD     = 3'd2,
    ATOM_SWAP     = 3'd3,
    ATOM_COMPARE  = 3'd4,
    ATOM_RESERVED = 3'd5
  } hs_atom_class_e;

  typedef struct packed {
    hs_atom_class_e kind;
    logic           big_endian;
    hs_atomic_fn_e  op;
  } hs_atom_t;

  // R beat that an atomic owes, with only an SLVERR response when refused
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    hs_offset_t        offset;
    logic [SIZE_W-1:0] size;
    logic              error;
  } hs_atom_rsp_t;

  function automatic hs_atom_t atom_decode(logic [5:0] atop);
    hs_atom_t atom;
    atom.big_endian = atop[3];
    atom.op = hs_atomic_fn_e'(atop[2:0]);
    unique case (atop[5:4])
      2'b00: atom.kind = ATOM_NONE;
      2'b01: atom.kind = ATOM_STORE;
      2'b10: atom.kind = ATOM_LOAD;
      default: begin
        if (atop[3:0] == 4'b0000) begin
          atom.kind = ATOM_SWAP;
        end else if (atop[3:0] == 4'b0001) begin
          atom.kind = ATOM_COMPARE;
        end else begin
          atom.kind = ATOM_RESERVED;
        end
        atom.big_endian = 1'b0;
        atom.op = ATOMIC_ADD;
      end
    endcase
    if (atom.kind == ATOM_NONE) begin
      atom.big_endian = 1'b0;
      atom.op = ATOMIC_ADD;
    end
    return atom;
  endfunction

  function automatic logic atom_returns_data(hs_atom_class_e kind);
    return kind inside {ATOM_LOAD, ATOM_SWAP, ATOM_COMPARE};
  endfunction

  // An atomic is one beat. Store, load and swap carry 1 to 8 bytes aligned to
  // their size with INCR. Compare carries 2 to 32 bytes aligned to half that,
  // INCR when aligned to the whole and WRAP otherwise.
  function automatic logic atom_refuse(hs_atom_class_e kind, hs_offset_t addr,
                                       logic [LEN_W-1:0] len, logic [SIZE_W-1:0] size,
                                       hs_burst_e burst);
    hs_offset_t size_mask;
    hs_offset_t half_mask;
    logic refuse;
    size_mask = hs_offset_t'((7'd1 << size) - 7'd1);
    half_mask = size_mask >> 1;
    refuse = (len != '0);
    unique case (kind)
      ATOM_STORE, ATOM_LOAD, ATOM_SWAP: begin
        refuse |= (size > 3'd3) || ((addr & size_mask) != '0) || (burst != BURST_INCR);
      end
      ATOM_COMPARE: begin
        refuse |= (size == 3'd0) || (32'(size) > MAX_SIZE) || ((addr & half_mask) != '0);
        refuse |= (burst != (((addr & size_mask) == '0) ? BURST_INCR : BURST_WRAP));
      end
      default: begin
        refuse = 1'b1;
      end
    endcase
    return refuse;
  endfunction

  function automatic hs_atomic_t atom_operation(hs_atom_t atom, logic [BEAT_OFFSET_W-1:0] addr,
                                                logic [SIZE_W-1:0] size);
    hs_atomic_t operation;
    unique case (atom.kind)
      ATOM_LOAD: operation.kind = ATOMIC_LOAD;
      ATOM_SWAP: operation.kind = ATOMIC_SWAP;
      ATOM_COMPARE: operation.kind = ATOMIC_COMPARE;
      default: operation.kind = ATOMIC_STORE;
    endcase
    operation.fn = atom.op;
    operation.big_endian = atom.big_endian;
    operation.size = size;
    operation.offset = addr;
    return operation;
  endfunction

  // A burst is taken when every byte it names lies in one line
  function automatic hs_burst_info_t burst_decode(hs_offset_t addr, logic [LEN_W-1:0] len,
                                                  logic [SIZE_W-1:0] size, hs_burst_e burst);
    hs_burst_info_t info;
    logic [BURST_BYTES_W-1:0] total;
    logic [BURST_BYTES_W-1:0] last_byte;
    hs_offset_t size_mask;
    hs_offset_t aligned;
    hs_offset_t first_byte;
    hs_offset_t total_mask;
    logic wrap_len_ok;

    total = BURST_BYTES_W'({1'b0, len} + 9'd1) << size;
    size_mask = hs_offset_t'((7'd1 << size) - 7'd1);
    aligned = addr & ~size_mask;
    total_mask = hs_offset_t'(total - 1'b1);
    wrap_len_ok = len inside {8'd1, 8'd3, 8'd7, 8'd15};

    info.refuse = (32'(size) > MAX_SIZE);
    info.wrap_mask = '0;
    first_byte = addr;
    last_byte = BURST_BYTES_W'(aligned) + total - 1'b1;
    unique case (burst)
      BURST_FIXED: begin
        info.refuse |= (len != '0);
      end
      BURST_INCR: begin
        info.refuse |= (last_byte >= BURST_BYTES_W'(LINE_BYTES));
      end
      BURST_WRAP: begin
        info.refuse |= !wrap_len_ok || (total > BURST_BYTES_W'(LINE_BYTES)) ||
            ((addr & size_mask) != '0);
        info.wrap_mask = total_mask;
        first_byte = addr & ~total_mask;
        last_byte = BURST_BYTES_W'(first_byte) + total - 1'b1;
      end
      default: begin
        info.refuse = 1'b1;
      end
    endcase

    info.beats[0] = !first_byte[OFFSET_W-1];
    info.beats[1] = last_byte[OFFSET_W-1];
    return info;
  endfunction

  function automatic hs_offset_t beat_next(hs_offset_t addr, logic [SIZE_W-1:0] size,
                                           hs_burst_e burst, hs_offset_t wrap_mask);
    logic [OFFSET_W:0] step;
    hs_offset_t aligned;
    hs_offset_t sum;
    step = (OFFSET_W + 1)'(1) << size;
    aligned = addr & ~hs_offset_t'(step - 1'b1);
    sum = aligned + hs_offset_t'(step);
    unique case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: return (addr & ~wrap_mask) | (sum & wrap_mask);
      default: return sum;
    endcase
  endfunction

endpackage
