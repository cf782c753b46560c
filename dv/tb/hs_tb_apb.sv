// APB4 requester with blocking read and write tasks
module hs_tb_apb
  import hs_pkg::*;
  import hs_tb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [  APB_ADDR_W-1:0] paddr_o,
    output logic [  APB_DATA_W-1:0] pwdata_o,
    output logic [APB_DATA_W/8-1:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic                    pready_i,
    input  logic [  APB_DATA_W-1:0] prdata_i,
    input  logic                    pslverr_i
);

  bit busy;
  longint cycle;

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  task automatic transfer(input bit write, input bit [APB_ADDR_W-1:0] addr,
                          input bit [APB_DATA_W-1:0] wdata, output bit [APB_DATA_W-1:0] rdata,
                          output bit error, input bit [APB_DATA_W/8-1:0] strb = '1);
    while (busy) @(posedge clk_i);
    busy = 1;
    @(negedge clk_i);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = wdata;
    pstrb_o   = write ? strb : '0;
    @(negedge clk_i);
    penable_o = 1'b1;
    do @(posedge clk_i); while (!pready_i);
    rdata = prdata_i;
    error = pslverr_i;
    @(negedge clk_i);
    psel_o    = 1'b0;
    penable_o = 1'b0;
    busy = 0;
  endtask

  // A run of transfers with no idle cycle between them: each setup phase
  // follows the previous access phase at once, with PSEL kept high
  task automatic transfers(ref hs_apb_xfer_t xfers[$]);
    while (busy) @(posedge clk_i);
    busy = 1;
    @(negedge clk_i);
    foreach (xfers[i]) begin
      psel_o    = 1'b1;
      penable_o = 1'b0;
      pwrite_o  = xfers[i].write;
      paddr_o   = APB_ADDR_W'(xfers[i].addr);
      pwdata_o  = xfers[i].wdata;
      pstrb_o   = xfers[i].write ? xfers[i].strb : '0;
      @(negedge clk_i);
      penable_o = 1'b1;
      do @(posedge clk_i); while (!pready_i);
      xfers[i].rdata = prdata_i;
      xfers[i].error = pslverr_i;
      xfers[i].done  = cycle;
      @(negedge clk_i);
    end
    psel_o    = 1'b0;
    penable_o = 1'b0;
    busy = 0;
  endtask

  task automatic write(input bit [APB_ADDR_W-1:0] addr, input bit [APB_DATA_W-1:0] data);
    bit [APB_DATA_W-1:0] unused;
    bit error;
    transfer(1'b1, addr, data, unused, error);
    if (error) begin
      hs_tb_pkg::protocol_errors++;
      $error("apb: write of %h to %h answered PSLVERR", data, addr);
    end
  endtask

  task automatic read(input bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data);
    bit error;
    transfer(1'b0, addr, '0, data, error);
    if (error) begin
      hs_tb_pkg::protocol_errors++;
      $error("apb: read of %h answered PSLVERR", addr);
    end
  endtask

endmodule
