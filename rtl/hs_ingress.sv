// AXI5 subordinate: skid buffers on AR, AW and W, the read and write trackers,
// and the arbitration of their requests into the two tag bank queues. Each bank
// queue has a register slice of its own, and a read and a write that want the
// same bank in one cycle take turns.

module hs_ingress
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,  // initialisation walk done

    // AXI5 subordinate
    input  logic     [  S_ID_W-1:0] s_awid_i,
    input  hs_addr_t                s_awaddr_i,
    input  logic     [         7:0] s_awlen_i,
    input  logic     [         2:0] s_awsize_i,
    input  logic     [         1:0] s_awburst_i,
    input  logic                    s_awlock_i,
    input  logic     [         3:0] s_awcache_i,
    input  logic     [         2:0] s_awprot_i,
    input  logic     [         5:0] s_awatop_i,
    input  logic     [S_USER_W-1:0] s_awuser_i,
    input  logic                    s_awvalid_i,
    output logic                    s_awready_o,
    input  hs_data_t                s_wdata_i,
    input  hs_strb_t                s_wstrb_i,
    input  logic                    s_wlast_i,
    input  logic                    s_wvalid_i,
    output logic                    s_wready_o,
    output logic     [  S_ID_W-1:0] s_bid_o,
    output logic     [         1:0] s_bresp_o,
    output logic                    s_bvalid_o,
    input  logic                    s_bready_i,
    input  logic     [  S_ID_W-1:0] s_arid_i,
    input  hs_addr_t                s_araddr_i,
    input  logic     [         7:0] s_arlen_i,
    input  logic     [         2:0] s_arsize_i,
    input  logic     [         1:0] s_arburst_i,
    input  logic                    s_arlock_i,
    input  logic     [         3:0] s_arcache_i,
    input  logic     [         2:0] s_arprot_i,
    input  logic     [S_USER_W-1:0] s_aruser_i,
    input  logic                    s_arvalid_i,
    output logic                    s_arready_o,
    output logic     [  S_ID_W-1:0] s_rid_o,
    output hs_data_t                s_rdata_o,
    output logic     [         1:0] s_rresp_o,
    output logic                    s_rlast_o,
    output logic                    s_rvalid_o,
    input  logic                    s_rready_i,

    // Per-bank request queues of the tag pipeline
    output logic [NUM_TAG_BANKS-1:0] req_valid_o,
    output hs_req_t [NUM_TAG_BANKS-1:0] req_o,
    input logic [NUM_TAG_BANKS-1:0] req_ready_i,

    // Write responses: tag banks, data array, MSHR file
    input logic [BRESP_SOURCES-1:0] bresp_valid_i,
    input hs_bresp_t [BRESP_SOURCES-1:0] bresp_i,

    // WDB read port, data two cycles after the request
    input  logic         wdb_rd_valid_i,
    input  hs_wdb_rd_t   wdb_rd_i,
    output hs_wdb_data_t wdb_rd_data_o,

    // RDB write port
    input logic       rdb_wr_valid_i,
    input hs_rdb_wr_t rdb_wr_i
);

  `include "hs_assert.svh"

  import hs_ingress_pkg::*;

  // Attributes we do not act on. Exclusive accesses are answered OKAY, which
  // tells the requester that the exclusive failed.
  logic unused_attributes;
  assign unused_attributes = ^{s_awlock_i, s_awcache_i, s_awprot_i, s_arlock_i, s_arcache_i,
                               s_arprot_i};

  // The port readies follow open_i one cycle late. It comes from the tag
  // pipeline and the stealing controller, and a register here keeps every
  // ready one gate from a register of this unit.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_i;
    end
  end

  // Address and data skid buffers, closed until the initialisation walk ends.
  // The AR burst is decoded in front of its skid buffer, so the read tracker's
  // allocation starts from registers.
  hs_ar_t ar_in;
  hs_ar_t ar;
  hs_ax_t aw_in;
  hs_ax_t aw;
  hs_w_t  w_in;
  hs_w_t  w;
  logic   ar_valid;
  logic   ar_ready;
  logic   aw_valid;
  logic   aw_ready;
  logic   w_valid;
  logic   w_ready;

  always_comb begin
    ar_in.ax.id = s_arid_i;
    ar_in.ax.addr = s_araddr_i;
    ar_in.ax.len = s_arlen_i;
    ar_in.ax.size = s_arsize_i;
    ar_in.ax.burst = hs_burst_e'(s_arburst_i);
    ar_in.ax.atop = '0;
    ar_in.ax.user = s_aruser_i;
    ar_in.info =
        burst_decode(s_araddr_i[OFFSET_W-1:0], s_arlen_i, s_arsize_i, hs_burst_e'(s_arburst_i));
    aw_in.id = s_awid_i;
    aw_in.addr = s_awaddr_i;
    aw_in.len = s_awlen_i;
    aw_in.size = s_awsize_i;
    aw_in.burst = hs_burst_e'(s_awburst_i);
    aw_in.atop = s_awatop_i;
    aw_in.user = s_awuser_i;
    w_in.data = s_wdata_i;
    w_in.strb = s_wstrb_i;
    w_in.last = s_wlast_i;
  end

  hs_ingress_skid #(
      .WIDTH($bits(hs_ar_t))
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (open_q),
      .in_valid_i (s_arvalid_i),
      .in_ready_o (s_arready_o),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_ready),
      .out_data_o (ar)
  );

  hs_ingress_skid #(
      .WIDTH($bits(hs_ax_t))
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (open_q),
      .in_valid_i (s_awvalid_i),
      .in_ready_o (s_awready_o),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_ready),
      .out_data_o (aw)
  );

  hs_ingress_skid #(
      .WIDTH($bits(hs_w_t))
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (open_q),
      .in_valid_i (s_wvalid_i),
      .in_ready_o (s_wready_o),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(w_ready),
      .out_data_o (w)
  );

  // Read and write trackers
  logic atom_valid;
  logic atom_ready;
  hs_rdb_row_t atom_row;
  logic atom_take;
  hs_atom_rsp_t atom;
  logic rd_push_valid;
  logic [TAG_BANK_W-1:0] rd_push_bank;
  hs_req_t rd_push_req;
  logic rd_push_grant;
  logic wr_push_valid;
  logic [TAG_BANK_W-1:0] wr_push_bank;
  hs_req_t wr_push_req;
  logic wr_push_grant;

  hs_ingress_rd u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ar_valid_i    (ar_valid),
      .ar_ready_o    (ar_ready),
      .ar_i          (ar),
      .atom_valid_i  (atom_valid),
      .atom_ready_o  (atom_ready),
      .atom_row_o    (atom_row),
      .atom_take_i   (atom_take),
      .atom_i        (atom),
      .push_valid_o  (rd_push_valid),
      .push_bank_o   (rd_push_bank),
      .push_req_o    (rd_push_req),
      .push_grant_i  (rd_push_grant),
      .rdb_wr_valid_i(rdb_wr_valid_i),
      .rdb_wr_i      (rdb_wr_i),
      .s_rid_o       (s_rid_o),
      .s_rdata_o     (s_rdata_o),
      .s_rresp_o     (s_rresp_o),
      .s_rlast_o     (s_rlast_o),
      .s_rvalid_o    (s_rvalid_o),
      .s_rready_i    (s_rready_i)
  );

  hs_ingress_wr u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aw_valid_i    (aw_valid),
      .aw_ready_o    (aw_ready),
      .aw_i          (aw),
      .w_valid_i     (w_valid),
      .w_ready_o     (w_ready),
      .w_i           (w),
      .atom_valid_o  (atom_valid),
      .atom_ready_i  (atom_ready),
      .atom_row_i    (atom_row),
      .atom_take_o   (atom_take),
      .atom_o        (atom),
      .push_valid_o  (wr_push_valid),
      .push_bank_o   (wr_push_bank),
      .push_req_o    (wr_push_req),
      .push_grant_i  (wr_push_grant),
      .bresp_valid_i (bresp_valid_i),
      .bresp_i       (bresp_i),
      .wdb_rd_valid_i(wdb_rd_valid_i),
      .wdb_rd_i      (wdb_rd_i),
      .wdb_rd_data_o (wdb_rd_data_o),
      .s_bid_o       (s_bid_o),
      .s_bresp_o     (s_bresp_o),
      .s_bvalid_o    (s_bvalid_o),
      .s_bready_i    (s_bready_i)
  );

  // Bank queues
  logic [NUM_TAG_BANKS-1:0] bank_ready;
  logic [NUM_TAG_BANKS-1:0] bank_valid;
  hs_req_t [NUM_TAG_BANKS-1:0] bank_req;
  logic [NUM_TAG_BANKS-1:0] rd_wants;
  logic [NUM_TAG_BANKS-1:0] wr_wants;
  logic [NUM_TAG_BANKS-1:0] write_first_q;
  logic [NUM_TAG_BANKS-1:0] write_first_d;

  always_comb begin
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      rd_wants[b] = rd_push_valid && (32'(rd_push_bank) == b);
      wr_wants[b] = wr_push_valid && (32'(wr_push_bank) == b);
    end
  end

  // The grant looks only at the other side's request, never at its own
  assign rd_push_grant = bank_ready[rd_push_bank] &&
      !(wr_wants[rd_push_bank] && write_first_q[rd_push_bank]);
  assign wr_push_grant = bank_ready[wr_push_bank] &&
      !(rd_wants[wr_push_bank] && !write_first_q[wr_push_bank]);

  always_comb begin
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      bank_valid[b] = 1'b0;
      bank_req[b]   = rd_push_req;
      if (rd_wants[b] && rd_push_grant) begin
        bank_valid[b] = 1'b1;
      end else if (wr_wants[b] && wr_push_grant) begin
        bank_valid[b] = 1'b1;
        bank_req[b]   = wr_push_req;
      end
    end
  end

  // The loser of a contested cycle goes first next time
  assign write_first_d = write_first_q ^ (rd_wants & wr_wants & bank_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= '0;
    end else begin
      write_first_q <= write_first_d;
    end
  end

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank
    hs_ingress_skid #(
        .WIDTH($bits(hs_req_t))
    ) u_req_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (1'b1),
        .in_valid_i (bank_valid[b]),
        .in_ready_o (bank_ready[b]),
        .in_data_i  (bank_req[b]),
        .out_valid_o(req_valid_o[b]),
        .out_ready_i(req_ready_i[b]),
        .out_data_o (req_o[b])
    );
  end

`ifndef HS_NO_ASSERT
  // A request that loses a contest for a ready bank wins the next one
  logic read_lost;
  logic write_lost;
  logic read_pushes;
  logic write_pushes;
  assign read_pushes = rd_push_valid && rd_push_grant;
  assign write_pushes = wr_push_valid && wr_push_grant;
  assign read_lost = rd_push_valid && bank_ready[rd_push_bank] && !rd_push_grant;
  assign write_lost = wr_push_valid && bank_ready[wr_push_bank] && !wr_push_grant;

  `HS_ASSERT(read_loses_once, read_lost |=> !read_lost)
  `HS_ASSERT(write_loses_once, write_lost |=> !write_lost)
  `HS_ASSERT(closed_ar, !open_q |-> !s_arready_o)
  `HS_ASSERT(closed_aw, !open_q |-> !s_awready_o)
  `HS_ASSERT(closed_w, !open_q |-> !s_wready_o)
  `HS_ASSERT(open_one_late, open_q == $past(open_i))
  `HS_ASSERT(one_push_per_bank, !(read_pushes && write_pushes && (rd_push_bank == wr_push_bank)))

`endif

endmodule
