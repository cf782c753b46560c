// RAM wrapper test: every macro grid against a plain model of the wrapper

module ram_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned CYCLES = 4000,
    parameter bit TWO_PORT = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output logic done_o
);
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // The single-port wrapper uses re and raddr as req and addr
  logic              re;
  logic              we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model_mem     [DEPTH];
  bit                model_written [DEPTH];
  logic [ WIDTH-1:0] model_rdata;
  bit                model_valid;

  if (TWO_PORT) begin : g_1r1w
    hs_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );
  end else begin : g_1p
    hs_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (re),
        .we_i   (we),
        .addr_i (raddr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'(($urandom_range(1) != 0) ? $urandom_range(DEPTH - 1) : $urandom_range(3));
  endfunction

  initial begin
    errors_o    = 0;
    done_o      = 1'b0;
    model_valid = 1'b0;
    re          = 1'b0;
    we          = 1'b0;
    raddr       = '0;
    waddr       = '0;
    wdata       = '0;
    @(posedge rst_ni);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (model_valid && rdata !== model_rdata) begin
        if (errors_o < 5) $error("%m: cycle %0d read %h, expected %h", cycle, rdata, model_rdata);
        errors_o++;
      end
      re = TWO_PORT ? ($urandom_range(2) != 0) : ($urandom_range(3) != 0);
      we = ($urandom_range(1) != 0);
      raddr = random_addr();
      if (TWO_PORT) waddr = random_addr();
      else waddr = raddr;
      wdata = random_word();
      @(posedge clk_i);
      // One port reads or writes, two ports may do both
      if (re && (TWO_PORT || !we)) begin
        model_rdata = model_mem[raddr];
        model_valid = model_written[raddr];
      end
      if (we && (TWO_PORT || re)) begin
        model_mem[waddr]     = wdata;
        model_written[waddr] = 1'b1;
      end
    end
    done_o = 1'b1;
  end
endmodule

module tb;
  localparam int unsigned NUM_1P = 9;
  localparam int unsigned NUM_1R1W = 6;
  localparam int unsigned DEPTH_1P[NUM_1P] = '{640, 64, 128, 512, 32, 2048, 1024, 16384, 1024};
  localparam int unsigned WIDTH_1P[NUM_1P] = '{98, 24, 688, 24, 480, 288, 640, 288, 3};
  localparam int unsigned DEPTH_1R1W[NUM_1R1W] = '{128, 128, 32, 1024, 128, 16};
  localparam int unsigned WIDTH_1R1W[NUM_1R1W] = '{53, 256, 288, 96, 96, 8};

  logic clk;
  logic rst_n;
  int   errors    [NUM_1P + NUM_1R1W];
  logic [NUM_1P + NUM_1R1W-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  for (genvar i = 0; i < NUM_1P; i++) begin : g_1p
    ram_check #(
        .DEPTH(DEPTH_1P[i]),
        .WIDTH(WIDTH_1P[i])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .errors_o(errors[i]),
        .done_o  (done[i])
    );
  end

  for (genvar i = 0; i < NUM_1R1W; i++) begin : g_1r1w
    ram_check #(
        .DEPTH(DEPTH_1R1W[i]),
        .WIDTH(WIDTH_1R1W[i]),
        .TWO_PORT(1'b1)
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .errors_o(errors[NUM_1P+i]),
        .done_o  (done[NUM_1P+i])
    );
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d mismatches", total);
    $finish;
  end
endmodule
