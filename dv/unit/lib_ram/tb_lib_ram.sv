module tb_lib_ram;

  localparam int NumSp = 8;
  localparam int Num1r1w = 7;

  int unsigned cycles;
  logic [NumSp-1:0] sp_done;
  logic [Num1r1w-1:0] tp_done;
  int sp_errors[NumSp];
  int tp_errors[Num1r1w];

  // shapes of the design and a few odd ones for the generic tiling
  lib_ram_sp_check #(
      .Depth(226),
      .DataWidth(32),
      .Stream(1)
  ) u_sp_image (
      .done_o  (sp_done[0]),
      .errors_o(sp_errors[0])
  );
  lib_ram_sp_check #(
      .Depth(4096),
      .DataWidth(64),
      .Stream(2)
  ) u_sp_ring (
      .done_o  (sp_done[1]),
      .errors_o(sp_errors[1])
  );
  lib_ram_sp_check #(
      .Depth(512),
      .DataWidth(64),
      .Stream(3)
  ) u_sp_tracker (
      .done_o  (sp_done[2]),
      .errors_o(sp_errors[2])
  );
  lib_ram_sp_check #(
      .Depth(256),
      .DataWidth(64),
      .Stream(4)
  ) u_sp_jobs (
      .done_o  (sp_done[3]),
      .errors_o(sp_errors[3])
  );
  lib_ram_sp_check #(
      .Depth(64),
      .DataWidth(32),
      .Stream(5)
  ) u_sp_flops (
      .done_o  (sp_done[4]),
      .errors_o(sp_errors[4])
  );
  lib_ram_sp_check #(
      .Depth(100),
      .DataWidth(32),
      .Ecc(1'b0),
      .Stream(6)
  ) u_sp_raw_flops (
      .done_o  (sp_done[5]),
      .errors_o(sp_errors[5])
  );
  lib_ram_sp_check #(
      .Depth(1000),
      .DataWidth(32),
      .Ecc(1'b0),
      .Stream(7)
  ) u_sp_raw_tiles (
      .done_o  (sp_done[6]),
      .errors_o(sp_errors[6])
  );

  lib_ram_sp_check #(
      .Depth(1536),
      .DataWidth(16),
      .Ecc(1'b0),
      .Stream(8)
  ) u_sp_three_rows (
      .done_o  (sp_done[7]),
      .errors_o(sp_errors[7])
  );

  lib_ram_1r1w_check #(
      .Depth(768),
      .DataWidth(32),
      .Stream(11)
  ) u_tp_agreed (
      .done_o  (tp_done[0]),
      .errors_o(tp_errors[0])
  );
  lib_ram_1r1w_check #(
      .Depth(512),
      .DataWidth(32),
      .Stream(12)
  ) u_tp_resync (
      .done_o  (tp_done[1]),
      .errors_o(tp_errors[1])
  );
  lib_ram_1r1w_check #(
      .Depth(2048),
      .DataWidth(32),
      .Stream(13)
  ) u_tp_filter (
      .done_o  (tp_done[2]),
      .errors_o(tp_errors[2])
  );
  lib_ram_1r1w_check #(
      .Depth(1024),
      .DataWidth(32),
      .Stream(14)
  ) u_tp_deviation (
      .done_o  (tp_done[3]),
      .errors_o(tp_errors[3])
  );
  lib_ram_1r1w_check #(
      .Depth(64),
      .DataWidth(32),
      .Stream(15)
  ) u_tp_flops (
      .done_o  (tp_done[4]),
      .errors_o(tp_errors[4])
  );
  lib_ram_1r1w_check #(
      .Depth(300),
      .DataWidth(32),
      .Ecc(1'b0),
      .Stream(16)
  ) u_tp_raw_tiles (
      .done_o  (tp_done[5]),
      .errors_o(tp_errors[5])
  );
  lib_ram_1r1w_check #(
      .Depth(100),
      .DataWidth(64),
      .Stream(17)
  ) u_tp_wide_tiles (
      .done_o  (tp_done[6]),
      .errors_o(tp_errors[6])
  );

  initial begin
    int total;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;

    fork
      wait (&{sp_done, tp_done});
      begin
        repeat (10 * cycles + 50000) #10;
        $error("FAIL watchdog: checks did not finish");
        $finish;
      end
    join_any

    total = 0;
    for (int i = 0; i < NumSp; i++) total += sp_errors[i];
    for (int i = 0; i < Num1r1w; i++) total += tp_errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("ram: %0d errors", total);
    $finish;
  end

endmodule
