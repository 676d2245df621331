// The including bench declares MarchAddrWidth, the mt_* signals, fail() and next_clock().

task automatic march_begin();
  int unsigned waited;
  next_clock();
  mt_req = 1'b1;
  waited = 0;
  while (!mt_gnt) begin
    next_clock();
    waited++;
    if (waited > 16) begin
      fail("march grant not given");
      return;
    end
  end
endtask

task automatic march_end();
  next_clock();
  mt_req = 1'b0;
  mt_access = 1'b0;
endtask

task automatic march_read(input logic [MarchAddrWidth-1:0] addr, output logic [71:0] data);
  next_clock();
  mt_access = 1'b1;
  mt_we = 1'b0;
  mt_addr = addr;
  next_clock();
  mt_access = 1'b0;
  #1;
  data = mt_rdata;
endtask

task automatic march_write(input logic [MarchAddrWidth-1:0] addr, input logic [71:0] data);
  next_clock();
  mt_access = 1'b1;
  mt_we = 1'b1;
  mt_addr = addr;
  mt_wdata = data;
  next_clock();
  mt_access = 1'b0;
  mt_we = 1'b0;
endtask
