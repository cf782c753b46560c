// Data array bank operations and queue sizes

package hs_data_pkg;

  import hs_pkg::*;

  localparam int unsigned BANK_W = $clog2(NUM_DATA_BANKS);
  localparam int unsigned ROW_ADDR_W = $clog2(DATA_BANK_ROWS);
  localparam int unsigned CODE_W = WORD_W + WORD_ECC_W;

  // Queues inside one bank
  localparam int unsigned FILL_QUEUE_DEPTH = 2;
  localparam int unsigned SCRUB_QUEUE_DEPTH = 4;
  localparam int unsigned ERR_QUEUE_DEPTH = 4;

  // Shared output ports, one bit each in a port mask
  localparam int unsigned PORT_RDB = 0;
  localparam int unsigned PORT_WBB = 1;
  localparam int unsigned PORT_WDB = 2;
  localparam int unsigned PORT_BRESP = 3;
  localparam int unsigned NUM_PORTS = 4;

  typedef logic [NUM_PORTS-1:0] hs_data_ports_t;
  typedef logic [ROW_ADDR_W-1:0] hs_data_row_t;

  // Steps of one dop: victim readout beats, then action beats
  typedef enum logic [1:0] {
    STEP_READOUT0 = 2'd0,
    STEP_READOUT1 = 2'd1,
    STEP_BEAT0    = 2'd2,
    STEP_BEAT1    = 2'd3
  } hs_data_step_e;

  localparam int unsigned NUM_STEPS = 4;

  // Cycles from an atomic's read until its write may issue, so that the ALU
  // result is ready when the write reaches S1
  localparam int unsigned ALU_WAIT = 3;
  localparam int unsigned ALU_WAIT_W = $clog2(ALU_WAIT + 1);

  // One row access of a bank. An atomic is two: the read into the ALU, and
  // the write of its result into the row or into a write-around entry.
  typedef enum logic [3:0] {
    UOP_NONE        = 4'd0,
    UOP_READ        = 4'd1,
    UOP_READOUT     = 4'd2,
    UOP_WRITE       = 4'd3,
    UOP_AROUND      = 4'd4,
    UOP_ERROR       = 4'd5,
    UOP_FILL        = 4'd6,
    UOP_SCRUB       = 4'd7,
    UOP_ATOM_READ   = 4'd8,   // row into the ALU, old half to the RDB
    UOP_ATOM_WRITE  = 4'd9,   // ALU result into the row
    UOP_ATOM_FILL   = 4'd10,  // fill beat into the ALU, old half to the RDB
    UOP_ATOM_AROUND = 4'd11   // ALU result into the write-around entry
  } hs_uop_kind_e;

  typedef struct packed {
    hs_uop_kind_e kind;
    hs_data_row_t row;
    hs_tag_t      tag;
    hs_rdb_row_t  rdb_row;
    hs_wbb_idx_t  wbb;
    hs_wslot_t    wslot;
    logic         last;         // last beat of a write, which sends the bresp
    logic         fill_write;
    logic         fill_rdb;
    hs_resp_e     fill_resp;
    logic         fill_wbb;  // beat to the write-around entry, no strobes
    hs_atomic_t   atomic;
  } hs_data_uop_t;

  // A row and the tag of the line it held when it was read
  typedef struct packed {
    hs_data_row_t row;
    hs_tag_t      tag;
  } hs_data_line_row_t;

  typedef struct packed {
    hs_err_kind_e      kind;
    hs_data_line_row_t at;
    hs_words_t     words;
  } hs_data_err_t;

  // Row {set[SET_W-1:2], way, beat}. The set is widened before the shift
  // because the formal build has no set bits above the bank.
  function automatic hs_data_row_t row_of(hs_set_t set, hs_way_t way, logic [BEAT_W-1:0] beat);
    logic [SET_W+BANK_W-1:0] set_high;
    set_high = {{BANK_W{1'b0}}, set} >> BANK_W;
    return hs_data_row_t'({set_high, way, beat});
  endfunction

  function automatic hs_set_t set_of(hs_data_row_t row, logic [BANK_W-1:0] bank);
    logic [ROW_ADDR_W+WAY_W+BEAT_W-1:0] row_high;
    row_high = {{(WAY_W + BEAT_W) {1'b0}}, row} >> (WAY_W + BEAT_W);
    return hs_set_t'({row_high, bank});
  endfunction

  function automatic logic uop_reads(hs_uop_kind_e kind);
    return kind inside {UOP_READ, UOP_READOUT, UOP_WRITE, UOP_SCRUB, UOP_ATOM_READ};
  endfunction

  // Shared ports that a row access takes at its fixed offset after issue
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hs_data_ports_t uop_need(hs_data_uop_t uop);
    hs_data_ports_t need;
    need = '0;
    need[PORT_RDB] = (uop.kind inside {UOP_READ, UOP_ERROR}) ||
        ((uop.kind inside {UOP_FILL, UOP_ATOM_FILL}) && uop.fill_rdb) ||
        ((uop.kind == UOP_ATOM_READ) && atomic_returns(uop.atomic.kind));
    need[PORT_WBB] = (uop.kind inside {UOP_READOUT, UOP_AROUND, UOP_ATOM_AROUND}) ||
        ((uop.kind == UOP_FILL) && uop.fill_wbb);
    need[PORT_WDB] = uop.kind inside {UOP_WRITE, UOP_AROUND, UOP_ATOM_READ, UOP_ATOM_FILL};
    need[PORT_BRESP] = ((uop.kind inside {UOP_WRITE, UOP_AROUND}) && uop.last) ||
        (uop.kind inside {UOP_ATOM_WRITE, UOP_ATOM_AROUND});
    return need;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
