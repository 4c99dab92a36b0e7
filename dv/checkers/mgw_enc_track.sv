// Encoder frame tracking model

`include "mgw_defs.vh"

module mgw_enc_track #(
    parameter int BEAT_W  = 7,
    parameter int FRAME_W = 3,
    parameter int RECORDS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         s_axis_enc_tvalid,
    input  logic                         s_axis_enc_tready,
    input  logic                         s_axis_enc_tuser,
    input  logic                         s_axis_enc_tlast,
    input  logic                         leave,
    input  logic                         m_axis_enc_tvalid,
    input  logic                         m_axis_enc_tready,
    output logic                         accept,
    output logic                         sof,
    output logic                         kept,
    output logic [ BEAT_W-1:0]           index,
    output logic [FRAME_W-1:0]           frame,
    output logic                         ends,
    output logic                         in_frame,
    output logic [ BEAT_W-1:0]           in_beat,
    output logic [FRAME_W-1:0]           opened,
    output logic [FRAME_W-1:0]           closed,
    output logic [RECORDS-1:0][BEAT_W:0] kept_beats,
    output logic                         handshake,
    output logic [FRAME_W-1:0]           out_frame,
    output logic [ BEAT_W-1:0]           out_beat,
    output logic [   BEAT_W:0]           out_limit
);

  localparam logic [BEAT_W-1:0] LAST_INFO = BEAT_W'(`MGW_ENC_BEATS_IN - 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(`MGW_ENC_BEATS_OUT - 1);

  logic in_frame_reg;
  logic [BEAT_W-1:0] in_beat_reg;
  logic [FRAME_W-1:0] opened_reg;
  logic [FRAME_W-1:0] closed_reg;
  logic [BEAT_W:0] kept_reg[RECORDS];
  logic [FRAME_W-1:0] out_frame_reg;
  logic [BEAT_W-1:0] out_beat_reg;

  // Place each accepted beat in its frame
  always_comb begin
    accept = s_axis_enc_tvalid && s_axis_enc_tready;
    sof = s_axis_enc_tuser;
    kept = (sof && !leave) || (!sof && in_frame_reg);
    index = sof ? '0 : in_beat_reg;
    frame = (sof || !in_frame_reg) ? opened_reg : opened_reg - 1'b1;
    ends = kept && (s_axis_enc_tlast || index == LAST_INFO);
  end

  // Record how many information beats each frame kept
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= 1'b0;
      in_beat_reg  <= '0;
      opened_reg   <= '0;
      closed_reg   <= '0;
    end else if (accept && (sof || in_frame_reg)) begin
      if (sof && in_frame_reg) begin
        kept_reg[FRAME_W'(opened_reg-1'b1)%RECORDS] <= {1'b0, in_beat_reg};
      end
      if (sof && !leave) opened_reg <= opened_reg + 1'b1;
      closed_reg <= closed_reg + FRAME_W'(sof && in_frame_reg) + FRAME_W'(ends);
      if (ends) kept_reg[frame%RECORDS] <= index + 1'b1;
      in_frame_reg <= kept && !ends;
      if (kept) in_beat_reg <= index + 1'b1;
    end
  end

  // Count the output beats and the kept rows of the frame leaving
  always_comb begin
    handshake = m_axis_enc_tvalid && m_axis_enc_tready;
    out_limit = (closed_reg != out_frame_reg) ? kept_reg[out_frame_reg%RECORDS] : '1;
    for (int record = 0; record < RECORDS; record++) kept_beats[record] = kept_reg[record];
    in_frame = in_frame_reg;
    in_beat = in_beat_reg;
    opened = opened_reg;
    closed = closed_reg;
    out_frame = out_frame_reg;
    out_beat = out_beat_reg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_frame_reg <= '0;
      out_beat_reg  <= '0;
    end else if (handshake) begin
      out_beat_reg <= (out_beat_reg == LAST_BEAT) ? '0 : out_beat_reg + 1'b1;
      if (out_beat_reg == LAST_BEAT) out_frame_reg <= out_frame_reg + 1'b1;
    end
  end

endmodule
