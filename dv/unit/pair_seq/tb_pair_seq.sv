module tb_pair_seq;

  bit done_drift;
  bit done_slew;
  int errors_drift;
  int errors_slew;
  int checks_drift;
  int checks_slew;

  // clocks 100 ppm apart, corrected within a small slew
  pair_seq_run #(
      .Period     (4000),
      .WinOpen    (100),
      .WinClose   (1300),
      .Slew       (256),
      .Lock       (16),
      .Cycles     (40),
      .LockedAfter(10),
      .HoldAfter  (0)
  ) u_drift (
      .done_o  (done_drift),
      .errors_o(errors_drift),
      .checks_o(checks_drift)
  );

  // A slew above 32,767, where the link holds back two decision telegrams: the first arrives too
  // late to move its tick and carries a whole slew into the next interval, and the second
  // corrects that interval by the opposite slew, so that one pulse is twice the slew.
  pair_seq_run #(
      .Period     (112_000),
      .WinOpen    (1000),
      .WinClose   (36_000),
      .Slew       (36_000),
      .Lock       (16),
      .Cycles     (12),
      .LockedAfter(4),
      .HoldAfter  (2)
  ) u_slew (
      .done_o  (done_slew),
      .errors_o(errors_slew),
      .checks_o(checks_slew)
  );

  initial begin
    wait (done_drift && done_slew);
    $display("%0d checks, %0d errors", checks_drift + checks_slew, errors_drift + errors_slew);
    if (errors_drift + errors_slew == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
