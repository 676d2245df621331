// The including bench counts clocks up once each clock, so that every error names its clock.

int errors = 0;
int checks = 0;
longint unsigned clocks = 0;

task automatic fail(string msg);
  errors++;
  $error("[%0d] %s", clocks, msg);
endtask

task automatic check32(string what, logic [31:0] got, logic [31:0] want);
  checks++;
  if (got !== want) fail($sformatf("%s: got 0x%08h, want 0x%08h", what, got, want));
endtask

task automatic expect_true(string what, bit condition);
  checks++;
  if (!condition) fail(what);
endtask

// run_test in the Makefile looks for these lines
task automatic print_verdict();
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
  end
endtask
