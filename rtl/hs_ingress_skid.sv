// Two-place register slice with registered valid and ready

module hs_ingress_skid #(
    parameter int unsigned WIDTH      = 32,
    parameter bit          HELD_OFFER = 1'b1  // the producer keeps what it offers
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  `include "hs_assert.svh"

  logic main_valid_q;
  logic main_valid_d;
  logic skid_valid_q;
  logic skid_valid_d;
  logic [WIDTH-1:0] main_data_q;
  logic [WIDTH-1:0] main_data_d;
  logic [WIDTH-1:0] skid_data_q;
  logic [WIDTH-1:0] skid_data_d;
  logic in_fire;
  logic out_fire;

  assign in_ready_o = !skid_valid_q && enable_i;
  assign in_fire = in_valid_i && in_ready_o;
  assign out_fire = main_valid_q && out_ready_i;

  always_comb begin
    main_valid_d = main_valid_q;
    main_data_d  = main_data_q;
    skid_valid_d = skid_valid_q;
    skid_data_d  = skid_data_q;
    if (out_fire || !main_valid_q) begin
      if (skid_valid_q) begin
        main_valid_d = 1'b1;
        main_data_d  = skid_data_q;
        skid_valid_d = 1'b0;
      end else begin
        main_valid_d = in_fire;
        main_data_d  = in_data_i;
      end
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
    // An empty skid place takes the input in every cycle, so its data enable
    // waits for no handshake
    if (!skid_valid_q) begin
      skid_data_d = in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    main_data_q <= main_data_d;
    skid_data_q <= skid_data_d;
  end

  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  // Valid and payload stay until the handshake
  if (HELD_OFFER) begin : g_held
    `HS_ASSERT(in_held, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  end
  `HS_ASSERT(out_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `HS_ASSERT(skid_only_behind_main, skid_valid_q |-> main_valid_q)
  `HS_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `HS_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
