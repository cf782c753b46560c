// Data bank work queue: commit dops and fill beats in arrival order
//
// Dops wait in a FIFO sized by the tag pipeline's credits and fills in a short
// FIFO of their own. Each fill records how many dops had arrived by its own
// cycle and goes once those have left, so the bank sees one sequence in
// arrival order, with a dop taken before a fill that arrives in the same cycle. The head dop
// is cut into row steps, victim readout beats first and then its action beats.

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

    output logic         head_valid_o,
    output hs_data_uop_t head_o,
    output hs_data_t     head_data_o,
    input  logic         issue_i,
    output logic         dop_done_o
);

  `include "hs_assert.svh"

  localparam int unsigned DOP_COUNT_W = $clog2(DATA_QUEUE_DEPTH + 1);
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_QUEUE_DEPTH + 1);
  localparam int unsigned FILL_ENTRY_W = DOP_COUNT_W + $bits(hs_fill_op_t);
  localparam int unsigned NUM_STEPS = 4;

  // Dop FIFO
  hs_dop_t                   dop_head;
  logic                      dop_empty;
  logic                      dop_full;
  logic    [DOP_COUNT_W-1:0] dop_count;
  logic                      dop_pop;

  hs_fifo #(
      .T         (hs_dop_t),
      .DEPTH     (DATA_QUEUE_DEPTH),
      .RESET_DATA(1'b0)
  ) u_dop_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dop_valid_i),
      .data_i (dop_i),
      .pop_i  (dop_pop),
      .data_o (dop_head),
      .empty_o(dop_empty),
      .full_o (dop_full),
      .count_o(dop_count)
  );

  // Dop sequence numbers
  // The counters wrap. A fill is never more than DATA_QUEUE_DEPTH dops
  // behind, which the count width holds.
  logic [DOP_COUNT_W-1:0] dop_pushed_q;
  logic [DOP_COUNT_W-1:0] dop_popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dop_pushed_q <= '0;
      dop_popped_q <= '0;
    end else begin
      dop_pushed_q <= dop_pushed_q + DOP_COUNT_W'(dop_valid_i);
      dop_popped_q <= dop_popped_q + DOP_COUNT_W'(dop_pop);
    end
  end

  // Fill FIFO
  // Each fill carries the sequence number of the dops pushed up to and
  // including its own cycle, and goes first once that many dops have left.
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

  assign {fill_due, fill_head} = fill_entry;
  assign fill_ready_o = !fill_full;
  assign fill_push    = fill_valid_i && fill_ready_o;
  assign fill_ahead   = fill_due - dop_popped_q;
  assign fill_first   = !fill_empty && (fill_ahead == '0);

  // The dop count is read by the assertions only
  logic unused_fifo_flags;
  assign unused_fifo_flags = ^{dop_full, dop_count, fill_count};

  // Row steps of the head dop
  hs_data_step_e                 step_q;
  hs_data_step_e                 step_d;
  hs_data_step_e                 step;
  logic          [NUM_STEPS-1:0] step_todo;
  logic                          step_found;
  logic                          step_more;

  always_comb begin
    step_todo[STEP_READOUT0] = dop_head.readout;
    step_todo[STEP_READOUT1] = dop_head.readout;
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      unique case (dop_head.act)
        DACT_WRITE, DACT_AROUND: step_todo[32'(STEP_BEAT0)+b] = 1'b1;
        DACT_READ, DACT_ERROR:   step_todo[32'(STEP_BEAT0)+b] = dop_head.beats[b];
        default:                 step_todo[32'(STEP_BEAT0)+b] = 1'b0;
      endcase
    end

    step_found = 1'b0;
    step_more  = 1'b0;
    step       = step_q;
    for (int unsigned s = 0; s < NUM_STEPS; s++) begin
      if ((s >= 32'(step_q)) && step_todo[s]) begin
        if (step_found) begin
          step_more = 1'b1;
        end else begin
          step_found = 1'b1;
          step       = hs_data_step_e'(s);
        end
      end
    end
  end

  // Head operation
  always_comb begin
    head_o           = '0;
    head_o.kind      = UOP_NONE;
    head_o.fill_resp = RESP_OKAY;
    head_data_o      = fill_head.data;
    if (fill_first) begin
      head_o.kind       = UOP_FILL;
      head_o.row        = row_of(fill_head.set, fill_head.way, fill_head.beat);
      head_o.rdb_row    = fill_head.rdb_row;
      head_o.fill_write = fill_head.write;
      head_o.fill_rdb   = fill_head.to_rdb;
      head_o.fill_resp  = fill_head.resp;
    end else begin
      head_o.row   = row_of(dop_head.set, dop_head.way, step[0]);
      head_o.wbb   = dop_head.wbb;
      head_o.wslot = dop_head.wslot;
      head_o.last  = !step_more;
      if (!step_found) begin
        head_o.kind = UOP_NONE;
      end else if (!step[1]) begin
        head_o.kind = UOP_READOUT;
      end else begin
        head_o.rdb_row = dop_head.rdb_row[step[0]];
        unique case (dop_head.act)
          DACT_READ:   head_o.kind = UOP_READ;
          DACT_WRITE:  head_o.kind = UOP_WRITE;
          DACT_AROUND: head_o.kind = UOP_AROUND;
          DACT_ERROR:  head_o.kind = UOP_ERROR;
          default:     head_o.kind = UOP_NONE;
        endcase
      end
    end
  end

  assign head_valid_o = fill_first || !dop_empty;
  assign fill_pop     = issue_i && fill_first;
  assign dop_pop      = issue_i && !fill_first && !step_more;
  assign dop_done_o   = dop_pop;

  always_comb begin
    step_d = step_q;
    if (dop_pop) begin
      step_d = STEP_READOUT0;
    end else if (issue_i && !fill_first) begin
      step_d = hs_data_step_e'(step + 2'd1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_READOUT0;
    end else begin
      step_q <= step_d;
    end
  end

  // Credits bound the dop FIFO, and a waiting fill always has its older dops
  // still queued.
  `HS_ASSERT(dop_credit, dop_valid_i |-> 32'(dop_count) < DATA_QUEUE_DEPTH)
  `HS_ASSERT(issue_has_head, issue_i |-> head_valid_o)
  `HS_ASSERT(fill_waits_on_dops,
             !fill_empty && !fill_first |-> !dop_empty && (32'(fill_ahead) <= 32'(dop_count)))
  `HS_ASSERT(dop_pop_fill_ahead, dop_pop && !fill_empty |-> fill_ahead != '0)
  `HS_ASSERT_KNOWN(head_valid_known, head_valid_o)

endmodule
