// Proof harness for the B channel of hs_ingress_wr: every write's B in time

module hs_fv_ingress
  import hs_pkg::*;
  import hs_ingress_pkg::*;
#(
    parameter int unsigned READY_LOW = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            aw_valid_i,
    input hs_ax_t                          aw_i,
    input logic                            w_valid_i,
    input hs_w_t                           w_i,
    input logic                            atom_ready_i,
    input hs_rdb_row_t                     atom_row_i,
    input logic                            push_grant_i,
    input logic        [BRESP_SOURCES-1:0] bresp_valid_i,
    input hs_bresp_t   [BRESP_SOURCES-1:0] bresp_i,
    input logic                            s_bready_i
);

  // At most NUM_WSLOTS other responses leave the port ahead of a B, and each
  // may be held for up to READY_LOW cycles.
  localparam int unsigned B_BOUND = 1 + (NUM_WSLOTS + 1) * (READY_LOW + 1);
  localparam int unsigned AGE_W = 6;

  // Device under test
  logic                          aw_ready;
  logic                          w_ready;
  logic                          atom_valid;
  logic                          atom_take;
  hs_atom_rsp_t                  atom;
  logic                          push_valid;
  logic         [TAG_BANK_W-1:0] push_bank;
  hs_req_t                       push_req;
  hs_wdb_data_t                  wdb_rd_data;
  logic         [    S_ID_W-1:0] s_bid;
  logic         [           1:0] s_bresp;
  logic                          s_bvalid;

  hs_ingress_wr u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aw_valid_i    (aw_valid_i),
      .aw_ready_o    (aw_ready),
      .aw_i          (aw_i),
      .w_valid_i     (w_valid_i),
      .w_ready_o     (w_ready),
      .w_i           (w_i),
      .atom_valid_o  (atom_valid),
      .atom_ready_i  (atom_ready_i),
      .atom_row_i    (atom_row_i),
      .atom_take_o   (atom_take),
      .atom_o        (atom),
      .push_valid_o  (push_valid),
      .push_bank_o   (push_bank),
      .push_req_o    (push_req),
      .push_grant_i  (push_grant_i),
      .bresp_valid_i (bresp_valid_i),
      .bresp_i       (bresp_i),
      .wdb_rd_valid_i(1'b0),
      .wdb_rd_i      ('0),
      .wdb_rd_data_o (wdb_rd_data),
      .s_bid_o       (s_bid),
      .s_bresp_o     (s_bresp),
      .s_bvalid_o    (s_bvalid),
      .s_bready_i    (s_bready_i)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Requester: BREADY low for at most READY_LOW cycles in a row
  logic [3:0] b_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_stall_q <= '0;
    end else begin
      b_stall_q <= (s_bvalid && !s_bready_i) ? b_stall_q + 1'b1 : '0;
    end
  end

  // Environment
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end

    assume (32'(b_stall_q) <= READY_LOW);

    // The tag banks, data array and MSHR file answer each pushed write once,
    // one source per slot
    for (int unsigned p = 0; p < BRESP_SOURCES; p++) begin
      if (bresp_valid_i[p]) begin
        assume (!u_dut.free_q[bresp_i[p].slot] && u_dut.pushed_q[bresp_i[p].slot]
                && !u_dut.done_q[bresp_i[p].slot]);
        for (int unsigned q = p + 1; q < BRESP_SOURCES; q++) begin
          if (bresp_valid_i[q]) begin
            assume (bresp_i[p].slot != bresp_i[q].slot);
          end
        end
      end
    end
  end

  // Age of every slot from the cycle it became ready for B, that is, its
  // response is in and its same-ID predecessor has been picked
  logic [NUM_WSLOTS-1:0]            eligible;
  logic [NUM_WSLOTS-1:0][AGE_W-1:0] eligible_age_q;

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age);
    return age + AGE_W'(age != '1);
  endfunction

  assign eligible = ~u_dut.free_q & u_dut.done_q & ~u_dut.wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_age_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_WSLOTS; s++) begin
        eligible_age_q[s] <= eligible[s] ? older(eligible_age_q[s]) : AGE_W'(1);
      end
    end
  end

  // The ages of picked responses travel through a copy of the B buffer's two
  // places, moved by the buffer's own controls
  logic             pick;
  logic [AGE_W-1:0] pick_age;
  logic             out_fire;
  logic [AGE_W-1:0] main_age_q;
  logic [AGE_W-1:0] skid_age_q;

  assign pick     = u_dut.b_fire;
  assign pick_age = older(eligible_age_q[u_dut.b_pick_index]);
  assign out_fire = s_bvalid && s_bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_age_q <= '0;
      skid_age_q <= '0;
    end else begin
      if (out_fire || !u_dut.u_b_skid.main_valid_q) begin
        main_age_q <= u_dut.u_b_skid.skid_valid_q ? older(skid_age_q) : pick_age;
      end else begin
        main_age_q <= older(main_age_q);
      end
      skid_age_q <= u_dut.u_b_skid.skid_valid_q ? older(skid_age_q) : pick_age;
    end
  end

  // Helper invariants
  buffer_filled_in_order :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_b_skid.skid_valid_q
                   || u_dut.u_b_skid.main_valid_q);

  for (genvar s = 0; s < NUM_WSLOTS; s++) begin : g_slot
    eligible_bound :
    assert property (@(posedge clk_i) !rst_ni || !eligible[s]
                     || (32'(eligible_age_q[s]) <= B_BOUND));
  end

  // Every B leaves within the budget
  b_bound :
  assert property (@(posedge clk_i) !rst_ni || !s_bvalid || (32'(main_age_q) <= B_BOUND));

  // Reachability
  b_late_reached :
  cover property (@(posedge clk_i) rst_ni && out_fire && (32'(main_age_q) >= B_BOUND - 1));

endmodule
