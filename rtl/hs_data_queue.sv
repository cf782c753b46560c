// Data bank work queue: commit dops and fill beats in arrival order
//
// Dops wait in a FIFO sized by the tag pipeline's credits and fills in a short
// FIFO of their own, and each fill goes once the dops that arrived before it,
// or in its own cycle, have left. The next row access waits in a head register
// with its shared ports already decoded, so the bank's request and the port
// arbiter start from flops. A dop in the head is taken one row step at a time,
// victim readout beats first, and an empty queue loads the head straight from
// its inputs, so the head register adds no cycle to an idle access.

module hs_data_queue
  import hs_pkg::*;
  import hs_data_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        dop_valid_i,
    input  hs_dop_t     dop_i,
    input  logic        fill_valid_i,
    input  hs_fill_op_t fill_i,
    output logic        fill_ready_o,

    output logic           head_valid_o,
    output hs_data_uop_t   head_o,
    output hs_data_ports_t head_need_o,
    output logic           head_reads_o,
    output hs_data_t       head_data_o,
    input  logic           issue_i,
    output logic           dop_done_o
);

  `include "hs_assert.svh"

  localparam int unsigned DOP_COUNT_W = $clog2(DATA_QUEUE_DEPTH + 1);
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_QUEUE_DEPTH + 1);
  localparam int unsigned FILL_ENTRY_W = DOP_COUNT_W + $bits(hs_fill_op_t);

  typedef logic [NUM_STEPS-1:0] steps_t;

  // Row step of a dop, or UOP_NONE when it has no step at all. Each helper
  // reads only part of its argument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hs_data_uop_t dop_uop(hs_dop_t dop, hs_data_step_e step, logic found,
                                           logic more);
    hs_data_uop_t uop;
    uop           = '0;
    uop.kind      = UOP_NONE;
    uop.fill_resp = RESP_OKAY;
    uop.atomic    = dop.atomic;
    uop.row       = row_of(dop.set, dop.way, step[0]);
    uop.tag       = dop.tag;
    uop.wbb       = dop.wbb;
    uop.wslot     = dop.wslot;
    uop.last      = !more;
    if (!found) begin
      uop.kind = UOP_NONE;
    end else if (!step[1]) begin
      uop.kind = UOP_READOUT;
    end else begin
      uop.rdb_row = dop.rdb_row[step[0]];
      unique case (dop.act)
        DACT_READ:   uop.kind = UOP_READ;
        DACT_WRITE:  uop.kind = UOP_WRITE;
        DACT_AROUND: uop.kind = UOP_AROUND;
        DACT_ERROR:  uop.kind = UOP_ERROR;
        DACT_ATOMIC: uop.kind = UOP_ATOM_READ;
        default:     uop.kind = UOP_NONE;
      endcase
    end
    return uop;
  endfunction

  function automatic hs_data_uop_t fill_uop(hs_fill_op_t fill);
    hs_data_uop_t uop;
    uop            = '0;
    uop.kind       = fill.alu ? UOP_ATOM_FILL : UOP_FILL;
    uop.row        = row_of(fill.set, fill.way, fill.beat);
    uop.rdb_row    = fill.rdb_row;
    uop.wbb        = fill.wbb;
    uop.wslot      = fill.wslot;
    uop.fill_write = fill.write;
    uop.fill_rdb   = fill.to_rdb;
    uop.fill_resp  = fill.resp;
    uop.fill_wbb   = fill.around;
    uop.atomic     = fill.atomic;
    return uop;
  endfunction

  function automatic steps_t dop_steps(hs_dop_t dop);
    steps_t todo;
    todo[STEP_READOUT0] = dop.readout;
    todo[STEP_READOUT1] = dop.readout;
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      unique case (dop.act)
        DACT_WRITE, DACT_AROUND:            todo[32'(STEP_BEAT0)+b] = 1'b1;
        DACT_READ, DACT_ERROR, DACT_ATOMIC: todo[32'(STEP_BEAT0)+b] = dop.beats[b];
        default:                            todo[32'(STEP_BEAT0)+b] = 1'b0;
      endcase
    end
    return todo;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest step still to do
  function automatic hs_data_step_e first_step(steps_t todo);
    hs_data_step_e step;
    step = STEP_READOUT0;
    for (int s = NUM_STEPS - 1; s >= 0; s--) begin
      if (todo[s]) begin
        step = hs_data_step_e'(s);
      end
    end
    return step;
  endfunction

  // Dop FIFO
  hs_dop_t                   dop_head;
  logic                      dop_empty;
  logic                      dop_full;
  logic    [DOP_COUNT_W-1:0] dop_count;
  logic                      dop_push;
  logic                      dop_pop;

  hs_fifo #(
      .T         (hs_dop_t),
      .DEPTH     (DATA_QUEUE_DEPTH),
      .RESET_DATA(1'b0)
  ) u_dop_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dop_push),
      .data_i (dop_i),
      .pop_i  (dop_pop),
      .data_o (dop_head),
      .empty_o(dop_empty),
      .full_o (dop_full),
      .count_o(dop_count)
  );

  // Dop sequence numbers
  // A dop counts as popped once it is in the head register. The counters
  // wrap, and a fill is never more than DATA_QUEUE_DEPTH dops behind, which
  // the count width holds.
  logic [DOP_COUNT_W-1:0] dop_pushed_q;
  logic [DOP_COUNT_W-1:0] dop_popped_q;
  logic                   dop_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dop_pushed_q <= '0;
      dop_popped_q <= '0;
    end else begin
      dop_pushed_q <= dop_pushed_q + DOP_COUNT_W'(dop_valid_i);
      dop_popped_q <= dop_popped_q + DOP_COUNT_W'(dop_take);
    end
  end

  // Fill FIFO
  // Each fill carries the sequence number of the dops pushed up to and
  // including its own cycle, and goes first once that many dops have left.
  logic                           fill_accept;
  logic                           fill_push;
  logic                           fill_pop;
  logic                           fill_empty;
  logic                           fill_full;
  logic        [FILL_COUNT_W-1:0] fill_count;
  logic        [FILL_ENTRY_W-1:0] fill_entry;
  logic        [ DOP_COUNT_W-1:0] fill_due;
  logic        [ DOP_COUNT_W-1:0] fill_ahead;
  hs_fill_op_t                    fill_head;
  logic                           fill_first;
  logic                           fill_take;

  hs_fifo #(
      .T         (logic [FILL_ENTRY_W-1:0]),
      .DEPTH     (FILL_QUEUE_DEPTH),
      .RESET_DATA(1'b0)
  ) u_fill_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fill_push),
      .data_i ({dop_pushed_q + DOP_COUNT_W'(dop_valid_i), fill_i}),
      .pop_i  (fill_pop),
      .data_o (fill_entry),
      .empty_o(fill_empty),
      .full_o (fill_full),
      .count_o(fill_count)
  );

  // A fill in the head register still holds its place, so the fill room
  // stays FILL_QUEUE_DEPTH beats between arrival and issue.
  logic head_valid_q;
  logic head_fill_q;
  logic fill_held;

  assign fill_held = head_valid_q && head_fill_q;

  assign {fill_due, fill_head} = fill_entry;
  assign fill_ready_o = 32'(fill_count) + 32'(fill_held) < FILL_QUEUE_DEPTH;
  assign fill_accept = fill_valid_i && fill_ready_o;
  assign fill_ahead = fill_due - dop_popped_q;
  assign fill_first = !fill_empty && (fill_ahead == '0);

  // The dop count is read by the assertions only
  logic unused_fifo_flags;
  assign unused_fifo_flags = ^{dop_full, dop_count, fill_full};

  // First step of the next dop, from the FIFO or, when it is empty, from
  // the input
  hs_dop_t       next_dop;
  steps_t        next_todo;
  steps_t        next_rest;
  hs_data_step_e next_step;
  logic          next_found;

  assign next_dop   = dop_empty ? dop_i : dop_head;
  assign next_todo  = dop_steps(next_dop);

  assign next_found = next_todo != '0;
  assign next_step  = first_step(next_todo);
  assign next_rest  = next_todo & (next_todo - 1'b1);

  // Following step of the dop in the head register
  hs_dop_t       head_dop_q;
  steps_t        head_rest_q;
  steps_t        step_rest;
  hs_data_step_e step;
  logic          step_more;

  assign step      = first_step(head_rest_q);
  assign step_rest = head_rest_q & (head_rest_q - 1'b1);
  assign step_more = step_rest != '0;

  // Head register
  // The head takes the next step of its own dop, else a fill that is due,
  // else the oldest dop, else a fill arriving alone. Both choices are decoded
  // beside each other, so only the last pick between them waits for the port
  // grant.
  hs_data_uop_t   head_q;
  hs_data_ports_t head_need_q;
  logic           head_reads_q;
  hs_data_t       head_data_q;
  logic           head_more;
  logic           head_free;
  logic           step_on;
  logic           load_fill;
  logic           load_valid;
  hs_fill_op_t    load_fill_op;
  hs_data_uop_t   load_dop_uop;
  hs_data_uop_t   load_fill_uop;
  hs_data_uop_t   load_uop;
  hs_data_uop_t   step_uop;

  assign head_more     = head_rest_q != '0;
  assign step_on       = issue_i && head_more;
  assign head_free     = !head_valid_q || (issue_i && !head_more);

  assign load_fill     = fill_first || (dop_empty && !dop_valid_i);
  assign load_fill_op  = fill_empty ? fill_i : fill_head;
  assign load_valid    = fill_first || !dop_empty || dop_valid_i || (fill_empty && fill_accept);
  assign load_dop_uop  = dop_uop(next_dop, next_step, next_found, next_rest != '0);
  assign load_fill_uop = fill_uop(load_fill_op);
  assign load_uop      = load_fill ? load_fill_uop : load_dop_uop;
  assign step_uop      = dop_uop(head_dop_q, step, 1'b1, step_more);

  assign dop_take      = head_free && !fill_first && (!dop_empty || dop_valid_i);
  assign fill_take     = head_free && load_fill && load_valid;
  assign dop_push      = dop_valid_i && !(dop_take && dop_empty);
  assign dop_pop       = dop_take && !dop_empty;
  assign fill_pop      = head_free && fill_first;
  assign fill_push     = fill_accept && !(fill_take && fill_empty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_fill_q  <= 1'b0;
      head_rest_q  <= '0;
      head_q       <= '0;
      head_need_q  <= '0;
      head_reads_q <= 1'b0;
    end else begin
      if (step_on || head_free) begin
        head_valid_q <= step_on || load_valid;
      end
      if (step_on) begin
        head_rest_q  <= step_rest;
        head_q       <= step_uop;
        head_need_q  <= uop_need(step_uop);
        head_reads_q <= uop_reads(step_uop.kind);
      end else if (head_free && load_valid) begin
        head_fill_q  <= load_fill;
        head_rest_q  <= load_fill ? '0 : next_rest;
        head_q       <= load_uop;
        head_need_q  <= uop_need(load_uop);
        head_reads_q <= uop_reads(load_uop.kind);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dop_take) begin
      head_dop_q <= next_dop;
    end
    if (fill_take) begin
      head_data_q <= load_fill_op.data;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;
  assign head_need_o  = head_need_q;
  assign head_reads_o = head_reads_q;
  assign head_data_o  = head_data_q;
  assign dop_done_o   = issue_i && !head_fill_q && !head_more;

  // Credits bound the dop FIFO, and a waiting fill always has its older dops
  // still queued.
  `HS_ASSERT(dop_credit, dop_valid_i |-> 32'(dop_count) < DATA_QUEUE_DEPTH)
  `HS_ASSERT(issue_has_head, issue_i |-> head_valid_o)
  `HS_ASSERT(fill_waits_on_dops,
             !fill_empty && !fill_first |-> !dop_empty && (32'(fill_ahead) <= 32'(dop_count)))
  `HS_ASSERT(dop_pop_fill_ahead, dop_pop && !fill_empty |-> fill_ahead != '0)
  `HS_ASSERT(fill_room, 32'(fill_count) + 32'(fill_held) <= FILL_QUEUE_DEPTH)
  `HS_ASSERT(head_need_decoded, head_valid_q |-> head_need_q == uop_need(head_q))
  `HS_ASSERT(head_reads_decoded, head_valid_q |-> head_reads_q == uop_reads(head_q.kind))
  `HS_ASSERT(head_steps_of_dop, head_valid_q && head_fill_q |-> head_rest_q == '0)
  `HS_ASSERT_KNOWN(head_valid_known, head_valid_o)
`ifndef HS_NO_ASSERT
  logic atom_dop_taken;
  assign atom_dop_taken = dop_take && (next_dop.act == DACT_ATOMIC);
  `HS_ASSERT(atom_step_one_beat, atom_dop_taken |-> $onehot(next_dop.beats) && !next_dop.readout)
`endif

endmodule
