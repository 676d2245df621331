module ery_tb_om_bfm
  import ery_pkg::*;
  import ery_tb_pkg::*;
(
  input  logic                 clk_i,

  // output frames from the hub
  input  logic                 tx_tvalid_i,
  output logic                 tx_tready_o,
  input  logic [WordWidth-1:0] tx_tdata_i,
  input  logic                 tx_tlast_i,

  // readback frames to the hub
  output logic                 rx_tvalid_o,
  input  logic                 rx_tready_i,
  output logic [WordWidth-1:0] rx_tdata_o,
  output logic                 rx_tlast_o
);

  localparam int unsigned CurrentMaxWords = 4 * OutFrameWords;
  localparam int unsigned ReadbackFrameWords = HeaderWords + 2 + DemandWords + 1;
  localparam int unsigned ReadbackFrames = 16;

  logic [31:0] current[CurrentMaxWords];
  int unsigned current_size;
  int unsigned seen_epoch;
  int unsigned frames_whole;
  int unsigned frames_cut;
  int unsigned cuts_since_whole;
  int unsigned last_seq;
  bit seq_known;
  int unsigned rb_seq;

  // first frame after each reset, and the frame on the link for the tests
  bit reset_frame_due;
  longint unsigned reset_clock;
  int unsigned reset_frames;
  bit reset_frame_whole;
  int unsigned frame_beats;
  bit frame_trip;
  int unsigned readbacks_sent;
  longint unsigned readback_first;
  longint unsigned readback_last;

  // readback frames waiting to be sent, a ring of whole frames
  logic [31:0] readback_words[ReadbackFrames][ReadbackFrameWords];
  int unsigned readback_head;
  int unsigned readback_tail;

  initial begin
    tx_tready_o = 1'b0;
    rx_tvalid_o = 1'b0;
    rx_tdata_o = '0;
    rx_tlast_o = 1'b0;
  end

  function automatic bit frame_good();
    logic [31:0] crc;
    if (current_size != OutFrameWords) return 1'b0;
    crc = '1;
    for (int i = 0; i < current_size - 1; i++) crc = crc32c_next(crc, current[i]);
    if (~crc != current[current_size-1]) return 1'b0;
    if (current[0][31:24] != FT_OUTPUT || current[0][23:16] != 0) return 1'b0;
    if ((current[2] & ~32'h0700_0000) != OutPayloadWords) return 1'b0;
    return 1'b1;
  endfunction

  // readback of a whole frame, with injected faults
  function automatic void answer();
    logic [31:0] flags;
    logic [31:0] fail;
    logic [31:0] flag_word;
    logic [31:0] crc;
    int unsigned group;
    int unsigned slot;
    if (readback_tail - readback_head == ReadbackFrames) begin
      tb_fail($sformatf("output module: more than %0d readback frames waiting", ReadbackFrames));
      return;
    end
    slot = readback_tail % ReadbackFrames;
    flag_word = current[HeaderWords];
    flags = {29'b0, 2'b00, flag_word[0]};
    fail = '0;
    if (flag_word[1]) begin
      group = flag_word[12:8];
      fail = pulse_fail_mask & current[HeaderWords+1];
      flags[1] = 1'b1;
      flags[2] = (fail == 0);
    end
    readback_words[slot][0] = header0(FT_READBACK, 0, rb_seq);
    readback_words[slot][1] = current[1];
    readback_words[slot][2] = ReadbackFrameWords - HeaderWords - 1;
    readback_words[slot][HeaderWords] = flags;
    readback_words[slot][HeaderWords+1] = fail;
    for (int w = 0; w < DemandWords; w++) begin
      readback_words[slot][HeaderWords+2+w] = current[HeaderWords+2+w] ^ readback_flip[32*w+:32];
    end
    crc = '1;
    for (int i = 0; i < ReadbackFrameWords - 1; i++) crc = crc32c_next(crc, readback_words[slot][i]);
    readback_words[slot][ReadbackFrameWords-1] = ~crc;
    rb_seq++;
    readback_tail++;
  endfunction

  // output link receive side
  always @(posedge clk_i) begin
    if (hub_in_reset || seen_epoch != reset_epoch) begin
      current_size = 0;
      seq_known = 1'b0;
      cuts_since_whole = 0;
      seen_epoch = reset_epoch;
      reset_frame_due = 1'b1;
      reset_clock = clk_count;
    end else begin
      if (tx_tvalid_i && tx_tready_o) begin
        if (current_size == 0 && (tx_tdata_i[31:24] != FT_OUTPUT || tx_tdata_i[23:16] != 0)) begin
          tb_fail($sformatf("output link: frame starts with %08h, not a header", tx_tdata_i));
        end
        if (current_size == 0 && reset_frame_due && tx_tdata_i[15:0] != 0) begin
          tb_fail($sformatf("output link: first frame after reset has seq %0d", tx_tdata_i[15:0]));
        end
        if (current_size < CurrentMaxWords) begin
          current[current_size] = tx_tdata_i;
          current_size++;
        end
        if (current_size == HeaderWords + 1) frame_trip = tx_tdata_i[0];
        if (tx_tlast_i) begin
          if (frame_good()) begin
            if (seq_known && current[0][15:0] != 16'(last_seq + 1 + cuts_since_whole)) begin
              tb_fail($sformatf("output link seq %0d after %0d with %0d cut frames", current[0][15:0],
                     last_seq, cuts_since_whole));
            end
            last_seq = current[0][15:0];
            seq_known = 1'b1;
            cuts_since_whole = 0;
            frames_whole++;
            answer();
          end else begin
            // the causes present at reset may not cut the first frame after it
            if (current_size < 2 || tx_tdata_i != 0) begin
              tb_fail($sformatf("output link: cut frame of %0d beats ending in %08h", current_size,
                                tx_tdata_i));
            end
            if (reset_frame_due && tb_top.u_model.last_cause_time <= reset_clock) begin
              tb_fail($sformatf("output link: first frame after reset cut after %0d beats",
                                current_size - 1));
            end
            frames_cut++;
            cuts_since_whole++;
          end
          if (reset_frame_due) begin
            reset_frame_due = 1'b0;
            reset_frame_whole = frame_good();
            reset_frames++;
          end
          current_size = 0;
        end
      end
    end
    frame_beats = current_size;
    tx_tready_o <= !om_hold && ($urandom_range(99, 0) < om_ready_pct);
  end

  // readback link transmit side
  initial begin
    int unsigned slot;
    forever begin
      @(posedge clk_i);
      if (readback_head == readback_tail || hub_in_reset) continue;
      if (readback_gate) begin
        if (readback_release == 0) continue;
        readback_release--;
      end
      slot = readback_head % ReadbackFrames;
      for (int i = 0; i < ReadbackFrameWords; i++) begin
        rx_tvalid_o <= 1'b1;
        rx_tdata_o <= readback_words[slot][i];
        rx_tlast_o <= (i == ReadbackFrameWords - 1);
        do @(posedge clk_i); while (!rx_tready_i);
        if (i == 0) readback_first = clk_count;
      end
      readback_last = clk_count;
      readback_head++;
      readbacks_sent++;
      rx_tvalid_o <= 1'b0;
      rx_tlast_o <= 1'b0;
    end
  end

endmodule
