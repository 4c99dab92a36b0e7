// Encoder framing checker

`include "mgw_defs.vh"

module mgw_enc_frame_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_axis_enc_tvalid,
    input logic                      s_axis_enc_tready,
    input logic [ `MGW_ENC_IN_W-1:0] s_axis_enc_tdata,
    input logic                      s_axis_enc_tuser,
    input logic                      s_axis_enc_tlast,
    input logic                      leave,
    input logic                      m_axis_enc_tvalid,
    input logic                      m_axis_enc_tready,
    input logic [`MGW_ENC_OUT_W-1:0] m_axis_enc_tdata,
    input logic                      m_axis_enc_tuser,
    input logic                      m_axis_enc_tlast
);

  localparam int N = `MGW_N;
  localparam int K = `MGW_K;
  localparam int BEATS_IN = `MGW_ENC_BEATS_IN;
  localparam int BEAT_W = 7;
  localparam int FRAME_W = 3;
  localparam int RECORDS = 4;
  localparam logic [BEAT_W-1:0] LAST_INFO = BEAT_W'(BEATS_IN - 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(`MGW_ENC_BEATS_OUT - 1);

  // Follow the input framing rules and count the output beats
  logic accept;
  logic kept;
  logic [BEAT_W-1:0] index;
  logic [FRAME_W-1:0] frame;
  logic [FRAME_W-1:0] opened;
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
      .sof              (),
      .kept             (kept),
      .index            (index),
      .frame            (frame),
      .ends             (),
      .in_frame         (),
      .in_beat          (),
      .opened           (opened),
      .closed           (),
      .kept_beats       (),
      .handshake        (handshake),
      .out_frame        (out_frame),
      .out_beat         (out_beat),
      .out_limit        (out_limit)
  );

  // Keep the rows of each frame
  logic [`MGW_ENC_IN_W-1:0] rows_reg[RECORDS][BEATS_IN];

  always_ff @(posedge clk) begin
    if (rst_n && accept && kept) rows_reg[frame%RECORDS][index] <= s_axis_enc_tdata;
  end

  // Name the rows each output beat should carry
  logic from_input;
  logic [K-1:0] lower_expected;
  logic [K-1:0] upper_expected;

  always_comb begin
    logic [`MGW_ENC_IN_W-1:0] row_pair;
    from_input = ({1'b0, out_beat} < out_limit) && (out_beat <= LAST_INFO);
    row_pair = from_input ? rows_reg[out_frame%RECORDS][out_beat] : '0;
    lower_expected = row_pair[K-1:0];
    upper_expected = row_pair[2*K-1:K];
  end

  // Multiply by a and a^3 in GF(2^8)
  function automatic logic [7:0] times_alpha(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  function automatic logic [7:0] times_alpha3(input logic [7:0] value);
    return times_alpha(times_alpha(times_alpha(value)));
  endfunction

  // Run the syndromes and parity of every column over the rows sent
  logic [7:0] s1_reg[N];
  logic [7:0] s3_reg[N];
  logic [N-1:0] parity_reg;
  logic [N-1:0] column_bad;
  logic [7:0] s1_reg_next[N];
  logic [7:0] s3_reg_next[N];
  logic [N-1:0] parity_next;

  always_comb begin
    for (int column = 0; column < N; column++) begin
      logic [7:0] s1;
      logic [7:0] s3;
      logic even;
      logic odd;
      even = m_axis_enc_tdata[column];
      odd  = m_axis_enc_tdata[N+column];
      s1   = times_alpha((out_beat == '0) ? 8'h00 : s1_reg[column]) ^ {7'd0, even};
      s3   = times_alpha3((out_beat == '0) ? 8'h00 : s3_reg[column]) ^ {7'd0, even};
      s1   = times_alpha(s1) ^ {7'd0, odd};
      s3   = times_alpha3(s3) ^ {7'd0, odd};
      if (out_beat != LAST_BEAT) begin
        s1_reg_next[column] = s1;
        s3_reg_next[column] = s3;
      end else begin
        s1_reg_next[column] = times_alpha(s1_reg[column]) ^ {7'd0, even};
        s3_reg_next[column] = times_alpha3(s3_reg[column]) ^ {7'd0, even};
      end
      parity_next[column] = ((out_beat == '0) ? 1'b0 : parity_reg[column]) ^ even ^ odd;
      column_bad[column] = (s1_reg_next[column] != 8'h00) || (s3_reg_next[column] != 8'h00) ||
          parity_next[column];
    end
  end

  always_ff @(posedge clk) begin
    if (handshake) begin
      for (int column = 0; column < N; column++) begin
        s1_reg[column] <= s1_reg_next[column];
        s3_reg[column] <= s3_reg_next[column];
      end
      parity_reg <= parity_next;
    end
  end

  // Send every started frame as 128 beats, with its parity beats once
  a_enc_frame_started :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && handshake |-> opened != out_frame)
  else $error("encoder output beat of a frame that never started");

  a_enc_frames_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> FRAME_W'(opened - out_frame) <= 3'd3)
  else $error("encoder input ran more than two frames ahead of its output");

  a_enc_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && handshake |-> m_axis_enc_tuser == (out_beat == '0))
  else $error("encoder start of frame not on beat 0");

  a_enc_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && handshake |-> m_axis_enc_tlast == (out_beat == LAST_BEAT))
  else $error("encoder last beat not on beat 127");

  a_enc_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && handshake && out_beat == LAST_BEAT |-> column_bad == '0)
  else $error("encoder column is not a codeword with even parity");

  // Carry every kept input row once and in order, and zero rows after a cut
  a_enc_lower_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && handshake && out_beat <= LAST_INFO |-> m_axis_enc_tdata[K-1:0] == lower_expected)
  else $error("encoder information row lost, repeated or out of order");

  a_enc_upper_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && handshake && out_beat < LAST_INFO |-> m_axis_enc_tdata[N+:K] == upper_expected)
  else $error("encoder information row lost, repeated or out of order");

endmodule

bind mgw_enc_prod mgw_enc_frame_chk u_enc_frame_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_enc_tvalid(s_axis_enc_tvalid),
    .s_axis_enc_tready(s_axis_enc_tready),
    .s_axis_enc_tdata (s_axis_enc_tdata),
    .s_axis_enc_tuser (s_axis_enc_tuser[0]),
    .s_axis_enc_tlast (s_axis_enc_tlast),
    .leave            (leave),
    .m_axis_enc_tvalid(m_axis_enc_tvalid),
    .m_axis_enc_tready(m_axis_enc_tready),
    .m_axis_enc_tdata (m_axis_enc_tdata),
    .m_axis_enc_tuser (m_axis_enc_tuser[0]),
    .m_axis_enc_tlast (m_axis_enc_tlast)
);

// Staircase block framing checker

module mgw_enc_stair_frame_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [`MGW_SC_INFO_W-1:0]  s_data,
    input logic                       s_sof,
    input logic                       s_last,
    input logic                       leave,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [`MGW_ENC_OUT_W-1:0]  m_data,
    input logic                       m_sof,
    input logic                       m_last,
    input logic [                1:0] ev_framing_err
);

  localparam int BEATS = `MGW_SC_BEATS;
  localparam int ROWS = `MGW_SC_ROWS;
  localparam int INFO = `MGW_SC_INFO;
  localparam int PER_BEAT = `MGW_SC_ROWS_BEAT;

  // Expect the information rows of every output beat, zero rows for a cut block
  logic [`MGW_SC_INFO_W-1:0] rows_q[$];
  logic in_block;
  int in_beat;
  int errors_expected;

  function automatic void fill_to_end(int from);
    for (int beat = from; beat < BEATS; beat++) rows_q.push_back('0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_q.delete();
      in_block <= 1'b0;
      in_beat <= 0;
    end else if (s_valid && s_ready) begin
      errors_expected = 0;
      if (s_sof) begin
        if (in_block) begin
          fill_to_end(in_beat);
          errors_expected++;
        end
        if (leave) begin
          in_block <= 1'b0;
        end else begin
          rows_q.push_back(s_data);
          if (s_last) begin
            fill_to_end(1);
            errors_expected++;
            in_block <= 1'b0;
          end else begin
            in_block <= 1'b1;
            in_beat  <= 1;
          end
        end
      end else if (in_block) begin
        rows_q.push_back(s_data);
        if (in_beat == BEATS - 1 || s_last) begin
          fill_to_end(in_beat + 1);
          if (in_beat != BEATS - 1 || !s_last) errors_expected++;
          in_block <= 1'b0;
        end else begin
          in_beat <= in_beat + 1;
        end
      end
      if (ev_framing_err != 2'(errors_expected)) begin
        $error("encoder block framing errors %0d, expected %0d", ev_framing_err, errors_expected);
      end
    end
  end

  // Carry the rows once and in order, four to a beat, with the block's flags
  int out_beat;
  logic [`MGW_SC_INFO_W-1:0] expected_rows;
  logic [`MGW_SC_INFO_W-1:0] sent_rows;

  always_comb begin
    for (int row = 0; row < PER_BEAT; row++) sent_rows[row*INFO+:INFO] = m_data[row*ROWS+:INFO];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= 0;
    end else if (m_valid && m_ready) begin
      if (rows_q.size() == 0) begin
        $error("encoder block beat without an accepted beat or fill row");
      end else begin
        expected_rows = rows_q.pop_front();
        if (sent_rows != expected_rows) begin
          $error("encoder block beat %0d carries the wrong information rows", out_beat);
        end
      end
      if (m_sof != (out_beat == 0) || m_last != (out_beat == BEATS - 1)) begin
        $error("encoder block beat %0d has tuser %0b and tlast %0b", out_beat, m_sof, m_last);
      end
      out_beat <= (out_beat == BEATS - 1) ? 0 : out_beat + 1;
    end
  end

endmodule

bind mgw_enc_stair mgw_enc_stair_frame_chk u_enc_stair_frame_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_data        (s_data),
    .s_sof         (s_sof),
    .s_last        (s_last),
    .leave         (leave),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .m_sof         (m_sof),
    .m_last        (m_last),
    .ev_framing_err(ev_framing_err)
);
