// Encoder framing proof harness

`include "mgw_defs.vh"

module mgw_enc_frame_fv (
    input logic clk,
    input logic rst_n,
    input logic s_axis_enc_tvalid,
    input logic s_axis_enc_tuser,
    input logic s_axis_enc_tlast,
    input logic m_axis_enc_tready,
    input logic leave
);

  localparam int N = `MGW_N;
  localparam int K = `MGW_K;
  localparam int BEAT_W = 7;
  localparam int TAG_W = 8;
  localparam int FRAME_W = 3;
  localparam int RECORDS = 4;
  localparam logic [BEAT_W-1:0] LAST_INFO = BEAT_W'(`MGW_ENC_BEATS_IN - 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(`MGW_ENC_BEATS_OUT - 1);

  logic started = 1'b0;

  // Follow the input framing rules and count the output beats
  logic s_axis_enc_tready;
  logic m_axis_enc_tvalid;
  logic accept;
  logic sof;
  logic kept;
  logic [BEAT_W-1:0] index;
  logic [FRAME_W-1:0] frame;
  logic ends;
  logic in_frame;
  logic [BEAT_W-1:0] in_beat;
  logic [FRAME_W-1:0] opened;
  logic [FRAME_W-1:0] closed;
  logic [RECORDS-1:0][BEAT_W:0] kept_beats;
  logic handshake;
  logic [FRAME_W-1:0] out_frame;
  logic [BEAT_W-1:0] out_beat;
  logic [BEAT_W:0] out_limit;

  mgw_enc_track #(
      .BEAT_W (BEAT_W),
      .FRAME_W(FRAME_W),
      .RECORDS(RECORDS)
  ) u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_enc_tvalid(s_axis_enc_tvalid),
      .s_axis_enc_tready(s_axis_enc_tready),
      .s_axis_enc_tuser (s_axis_enc_tuser),
      .s_axis_enc_tlast (s_axis_enc_tlast),
      .leave            (leave),
      .m_axis_enc_tvalid(m_axis_enc_tvalid),
      .m_axis_enc_tready(m_axis_enc_tready),
      .accept           (accept),
      .sof              (sof),
      .kept             (kept),
      .index            (index),
      .frame            (frame),
      .ends             (ends),
      .in_frame         (in_frame),
      .in_beat          (in_beat),
      .opened           (opened),
      .closed           (closed),
      .kept_beats       (kept_beats),
      .handshake        (handshake),
      .out_frame        (out_frame),
      .out_beat         (out_beat),
      .out_limit        (out_limit)
  );

  // Tag each beat with its frame and index
  logic [TAG_W-1:0] tag;

  always_comb tag = {frame[0], index + 1'b1};

  // Mark both rows of a beat with its frame and index
  logic [`MGW_ENC_IN_W-1:0] s_axis_enc_tdata;

  always_comb begin
    s_axis_enc_tdata = '0;
    s_axis_enc_tdata[TAG_W-1:0] = tag;
    s_axis_enc_tdata[K+:TAG_W] = tag;
  end

  logic [`MGW_ENC_OUT_W-1:0] m_axis_enc_tdata;
  logic m_axis_enc_tuser;
  logic m_axis_enc_tlast;
  logic ev_enc_frame;
  logic [1:0] ev_enc_framing_err;

  mgw_enc_prod u_enc (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enc_tvalid (s_axis_enc_tvalid),
      .s_axis_enc_tready (s_axis_enc_tready),
      .s_axis_enc_tdata  (s_axis_enc_tdata),
      .s_axis_enc_tuser  (s_axis_enc_tuser),
      .s_axis_enc_tlast  (s_axis_enc_tlast),
      .leave             (leave),
      .m_axis_enc_tvalid (m_axis_enc_tvalid),
      .m_axis_enc_tready (m_axis_enc_tready),
      .m_axis_enc_tdata  (m_axis_enc_tdata),
      .m_axis_enc_tuser  (m_axis_enc_tuser),
      .m_axis_enc_tlast  (m_axis_enc_tlast),
      .ev_enc_frame      (ev_enc_frame),
      .ev_enc_framing_err(ev_enc_framing_err),
      .drained           ()
  );

  always_ff @(posedge clk) started <= 1'b1;

  // Input ready stays low for the cycle after reset
  logic fresh_reg;

  always_ff @(posedge clk) fresh_reg <= !rst_n;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Name the rows the output beat should carry
  logic info_beat;
  logic [TAG_W-1:0] out_tag;
  logic [TAG_W-1:0] lower_tag;
  logic [TAG_W-1:0] upper_tag;

  always_comb begin
    info_beat = (out_beat <= LAST_INFO);
    out_tag = ({1'b0, out_beat} < out_limit) ? {out_frame[0], out_beat + 1'b1} : '0;
    lower_tag = m_axis_enc_tdata[TAG_W-1:0];
    upper_tag = m_axis_enc_tdata[N+:TAG_W];
  end

  // Send each started frame as 128 beats, its information beats in order and once
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (FRAME_W'(opened - out_frame) <= 3'd3);
      assert (FRAME_W'(closed - out_frame) <= FRAME_W'(opened - out_frame));
      if (handshake) begin
        assert (opened != out_frame);
        assert (m_axis_enc_tuser == (out_beat == '0));
        assert (m_axis_enc_tlast == (out_beat == LAST_BEAT));
        if (info_beat) assert (lower_tag == out_tag);
        if (out_beat < LAST_INFO) assert (upper_tag == out_tag);
      end
    end
  end

  // Tie the encoder state to the frames followed here, which holds the induction to a few steps
  // These name internal registers, so a rewrite of the encoder must bring them along.
  function automatic logic [FRAME_W-1:0] frame_of(input logic [BEAT_W-1:0] beat);
    return (beat < out_beat) ? out_frame + 1'b1 : out_frame;
  endfunction

  function automatic logic [TAG_W-1:0] expected(input logic [FRAME_W-1:0] of_frame,
                                                input logic [BEAT_W-1:0] beat);
    logic frame_closed;
    frame_closed = FRAME_W'(closed - out_frame) > FRAME_W'(of_frame - out_frame);
    if (frame_closed && {1'b0, beat} >= kept_beats[of_frame%RECORDS]) return '0;
    return {of_frame[0], beat + 1'b1};
  endfunction

  logic [BEAT_W-1:0] after_out;
  logic [BEAT_W-1:0] after_code;
  logic [BEAT_W-1:0] next_beat;
  logic [FRAME_W-1:0] next_frame;
  logic next_closed;

  always_comb begin
    after_out = u_enc.out_valid_reg ? out_beat + 1'b1 : out_beat;
    after_code = u_enc.code_valid_reg ? u_enc.code_beat_reg + 1'b1 : after_out;
    next_beat = u_enc.load_valid_reg ? u_enc.load_beat_reg + 1'b1 : after_code;
    next_frame = frame_of(next_beat);
    next_closed = FRAME_W'(closed - out_frame) > FRAME_W'(next_frame - out_frame);
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (closed == opened - FRAME_W'(in_frame));
      assert (u_enc.in_frame_reg == in_frame);
      assert (u_enc.beat_reg == in_beat);
      assert (!in_frame || (in_beat != '0 && in_beat <= LAST_INFO));
      assert (u_enc.ready_reg == (!u_enc.hold_valid_reg && !u_enc.fill_valid_reg && !fresh_reg));

      // Stages hold consecutive beats
      assert (!u_enc.code_valid_reg || u_enc.code_beat_reg == after_out);
      assert (!u_enc.load_valid_reg || u_enc.load_beat_reg == after_code);
      assert (!u_enc.out_valid_reg || (m_axis_enc_tuser == (out_beat == '0) &&
                                       m_axis_enc_tlast == (out_beat == LAST_BEAT)));

      // Stages carry the rows of their beats
      if (u_enc.out_valid_reg && out_beat <= LAST_INFO)
        assert (lower_tag == expected(out_frame, out_beat));
      if (u_enc.out_valid_reg && out_beat < LAST_INFO)
        assert (upper_tag == expected(out_frame, out_beat));
      if (u_enc.code_valid_reg && u_enc.code_beat_reg <= LAST_INFO)
        assert (u_enc.code_data_reg[TAG_W-1:0] ==
                expected(frame_of(u_enc.code_beat_reg), u_enc.code_beat_reg));
      if (u_enc.code_valid_reg && u_enc.code_beat_reg < LAST_INFO)
        assert (u_enc.code_data_reg[N+:TAG_W] ==
                expected(frame_of(u_enc.code_beat_reg), u_enc.code_beat_reg));
      if (u_enc.load_valid_reg && u_enc.load_beat_reg <= LAST_INFO)
        assert (u_enc.load_data_reg[TAG_W-1:0] ==
                expected(frame_of(u_enc.load_beat_reg), u_enc.load_beat_reg));
      if (u_enc.load_valid_reg && u_enc.load_beat_reg < LAST_INFO)
        assert (u_enc.load_data_reg[K+:TAG_W] ==
                expected(frame_of(u_enc.load_beat_reg), u_enc.load_beat_reg));

      // The next beat comes from the fill, the held beat or the input
      if (u_enc.fill_valid_reg) begin
        assert (u_enc.fill_beat_reg == next_beat);
        assert (next_closed);
        assert (next_beat > LAST_INFO || {1'b0, next_beat} >= kept_beats[next_frame%RECORDS]);
        assert (opened == next_frame + 1'b1 + FRAME_W'(u_enc.hold_valid_reg && u_enc.hold_keep_reg));
        assert (in_frame == (u_enc.hold_valid_reg && u_enc.hold_keep_reg && !u_enc.hold_end_reg));
        assert (!(u_enc.hold_valid_reg && u_enc.hold_keep_reg) || u_enc.hold_beat_reg == '0);
      end else if (u_enc.hold_valid_reg && u_enc.hold_keep_reg) begin
        assert (u_enc.hold_beat_reg == next_beat);
        assert (next_frame == opened - 1'b1);
        assert (u_enc.hold_end_reg == !in_frame);
      end else if (in_frame) begin
        assert (in_beat == next_beat);
        assert (next_frame == opened - 1'b1);
      end else begin
        assert (next_beat == '0);
        assert (next_frame == opened);
      end
      if (u_enc.hold_valid_reg && u_enc.hold_keep_reg) begin
        assert (in_beat == u_enc.hold_beat_reg + 1'b1);
        assert (u_enc.hold_beat_reg <= LAST_INFO);
        assert (!u_enc.hold_end_reg ||
                kept_beats[(opened-1'b1)%RECORDS] == {1'b0, u_enc.hold_beat_reg} + 1'b1);
        assert (in_frame == !u_enc.hold_end_reg);
        if (u_enc.hold_beat_reg <= LAST_INFO)
          assert (u_enc.hold_data_reg[TAG_W-1:0] ==
                  expected(opened - 1'b1, u_enc.hold_beat_reg));
        if (u_enc.hold_beat_reg < LAST_INFO)
          assert (u_enc.hold_data_reg[K+:TAG_W] ==
                  expected(opened - 1'b1, u_enc.hold_beat_reg));
      end
    end
  end

endmodule
