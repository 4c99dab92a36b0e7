// Encoder framing proof harness

`include "mgw_defs.vh"

module mgw_enc_frame_fv (
    input logic clk,
    input logic rst_n,
    input logic s_axis_enc_tvalid,
    input logic s_axis_enc_tuser,
    input logic s_axis_enc_tlast,
    input logic m_axis_enc_tready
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

  // Follow the input framing rules
  logic in_frame_reg;
  logic [BEAT_W-1:0] in_beat_reg;
  logic [FRAME_W-1:0] opened_reg;
  logic [FRAME_W-1:0] closed_reg;
  logic [BEAT_W:0] kept_reg[RECORDS];

  logic s_axis_enc_tready;
  logic accept;
  logic sof;
  logic kept;
  logic [BEAT_W-1:0] index;
  logic [FRAME_W-1:0] frame;
  logic ends;
  logic [TAG_W-1:0] tag;

  always_comb begin
    accept = s_axis_enc_tvalid && s_axis_enc_tready;
    sof = s_axis_enc_tuser;
    kept = sof || in_frame_reg;
    index = sof ? '0 : in_beat_reg;
    frame = (sof || !in_frame_reg) ? opened_reg : opened_reg - 1'b1;
    ends = kept && (s_axis_enc_tlast || index == LAST_INFO);
    tag = {frame[0], index + 1'b1};
  end

  // Mark both rows of a beat with its frame and index
  logic [`MGW_ENC_IN_W-1:0] s_axis_enc_tdata;

  always_comb begin
    s_axis_enc_tdata = '0;
    s_axis_enc_tdata[TAG_W-1:0] = tag;
    s_axis_enc_tdata[K+:TAG_W] = tag;
  end

  logic m_axis_enc_tvalid;
  logic [`MGW_ENC_OUT_W-1:0] m_axis_enc_tdata;
  logic m_axis_enc_tuser;
  logic m_axis_enc_tlast;
  logic ev_enc_frame;
  logic [1:0] ev_enc_framing_err;

  mgw_enc u_enc (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enc_tvalid (s_axis_enc_tvalid),
      .s_axis_enc_tready (s_axis_enc_tready),
      .s_axis_enc_tdata  (s_axis_enc_tdata),
      .s_axis_enc_tuser  (s_axis_enc_tuser),
      .s_axis_enc_tlast  (s_axis_enc_tlast),
      .m_axis_enc_tvalid (m_axis_enc_tvalid),
      .m_axis_enc_tready (m_axis_enc_tready),
      .m_axis_enc_tdata  (m_axis_enc_tdata),
      .m_axis_enc_tuser  (m_axis_enc_tuser),
      .m_axis_enc_tlast  (m_axis_enc_tlast),
      .ev_enc_frame      (ev_enc_frame),
      .ev_enc_framing_err(ev_enc_framing_err)
  );

  always_ff @(posedge clk) started <= 1'b1;

  // Input ready stays low for the cycle after reset
  logic fresh_reg;

  always_ff @(posedge clk) fresh_reg <= !rst_n;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Record how many information beats each frame kept
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= 1'b0;
      in_beat_reg <= '0;
      opened_reg <= '0;
      closed_reg <= '0;
    end else if (accept && kept) begin
      if (sof && in_frame_reg) begin
        kept_reg[FRAME_W'(opened_reg-1'b1)%RECORDS] <= {1'b0, in_beat_reg};
      end
      if (sof) opened_reg <= opened_reg + 1'b1;
      closed_reg <= closed_reg + FRAME_W'(sof && in_frame_reg) + FRAME_W'(ends);
      if (ends) kept_reg[frame%RECORDS] <= index + 1'b1;
      in_frame_reg <= !ends;
      in_beat_reg <= index + 1'b1;
    end
  end

  // Count the output beats
  logic [FRAME_W-1:0] out_frame_reg;
  logic [BEAT_W-1:0] out_beat_reg;
  logic handshake;
  logic info_beat;
  logic [BEAT_W:0] out_kept;
  logic [TAG_W-1:0] out_tag;
  logic [TAG_W-1:0] lower_tag;
  logic [TAG_W-1:0] upper_tag;

  always_comb begin
    handshake = m_axis_enc_tvalid && m_axis_enc_tready;
    info_beat = (out_beat_reg <= LAST_INFO);
    out_kept = (closed_reg != out_frame_reg) ? kept_reg[out_frame_reg%RECORDS] : 8'd255;
    out_tag = ({1'b0, out_beat_reg} < out_kept) ? {out_frame_reg[0], out_beat_reg + 1'b1} : '0;
    lower_tag = m_axis_enc_tdata[TAG_W-1:0];
    upper_tag = m_axis_enc_tdata[N+:TAG_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_frame_reg <= '0;
      out_beat_reg <= '0;
    end else if (handshake) begin
      out_beat_reg <= (out_beat_reg == LAST_BEAT) ? '0 : out_beat_reg + 1'b1;
      if (out_beat_reg == LAST_BEAT) out_frame_reg <= out_frame_reg + 1'b1;
    end
  end

  // Send each started frame as 128 beats, its information beats in order and once
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (FRAME_W'(opened_reg - out_frame_reg) <= 3'd3);
      assert (FRAME_W'(closed_reg - out_frame_reg) <= FRAME_W'(opened_reg - out_frame_reg));
      if (handshake) begin
        assert (opened_reg != out_frame_reg);
        assert (m_axis_enc_tuser == (out_beat_reg == '0));
        assert (m_axis_enc_tlast == (out_beat_reg == LAST_BEAT));
        if (info_beat) assert (lower_tag == out_tag);
        if (out_beat_reg < LAST_INFO) assert (upper_tag == out_tag);
      end
    end
  end

  // Tie the encoder state to the frames followed here, which holds the induction to a few steps
  // These name internal registers, so a rewrite of the encoder must bring them along.
  function automatic logic [FRAME_W-1:0] frame_of(input logic [BEAT_W-1:0] beat);
    return (beat < out_beat_reg) ? out_frame_reg + 1'b1 : out_frame_reg;
  endfunction

  function automatic logic [TAG_W-1:0] expected(input logic [FRAME_W-1:0] of_frame,
                                                input logic [BEAT_W-1:0] beat);
    logic closed;
    closed = FRAME_W'(closed_reg - out_frame_reg) > FRAME_W'(of_frame - out_frame_reg);
    if (closed && {1'b0, beat} >= kept_reg[of_frame%RECORDS]) return '0;
    return {of_frame[0], beat + 1'b1};
  endfunction

  logic [BEAT_W-1:0] after_out;
  logic [BEAT_W-1:0] after_code;
  logic [BEAT_W-1:0] next_beat;
  logic [FRAME_W-1:0] next_frame;
  logic next_closed;

  always_comb begin
    after_out = u_enc.out_valid_reg ? out_beat_reg + 1'b1 : out_beat_reg;
    after_code = u_enc.code_valid_reg ? u_enc.code_beat_reg + 1'b1 : after_out;
    next_beat = u_enc.load_valid_reg ? u_enc.load_beat_reg + 1'b1 : after_code;
    next_frame = frame_of(next_beat);
    next_closed = FRAME_W'(closed_reg - out_frame_reg) > FRAME_W'(next_frame - out_frame_reg);
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (closed_reg == opened_reg - FRAME_W'(in_frame_reg));
      assert (u_enc.in_frame_reg == in_frame_reg);
      assert (u_enc.beat_reg == in_beat_reg);
      assert (!in_frame_reg || (in_beat_reg != '0 && in_beat_reg <= LAST_INFO));
      assert (u_enc.ready_reg == (!u_enc.hold_valid_reg && !u_enc.fill_valid_reg && !fresh_reg));

      // Stages hold consecutive beats
      assert (!u_enc.code_valid_reg || u_enc.code_beat_reg == after_out);
      assert (!u_enc.load_valid_reg || u_enc.load_beat_reg == after_code);
      assert (!u_enc.out_valid_reg || (m_axis_enc_tuser == (out_beat_reg == '0) &&
                                       m_axis_enc_tlast == (out_beat_reg == LAST_BEAT)));

      // Stages carry the rows of their beats
      if (u_enc.out_valid_reg && out_beat_reg <= LAST_INFO)
        assert (lower_tag == expected(out_frame_reg, out_beat_reg));
      if (u_enc.out_valid_reg && out_beat_reg < LAST_INFO)
        assert (upper_tag == expected(out_frame_reg, out_beat_reg));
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
        assert (next_beat > LAST_INFO || {1'b0, next_beat} >= kept_reg[next_frame%RECORDS]);
        assert (opened_reg == next_frame + 1'b1 + FRAME_W'(u_enc.hold_valid_reg && u_enc.hold_keep_reg));
        assert (in_frame_reg == (u_enc.hold_valid_reg && u_enc.hold_keep_reg && !u_enc.hold_end_reg));
        assert (!(u_enc.hold_valid_reg && u_enc.hold_keep_reg) || u_enc.hold_beat_reg == '0);
      end else if (u_enc.hold_valid_reg && u_enc.hold_keep_reg) begin
        assert (u_enc.hold_beat_reg == next_beat);
        assert (next_frame == opened_reg - 1'b1);
        assert (u_enc.hold_end_reg == !in_frame_reg);
      end else if (in_frame_reg) begin
        assert (in_beat_reg == next_beat);
        assert (next_frame == opened_reg - 1'b1);
      end else begin
        assert (next_beat == '0);
        assert (next_frame == opened_reg);
      end
      if (u_enc.hold_valid_reg && u_enc.hold_keep_reg) begin
        assert (in_beat_reg == u_enc.hold_beat_reg + 1'b1);
        assert (u_enc.hold_beat_reg <= LAST_INFO);
        assert (!u_enc.hold_end_reg ||
                kept_reg[(opened_reg-1'b1)%RECORDS] == {1'b0, u_enc.hold_beat_reg} + 1'b1);
        assert (in_frame_reg == !u_enc.hold_end_reg);
        if (u_enc.hold_beat_reg <= LAST_INFO)
          assert (u_enc.hold_data_reg[TAG_W-1:0] ==
                  expected(opened_reg - 1'b1, u_enc.hold_beat_reg));
        if (u_enc.hold_beat_reg < LAST_INFO)
          assert (u_enc.hold_data_reg[K+:TAG_W] ==
                  expected(opened_reg - 1'b1, u_enc.hold_beat_reg));
      end
    end
  end

endmodule
