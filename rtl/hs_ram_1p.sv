// Single-port RAM wrapper
//
// Read data is registered and held until the next read. Simulation and lint
// builds use the behavioural model below. The synthesis build (HS_MACROS)
// places every array over 4,096 bits on a grid of ASAP7 one-port macros, tiled
// in depth and width, with the macro shape of least placed area taken from the
// table below; smaller arrays stay flip-flops.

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
  localparam longint unsigned BITS = longint'(DEPTH) * longint'(WIDTH);

  // Macro shapes: words, bits and LEF outline in nm
  typedef struct packed {
    longint unsigned depth;
    longint unsigned width;
    longint unsigned x_nm;
    longint unsigned y_nm;
  } shape_t;

  localparam int unsigned NUM_SHAPES = 15;
  localparam shape_t SHAPES[NUM_SHAPES] = '{
      '{64, 21, 5510, 11200},  // fakeram7_64x21
      '{64, 25, 13110, 6000},  // fakeram7_64x25
      '{64, 28, 14630, 6000},  // fakeram7_64x28
      '{64, 256, 33250, 46800},  // fakeram7_64x256
      '{128, 64, 16720, 21600},  // fakeram7_128x64
      '{256, 32, 8360, 42000},  // fakeram7_256x32
      '{256, 34, 8930, 42000},  // fakeram7_256x34
      '{256, 256, 33250, 84000},  // fakeram7_256x256
      '{2048, 39, 20330, 166600},  // fakeram7_2048x39
      '{32, 46, 6080, 11200},  // fakeram_32x46
      '{64, 20, 5320, 11200},  // fakeram_64x20
      '{64, 22, 5890, 11200},  // fakeram_64x22
      '{256, 64, 16720, 42000},  // fakeram_256x64
      '{256, 128, 16720, 84000},  // fakeram_256x128
      '{512, 8, 4180, 42000}  // fakeram_512x8
  };

  // A macro costs its outline with the 2 um placement halo on every side,
  // plus 100 square um for its share of the read mux and wiring, so that
  // grids of many small macros lose against a few large ones.
  localparam longint unsigned HALO_NM = 2000;
  localparam longint unsigned TILE_OVERHEAD_NM2 = 64'd100_000_000;

  function automatic longint unsigned tile_count(longint unsigned depth, longint unsigned width);
    longint unsigned rows;
    longint unsigned cols;
    rows = (longint'(DEPTH) + depth - 1) / depth;
    cols = (longint'(WIDTH) + width - 1) / width;
    return rows * cols;
  endfunction

  function automatic longint unsigned grid_cost(shape_t shape);
    longint unsigned outline;
    outline = (shape.x_nm + 2 * HALO_NM) * (shape.y_nm + 2 * HALO_NM);
    return tile_count(shape.depth, shape.width) * (outline + TILE_OVERHEAD_NM2);
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best;
    best = 0;
    for (int unsigned i = 1; i < NUM_SHAPES; i++) begin
      if (grid_cost(SHAPES[i]) < grid_cost(SHAPES[best])) best = i;
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();

  // An array of at least 1,024 bits that fills nine tenths of one macro is
  // mapped as well. The predictor's 64 x 24 counter tables are the case: as
  // flip-flops with their read muxes they would be ten times the area.
  localparam longint unsigned SHAPE_BITS = SHAPES[SHAPE].depth * SHAPES[SHAPE].width;
  localparam bit LARGE = BITS > 4096;
  localparam bit ONE_TILE = tile_count(SHAPES[SHAPE].depth, SHAPES[SHAPE].width) == 1;
  localparam bit FILLS_ONE = (BITS >= 1024) && ONE_TILE && (10 * BITS >= 9 * SHAPE_BITS);

`ifdef HS_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS && (LARGE || FILLS_ONE);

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
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          8: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          10: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          11: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          12: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          13: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[c]),
                .rd_out (tile_rdata[r][c])
            );
          end
          14: begin : g_512x8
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
