module ery_regfile_cfg_props (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] lock_o,
    input logic [2:0] commit_start,
    input logic       analog_active_q,
    input logic       jobs_active_q,
    input logic [3:0] a_we,
    input logic [1:0] j_we
);

  localparam int unsigned BankAnalog = 1;
  localparam int unsigned BankJobs = 2;

  logic analog_closed;
  logic jobs_closed;
  logic table_ok;

  // from the commit request to the swap or rejection
  assign analog_closed = lock_o[BankAnalog] || commit_start[BankAnalog];
  assign jobs_closed = lock_o[BankJobs] || commit_start[BankJobs];

  assign table_ok = !(analog_closed && (a_we[{!analog_active_q, 1'b0}] ||
                                        a_we[{!analog_active_q, 1'b1}])) &&
      !(jobs_closed && j_we[!jobs_active_q]);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      LockedTableHeld : assert (table_ok);
    end
  end
`else
  LockedTableHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_ok)
  else $error("%m: LockedTableHeld_A failed");
`endif

endmodule

bind ery_regfile_cfg ery_regfile_cfg_props u_regfile_cfg_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lock_o         (lock_o),
    .commit_start   (commit_start),
    .analog_active_q(analog_active_q),
    .jobs_active_q  (jobs_active_q),
    .a_we           (a_we),
    .j_we           (j_we)
);
