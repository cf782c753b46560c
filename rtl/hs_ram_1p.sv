// Single-port RAM wrapper
//
// Read data is registered and held until the next read. Simulation and lint
// builds use the behavioural model below. The synthesis build (HS_MACROS)
// places every array over 4,096 bits on a grid of ASAP7 one-port macros, tiled
// in depth and width, with the macro shape of least placed area
// (hs_ram_shapes.svh); smaller arrays stay flip-flops.

module hs_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  `include "hs_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit TWO_PORT = 1'b0;

  `include "hs_ram_shapes.svh"

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_DEPTH = int'(SHAPES[SHAPE].depth);
    localparam int unsigned MACRO_WIDTH = int'(SHAPES[SHAPE].width);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [           ROW_W-1:0]                                   row;
    logic [    MACRO_ADDR_W-1:0]                                   macro_addr;
    logic [            ROWS-1:0]                                   row_ce;
    logic [            COLS-1:0][MACRO_WIDTH-1:0]                  tile_wdata;
    logic [            ROWS-1:0][       COLS-1:0][MACRO_WIDTH-1:0] tile_rdata;
    logic [           WIDTH-1:0]                                   hold_q;
    logic [            COLS-1:0][MACRO_WIDTH-1:0]                  hold_data;
    logic [            COLS-1:0][MACRO_WIDTH-1:0]                  read_data;
    logic [COLS*MACRO_WIDTH-1:0]                                   read_flat;
    logic [            ROWS-1:0]                                   row_sel_q;
    logic                                                          hold_sel_q;
    logic                                                          unused_read_pad;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign row        = addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row        = '0;
      assign macro_addr = MACRO_ADDR_W'(addr_i);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row_ce
      assign row_ce[r] = req_i && (row == ROW_W'(r));
    end

    assign tile_wdata = (COLS * MACRO_WIDTH)'(wdata_i);

    // Macro grid
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (SHAPE)
          FAKERAM7_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM7_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM_32X46: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM_64X20: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM_64X22: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM_256X64: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM_256X128: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          FAKERAM_512X8: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          default:
          ;
        endcase
      end
    end

    // The macros define their output only in the cycle after a read, so the
    // wrapper keeps a copy to hold it until the next read. The output is one
    // AND-OR level over the rows and the copy, with one-hot selects.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_sel_q  <= '0;
        hold_sel_q <= 1'b1;
      end else begin
        for (int r = 0; r < ROWS; r++) begin
          row_sel_q[r] <= (req_i && !we_i) && (row == ROW_W'(r));
        end
        hold_sel_q <= !(req_i && !we_i);
      end
    end

    always_ff @(posedge clk_i) begin
      hold_q <= rdata_o;
    end

    assign hold_data = (COLS * MACRO_WIDTH)'(hold_q);

    always_comb begin
      for (int c = 0; c < COLS; c++) begin
        read_data[c] = {MACRO_WIDTH{hold_sel_q}} & hold_data[c];
        for (int r = 0; r < ROWS; r++) begin
          read_data[c] = read_data[c] | ({MACRO_WIDTH{row_sel_q[r]}} & tile_rdata[r][c]);
        end
      end
    end

    assign read_flat = read_data;
    assign rdata_o = read_flat[WIDTH-1:0];
    assign unused_read_pad = ^read_flat;

  end else begin : g_flops
    logic [WIDTH-1:0] mem_q        [DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic             unused_rst_n;

    assign unused_rst_n = rst_ni;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `HS_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < DEPTH))
  `HS_ASSERT_KNOWN(req_known, req_i)

endmodule
