`include "ery_assert.svh"

module ery_regfile_walk
  import ery_crc_pkg::*;
#(
    parameter int unsigned Entries = 128,
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned EntryWidth = 64
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    output logic                  rd_req_o,
    output logic [IndexWidth-1:0] rd_index_o,
    input  logic                  rd_gnt_i,
    input  logic [EntryWidth-1:0] rd_data_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [          31:0] crc_o
);

  localparam int unsigned WordWidth = 32;

  logic running_q;
  logic [IndexWidth:0] next_q;
  logic inflight_q;
  logic buf_valid_q;
  logic buf_high_q;
  logic [EntryWidth-1:0] buf_q;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic [WordWidth-1:0] word;
  logic issue;
  logic last_word;
  logic done_q;

  // One read is kept in flight, and an entry feeds two words, so the checker takes a word
  // per clock unless the port is lent to a register access.
  assign rd_req_o   = running_q && (32'(next_q) < Entries) && !inflight_q;
  assign rd_index_o = next_q[IndexWidth-1:0];
  assign issue      = rd_req_o && rd_gnt_i;

  assign word       = buf_high_q ? buf_q[EntryWidth-1:WordWidth] : buf_q[WordWidth-1:0];
  assign crc_next   = crc32c_word(crc_q, word);
  assign last_word  = buf_valid_q && buf_high_q && (32'(next_q) == Entries) && !inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      next_q      <= '0;
      inflight_q  <= 1'b0;
      buf_valid_q <= 1'b0;
      buf_high_q  <= 1'b0;
      buf_q       <= '0;
      crc_q       <= CRC32C_INIT;
      done_q      <= 1'b0;
    end else begin
      done_q <= running_q && last_word;
      if (start_i) begin
        running_q   <= 1'b1;
        next_q      <= '0;
        inflight_q  <= 1'b0;
        buf_valid_q <= 1'b0;
        buf_high_q  <= 1'b0;
        crc_q       <= CRC32C_INIT;
      end else if (running_q) begin
        inflight_q <= issue;
        if (issue) begin
          next_q <= next_q + 1'b1;
        end

        // consume
        if (buf_valid_q) begin
          crc_q      <= crc_next;
          buf_high_q <= !buf_high_q;
          if (buf_high_q) begin
            buf_valid_q <= 1'b0;
          end
        end

        // refill
        if (inflight_q) begin
          buf_q       <= rd_data_i;
          buf_valid_q <= 1'b1;
          buf_high_q  <= 1'b0;
        end

        if (last_word) begin
          running_q <= 1'b0;
        end
      end
    end
  end

  assign busy_o = running_q;
  assign done_o = done_q;
  assign crc_o  = ~crc_q;

  `ERY_ASSERT(NoOverrun_A, inflight_q && running_q |-> !buf_valid_q || buf_high_q, clk_i, rst_ni)
  `ERY_ASSERT(NoRestart_A, start_i |-> !running_q, clk_i, rst_ni)
  `ERY_ASSERT(IndexRange_A, rd_req_o |-> 32'(rd_index_o) < Entries, clk_i, rst_ni)
  `ERY_ASSERT(DoneAfterRun_A, done_o |-> !running_q, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(ReqKnown_A, {rd_req_o, busy_o, done_o}, clk_i, rst_ni)

endmodule
