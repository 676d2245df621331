module ery_tb_apb_bfm
  import ery_pkg::*;
  import ery_tb_pkg::*;
(
  input  logic                 clk_i,
  output logic                 psel_o,
  output logic                 penable_o,
  output logic                 pwrite_o,
  output logic [15:0]          paddr_o,
  output logic [WordWidth-1:0] pwdata_o,
  output logic [3:0]           pstrb_o,
  output logic [2:0]           pprot_o,
  input  logic [WordWidth-1:0] prdata_i,
  input  logic                 pready_i,
  input  logic                 pslverr_i
);

  localparam int unsigned WaitLimit = 5000;

  bit busy;
  bit start_now;
  longint unsigned last_done;
  int unsigned accesses;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // one access at a time, run by the bus process below
  bit request;
  bit done;
  bit req_write;
  logic [15:0] req_addr;
  logic [31:0] req_data;
  logic [3:0] req_strb;
  logic [2:0] req_prot;
  logic [31:0] resp_data;
  bit resp_error;

  initial begin
    int unsigned waited;
    forever begin
      wait (request);

      // start_now drives the setup phase from the current clock edge
      if (!start_now) @(posedge clk_i);
      start_now = 1'b0;
      psel_o <= 1'b1;
      penable_o <= 1'b0;
      pwrite_o <= req_write;
      paddr_o <= req_addr;
      pwdata_o <= req_write ? req_data : '0;
      pstrb_o <= req_write ? req_strb : '0;
      pprot_o <= req_prot;
      @(posedge clk_i);
      penable_o <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk_i);
        waited++;
      end while (!pready_i && waited < WaitLimit);
      if (!pready_i) tb_fail($sformatf("apb: no pready for %04h", req_addr));
      resp_data = prdata_i;
      resp_error = pslverr_i;
      last_done = clk_count;
      psel_o <= 1'b0;
      penable_o <= 1'b0;
      accesses++;
      done = 1'b1;
      wait (!request);
      done = 1'b0;
    end
  end

  task automatic access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, input logic [2:0] prot,
                        output logic [31:0] rdata, output bit error);
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    req_write = write;
    req_addr = addr;
    req_data = data;
    req_strb = strb;
    req_prot = prot;
    request = 1'b1;
    wait (done);
    rdata = resp_data;
    error = resp_error;
    request = 1'b0;
    wait (!done);
    busy = 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit error);
    logic [31:0] rdata;
    access(1'b1, addr, data, 4'hF, 3'b001, rdata, error);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit error);
    access(1'b0, addr, '0, 4'h0, 3'b001, data, error);
  endtask

endmodule
