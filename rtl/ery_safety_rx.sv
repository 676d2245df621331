`include "ery_assert.svh"

module ery_safety_rx
  import ery_pkg::*;
  import ery_crc_pkg::*;
#(
    parameter int unsigned NumTypes = PeerTypes,
    parameter int unsigned MaxWords = PeerTelegramWords,
    parameter logic [8*NumTypes-1:0] TypeCodes = PeerTypeCodes,
    parameter logic [8*NumTypes-1:0] TypeWords = PeerTypeWords
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               s_tvalid_i,
    output logic                               s_tready_o,
    input  logic         [WordWidth-1:0]       s_tdata_i,
    input  logic                               s_tlast_i,
    input  logic                               enable_i,
    input  logic         [31:0]                rx_id_i,
    input  logic                               relink_i,
    output logic                               done_o,
    output peer_reason_e                       reason_o,
    output logic         [SafetyTypeWidth-1:0] type_o,
    output logic         [MaxWords-2:0][31:0]  words_o
);

  localparam int unsigned CountWidth = $clog2(MaxWords + 1);

  typedef logic [SafetyTypeWidth-1:0] type_index_t;

  // the type of a header code, and whether any type has it
  function automatic type_index_t type_of(logic [7:0] code);
    type_index_t kind;
    kind = '0;
    for (int t = 1; t < NumTypes; t++) begin
      if (code == TypeCodes[8*t+:8]) kind = type_index_t'(t);
    end
    return kind;
  endfunction

  function automatic logic known(logic [7:0] code);
    logic found;
    found = 1'b0;
    for (int t = 0; t < NumTypes; t++) begin
      if (code == TypeCodes[8*t+:8]) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic lengths_fit();
    logic fit;
    fit = 1'b1;
    for (int t = 0; t < NumTypes; t++) begin
      fit = fit && 32'(TypeWords[8*t+:8]) >= SafetyMinWords && 32'(TypeWords[8*t+:8]) <= MaxWords;
    end
    return fit;
  endfunction

  // framing

  logic                      ready_q;
  logic                      sync_q;
  logic                      beat;
  logic [CountWidth-1:0]     count_q;
  logic [CountWidth-1:0]     last;
  logic                      drop_q;
  logic [MaxWords-2:0][31:0] words_q;
  logic [31:0]               crc_q;
  logic                      crc_ok_q;
  logic                      done_q;
  logic                      short_q;
  logic                      long_q;
  logic                      keep_q;
  type_index_t               type_q;
  logic                      known_q;

  assign beat = s_tvalid_i && ready_q;

  // The header beat gives the length of its own telegram, so it is judged against the length
  // of the type it carries. A code of no type is framed with the length of the first type.
  assign last = CountWidth'(safety_last_word(32'(TypeWords),
                                             (count_q == '0) ? type_of(s_tdata_i[31:24]) : type_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      sync_q   <= 1'b0;
      count_q  <= '0;
      drop_q   <= 1'b0;
      words_q  <= '0;
      crc_q    <= '0;
      crc_ok_q <= 1'b0;
      done_q   <= 1'b0;
      short_q  <= 1'b0;
      long_q   <= 1'b0;
      keep_q   <= 1'b0;
      type_q   <= '0;
      known_q  <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      done_q  <= 1'b0;
      if (relink_i && count_q != '0) begin
        drop_q <= 1'b1;
      end
      if (beat && !sync_q) begin
        sync_q <= s_tlast_i;
      end else if (beat) begin
        if (count_q == '0) begin
          drop_q  <= !enable_i;
          type_q  <= type_of(s_tdata_i[31:24]);
          known_q <= known(s_tdata_i[31:24]);
        end
        if (count_q < last) begin
          words_q[count_q] <= s_tdata_i;
          crc_q <= crc32p4_word(count_q == '0 ? rx_id_i : crc_q, s_tdata_i);
        end
        if (count_q == last) begin
          crc_ok_q <= s_tdata_i == ~crc_q;
        end
        if (s_tlast_i) begin
          done_q  <= 1'b1;
          short_q <= count_q < last;
          long_q  <= count_q > last;
          keep_q  <= !(count_q == '0 ? !enable_i : drop_q || relink_i);
          count_q <= '0;
        end else if (count_q <= last) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  assign s_tready_o = ready_q;

  // verdict of length, CRC and type

  always_comb begin
    if (short_q) begin
      reason_o = PR_SHORT;
    end else if (long_q) begin
      reason_o = PR_LONG;
    end else if (!crc_ok_q) begin
      reason_o = PR_CRC;
    end else if (!known_q) begin
      reason_o = PR_TYPE;
    end else begin
      reason_o = PR_NONE;
    end
  end

  assign done_o  = done_q && keep_q;
  assign type_o  = type_q;
  assign words_o = words_q;

  // checks

  `ERY_ASSERT_INIT(TypesFit_A, NumTypes >= 1 && NumTypes <= 2 ** SafetyTypeWidth)
  `ERY_ASSERT_INIT(LengthsFit_A, lengths_fit())
  `ERY_ASSERT_KNOWN(BeatKnown_A, beat, clk_i, rst_ni)
  `ERY_ASSERT(CountInRange_A, 32'(count_q) <= MaxWords, clk_i, rst_ni)
  `ERY_ASSERT(CountWithinType_A,
              count_q <= CountWidth'(safety_last_word(32'(TypeWords), type_q)) + 1'b1, clk_i, rst_ni)
  `ERY_ASSERT(TypeKnownOrFirst_A, !known_q |-> type_q == '0, clk_i, rst_ni)
  `ERY_COVER(Long_C, done_q && long_q, clk_i, rst_ni)

endmodule
