module tb_lib_fifo;

  localparam int unsigned Width = 40;
  localparam int unsigned Depth = 8;

  logic                    wclk;
  logic                    wrst_n;
  logic                    wvalid;
  logic                    wready;
  logic        [Width-1:0] wdata;
  logic                    rclk;
  logic                    rrst_n;
  logic                    rvalid;
  logic                    rready;
  logic        [Width-1:0] rdata;

  int unsigned             whalf;
  int unsigned             rhalf;
  int unsigned             write_load;
  int unsigned             read_load;
  bit                      traffic;

  logic        [Width-1:0] queue      [$];
  int                      errors;
  int                      pushed;
  int                      popped;
  int unsigned             max_fill;
  int unsigned             seed;

  ery_async_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .wclk_i  (wclk),
      .wrst_ni (wrst_n),
      .wvalid_i(wvalid),
      .wready_o(wready),
      .wdata_i (wdata),
      .rclk_i  (rclk),
      .rrst_ni (rrst_n),
      .rvalid_o(rvalid),
      .rready_i(rready),
      .rdata_o (rdata)
  );

  initial begin
    wclk = 1'b0;
    #1;
    forever begin
      repeat (whalf) #1;
      wclk = ~wclk;
    end
  end

  initial begin
    rclk = 1'b0;
    #4;
    forever begin
      repeat (rhalf) #1;
      rclk = ~rclk;
    end
  end

  function automatic logic [Width-1:0] random_word();
    return {8'($urandom()), $urandom()};
  endfunction

  // producer: holds each word until it is taken
  always @(posedge wclk) begin
    if (wvalid && wready) begin
      queue.push_back(wdata);
      pushed++;
      if (queue.size() > max_fill) max_fill = queue.size();
      if (queue.size() > Depth) begin
        errors++;
        $display("FAIL more than %0d words accepted at %0t", Depth, $time);
      end
    end
    if (!(wvalid && !wready)) begin
      wvalid <= traffic && ($urandom_range(99) < write_load);
      wdata  <= random_word();
    end
  end

  // consumer
  always @(posedge rclk) begin
    if (rvalid && rready) begin
      if (queue.size() == 0) begin
        errors++;
        $display("FAIL word %h read from an empty fifo at %0t", rdata, $time);
      end else begin
        if (rdata !== queue[0]) begin
          errors++;
          $display("FAIL read %h expected %h at %0t", rdata, queue[0], $time);
        end
        void'(queue.pop_front());
      end
      popped++;
    end
    rready <= traffic && ($urandom_range(99) < read_load);
  end

  task automatic phase(input int unsigned write_half, input int unsigned read_half,
                       input int unsigned wload, input int unsigned rload,
                       input int unsigned duration);
    int start_count;
    whalf = write_half;
    rhalf = read_half;
    write_load = wload;
    read_load = rload;
    start_count = popped;
    traffic = 1'b1;
    repeat (duration) #1;
    if (popped - start_count < 50) begin
      errors++;
      $display("FAIL only %0d words passed in a phase", popped - start_count);
    end
  endtask

  task automatic drain();
    read_load  = 100;
    write_load = 0;
    #(5000);
    if (queue.size() != 0) begin
      errors++;
      $display("FAIL %0d words left behind", queue.size());
    end
  endtask

  // either reset alone in mid-traffic empties both sides
  task automatic reset_side(input bit write_side, input int unsigned length);
    if (write_side) wrst_n = 1'b0;
    else rrst_n = 1'b0;
    // a word taken on the clock edge of the reset itself is lost too
    #1;
    queue.delete();
    repeat (length) begin
      #1;
      if (wready || rvalid) begin
        errors++;
        $display("FAIL transfer offered in reset at %0t", $time);
      end
    end
    wrst_n = 1'b1;
    rrst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    pushed = 0;
    popped = 0;
    max_fill = 0;
    traffic = 1'b0;
    whalf = 3;
    rhalf = 7;
    wvalid = 1'b0;
    wdata = '0;
    rready = 1'b0;
    // a falling edge on both resets, so every flop resets whatever its start value
    wrst_n = 1'b1;
    rrst_n = 1'b1;
    #1;
    wrst_n = 1'b0;
    rrst_n = 1'b0;
    #50;
    wrst_n = 1'b1;
    #37;
    rrst_n = 1'b1;

    phase(3, 8, 80, 60, 20000);
    phase(9, 4, 70, 90, 20000);
    phase(5, 5, 50, 50, 20000);
    phase(5, 6, 100, 100, 20000);
    phase(4, 11, 100, 30, 20000);

    reset_side(1'b1, 23);
    phase(4, 9, 60, 70, 20000);
    reset_side(1'b0, 41);
    phase(7, 3, 90, 40, 20000);
    reset_side(1'b1, 5);
    #7;
    reset_side(1'b0, 3);
    phase(6, 5, 90, 90, 20000);
    drain();

    if (max_fill != Depth) begin
      errors++;
      $display("FAIL fifo never filled, most was %0d", max_fill);
    end
    $display("%0d words in, %0d out, %0d errors", pushed, popped, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("fifo: %0d errors", errors);
    $finish;
  end

endmodule
