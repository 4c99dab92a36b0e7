// Encoder checker

`include "mgw_defs.vh"

module mgw_enc_chk (
    input                      clk,
    input                      rst_n,
    input                      s_tvalid,
    input                      s_tready,
    input [ `MGW_ENC_IN_W-1:0] s_tdata,
    input                      s_tuser,
    input                      s_tlast,
    input                      m_tvalid,
    input                      m_tready,
    input [`MGW_ENC_OUT_W-1:0] m_tdata,
    input                      m_tuser,
    input                      m_tlast,
    input                      ev_enc_frame,
    input [               1:0] ev_enc_framing_err,
    input                      advance,
    input                      keep,
    input                      cut_beat,
    input                      data_beat,
    input                      at_last_info,
    input                      info_end,
    input                      hold_valid,
    input                      hold_keep,
    input                      hold_end,
    input                      inject_hold,
    input                      fill_valid
);

  localparam integer LAT = `MGW_ENC_LAT;
  localparam integer PARITY_BEATS = `MGW_ENC_BEATS_OUT - `MGW_ENC_BEATS_IN;
  localparam [6:0] LAST_BEAT = `MGW_ENC_BEATS_OUT - 1;

  wire accept = s_tvalid && s_tready;
  wire stall = m_tvalid && !m_tready;

  // Track a held cutting start of frame
  reg  cut_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_held_reg <= 1'b0;
    end else if (cut_beat) begin
      cut_held_reg <= 1'b1;
    end else if (inject_hold) begin
      cut_held_reg <= 1'b0;
    end
  end

  // Count output beats
  wire [6:0] out_beat;

  mgw_enc_track u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_enc_tvalid(s_tvalid),
      .s_axis_enc_tready(s_tready),
      .s_axis_enc_tuser (s_tuser),
      .s_axis_enc_tlast (s_tlast),
      .m_axis_enc_tvalid(m_tvalid),
      .m_axis_enc_tready(m_tready),
      .accept           (),
      .sof              (),
      .kept             (),
      .index            (),
      .frame            (),
      .ends             (),
      .in_frame         (),
      .in_beat          (),
      .opened           (),
      .closed           (),
      .kept_beats       (),
      .handshake        (),
      .out_frame        (),
      .out_beat         (out_beat),
      .out_limit        ()
  );

  // Check the reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tready)
  else $error("s_axis_enc_tready high after a reset cycle");

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_tvalid)
  else $error("m_axis_enc_tvalid high after a reset cycle");

  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> s_tready)
  else $error("s_axis_enc_tready low in the first cycle after reset");

  // Check the stream rules on both ports
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stall |=> m_tvalid)
  else $error("m_axis_enc_tvalid dropped before its beat was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stall |=> $stable(
      m_tdata
  ) && $stable(
      m_tuser
  ) && $stable(
      m_tlast
  ))
  else $error("m_axis_enc payload changed while stalled");

  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_tvalid && !s_tready |=> s_tvalid)
  else $error("s_axis_enc_tvalid dropped before its beat was taken");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_tvalid && !s_tready |=> $stable(
      s_tdata
  ) && $stable(
      s_tuser
  ) && $stable(
      s_tlast
  ))
  else $error("s_axis_enc payload changed while waiting");

  // Check the output frame
  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_tvalid |-> m_tuser == (out_beat == 7'd0))
  else $error("m_axis_enc tuser[0] not on exactly beat 0");

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_tvalid |-> m_tlast == (out_beat == LAST_BEAT))
  else $error("m_axis_enc tlast not on exactly beat 127");

  a_frame_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_enc_frame == (m_tvalid && m_tready && m_tlast))
  else $error("ev_enc_frame differs from the beat 127 handshake");

  // Check the framing error events
  a_error_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (ev_enc_framing_err != 2'd0) |-> accept)
  else $error("encoder framing error without an accepted beat");

  a_error_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (ev_enc_framing_err == 2'd2) |-> cut_beat && s_tlast)
  else $error("two encoder framing errors without a one-beat frame that cuts a frame");

  a_error_range :
  assert property (@(posedge clk) disable iff (!rst_n) ev_enc_framing_err != 2'd3)
  else $error("three encoder framing errors in one cycle");

  // Check the latency with the output ready
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && keep && !cut_beat && m_tready ##1 m_tready [* LAT-1] |=> m_tvalid && m_tuser == $past(
      s_tuser, LAT
  ))
  else $error("information beat not on the output MGW_ENC_LAT cycles after it was accepted");

  // Check when the input is not ready
  a_ready_reason :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (!s_tready && $past(
      rst_n
  )) |-> fill_valid || cut_held_reg || $past(
      stall
  ))
  else
    $error(
        "s_axis_enc_tready low without parity rows, zero rows, a held start of frame or a stall"
    );

  a_ready_stall :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && accept && stall |=> !s_tready)
  else $error("s_axis_enc_tready high after a beat was accepted during a stall");

  a_ready_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !s_tready && !fill_valid && m_tready && !(hold_keep && hold_end) |=> s_tready)
  else $error("s_axis_enc_tready still low after the held beat could move on");

  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (hold_valid || fill_valid) |-> !s_tready)
  else $error("s_axis_enc_tready high while a beat is held or rows are filled");

  a_parity_gap :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (info_end || cut_beat) |=> !s_tready [* PARITY_BEATS])
  else $error("s_axis_enc_tready high within eight cycles of the end of a frame's information");

  a_parity_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && data_beat && at_last_info && advance ##1 m_tready [* PARITY_BEATS] |=> s_tready)
  else $error("s_axis_enc_tready low more than eight cycles after beat 119 with the output ready");

  a_room_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && accept |-> !hold_valid && !fill_valid)
  else $error("beat accepted while another is held or rows are filled");

endmodule

bind mgw_enc mgw_enc_chk u_enc_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_tvalid          (s_axis_enc_tvalid),
    .s_tready          (s_axis_enc_tready),
    .s_tdata           (s_axis_enc_tdata),
    .s_tuser           (s_axis_enc_tuser[0]),
    .s_tlast           (s_axis_enc_tlast),
    .m_tvalid          (m_axis_enc_tvalid),
    .m_tready          (m_axis_enc_tready),
    .m_tdata           (m_axis_enc_tdata),
    .m_tuser           (m_axis_enc_tuser[0]),
    .m_tlast           (m_axis_enc_tlast),
    .ev_enc_frame      (ev_enc_frame),
    .ev_enc_framing_err(ev_enc_framing_err),
    .advance           (advance),
    .keep              (keep),
    .cut_beat          (cut_beat),
    .data_beat         (data_beat),
    .at_last_info      (at_last_info),
    .info_end          (info_end),
    .hold_valid        (hold_valid_reg),
    .hold_keep         (hold_keep_reg),
    .hold_end          (hold_end_reg),
    .inject_hold       (inject_hold),
    .fill_valid        (fill_valid_reg)
);
