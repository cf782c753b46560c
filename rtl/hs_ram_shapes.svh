// ASAP7 RAM macro shapes and the choice of a grid, for the RAM wrappers

// Macro shapes: words, bits, LEF outline in nm, and whether the macro has a
// read port and a write port (register file) or one port for both.
// fakeregfile_128x64 is left out. Its M4 supply straps start 0.024 um from
// its pin edge, and in the slice's layout the router could not reach its
// pins cleanly, so 128-entry arrays are built from two 64x64 register files.
typedef struct packed {
  longint unsigned depth;
  longint unsigned width;
  longint unsigned x_nm;
  longint unsigned y_nm;
  bit              two_port;
} shape_t;

typedef enum logic [4:0] {
  FAKERAM7_64X21,
  FAKERAM7_64X25,
  FAKERAM7_64X28,
  FAKERAM7_64X256,
  FAKERAM7_128X64,
  FAKERAM7_256X32,
  FAKERAM7_256X34,
  FAKERAM7_256X256,
  FAKERAM7_2048X39,
  FAKERAM_32X46,
  FAKERAM_64X20,
  FAKERAM_64X22,
  FAKERAM_256X64,
  FAKERAM_256X128,
  FAKERAM_512X8,
  FAKEREGFILE_32X46,
  FAKEREGFILE_64X64,
  NUM_SHAPES
} shape_e;

localparam shape_t SHAPES[NUM_SHAPES] = '{
    '{64, 21, 5510, 11200, 1'b0},
    '{64, 25, 13110, 6000, 1'b0},
    '{64, 28, 14630, 6000, 1'b0},
    '{64, 256, 33250, 46800, 1'b0},
    '{128, 64, 16720, 21600, 1'b0},
    '{256, 32, 8360, 42000, 1'b0},
    '{256, 34, 8930, 42000, 1'b0},
    '{256, 256, 33250, 84000, 1'b0},
    '{2048, 39, 20330, 166600, 1'b0},
    '{32, 46, 6080, 11200, 1'b0},
    '{64, 20, 5320, 11200, 1'b0},
    '{64, 22, 5890, 11200, 1'b0},
    '{256, 64, 16720, 42000, 1'b0},
    '{256, 128, 16720, 84000, 1'b0},
    '{512, 8, 4180, 42000, 1'b0},
    '{32, 46, 6080, 16800, 1'b1},
    '{64, 64, 8360, 28000, 1'b1}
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

function automatic longint unsigned grid_cost(shape_e shape);
  longint unsigned outline;
  outline = (SHAPES[shape].x_nm + 2 * HALO_NM) * (SHAPES[shape].y_nm + 2 * HALO_NM);
  return tile_count(SHAPES[shape].depth, SHAPES[shape].width) * (outline + TILE_OVERHEAD_NM2);
endfunction

// Cheapest grid among the macros of one kind
function automatic shape_e best_shape(bit two_port);
  shape_e best;
  best = NUM_SHAPES;
  for (int unsigned i = 0; i < NUM_SHAPES; i++) begin
    if (SHAPES[i].two_port == two_port) begin
      if ((best == NUM_SHAPES) || (grid_cost(shape_e'(i)) < grid_cost(best))) begin
        best = shape_e'(i);
      end
    end
  end
  return best;
endfunction

localparam shape_e SHAPE = best_shape(TWO_PORT);

// An array of at least 1,024 bits that fills nine tenths of one macro is
// mapped as well. The predictor's 64 x 24 counter tables are the case: as
// flip-flops with their read muxes they would be ten times the area.
localparam longint unsigned BITS = longint'(DEPTH) * longint'(WIDTH);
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
