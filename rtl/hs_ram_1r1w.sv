// Two-port RAM wrapper, one read port and one write port
//
// Read data is registered and held until the next read, and a read and a
// write of one address in one cycle return the old contents. Simulation and
// lint builds use the behavioural model below. The synthesis build
// (HS_MACROS) places every array over 4,096 bits on a grid of ASAP7
// register-file macros, with the shape of least placed area; smaller arrays
// stay flip-flops.

module hs_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  `include "hs_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit TWO_PORT = 1'b1;

  `include "hs_ram_shapes.svh"

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_DEPTH = int'(SHAPES[SHAPE].depth);
    localparam int unsigned MACRO_WIDTH = int'(SHAPES[SHAPE].width);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [           ROW_W-1:0]                                   read_row;
    logic [           ROW_W-1:0]                                   write_row;
    logic [    MACRO_ADDR_W-1:0]                                   macro_raddr;
    logic [    MACRO_ADDR_W-1:0]                                   macro_waddr;
    logic [            ROWS-1:0]                                   row_re;
    logic [            ROWS-1:0]                                   row_we;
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
      assign read_row    = raddr_i[ADDR_W-1:MACRO_ADDR_W];
      assign write_row   = waddr_i[ADDR_W-1:MACRO_ADDR_W];
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign read_row    = '0;
      assign write_row   = '0;
      assign macro_raddr = MACRO_ADDR_W'(raddr_i);
      assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row_enable
      assign row_re[r] = re_i && (read_row == ROW_W'(r));
      assign row_we[r] = we_i && (write_row == ROW_W'(r));
    end

    assign tile_wdata = (COLS * MACRO_WIDTH)'(wdata_i);

    // Macro grid, every bit written
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (SHAPE)
          FAKEREGFILE_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (row_re[r]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata[r][c]),
                .wen_in   (row_we[r]),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata[c]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          FAKEREGFILE_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (row_re[r]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata[r][c]),
                .wen_in   (row_we[r]),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata[c]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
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
          row_sel_q[r] <= (re_i) && (read_row == ROW_W'(r));
        end
        hold_sel_q <= !(re_i);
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
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `HS_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))
  `HS_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `HS_ASSERT_KNOWN(we_known, we_i)

endmodule
