// Streaming encoder

`include "mgw_defs.vh"

module mgw_enc (
    input                       clk,
    input                       rst_n,
    input                       enc_stair,
    input                       s_axis_enc_tvalid,
    output                      s_axis_enc_tready,
    input  [ `MGW_ENC_IN_W-1:0] s_axis_enc_tdata,
    input  [               0:0] s_axis_enc_tuser,
    input                       s_axis_enc_tlast,
    output                      m_axis_enc_tvalid,
    input                       m_axis_enc_tready,
    output [`MGW_ENC_OUT_W-1:0] m_axis_enc_tdata,
    output [               0:0] m_axis_enc_tuser,
    output                      m_axis_enc_tlast,
    output                      ev_enc_frame,
    output [               1:0] ev_enc_framing_err
);

  // Mode of the input side and of the path on the output
  reg mode_reg;
  reg out_mode_reg;

  wire product_ready;
  wire product_valid;
  wire [`MGW_ENC_OUT_W-1:0] product_data;
  wire [0:0] product_first;
  wire product_last;
  wire [1:0] product_errors;
  wire product_frame;
  wire product_drained;

  wire stair_ready;
  wire stair_valid;
  wire [`MGW_ENC_OUT_W-1:0] stair_data;
  wire stair_first;
  wire stair_last;
  wire [1:0] stair_errors;
  wire stair_drained;

  // Hold the input while the previous mode's frames leave
  wire draining = (out_mode_reg != mode_reg);
  wire ready = (mode_reg ? stair_ready : product_ready) && !draining;
  wire sof = s_axis_enc_tuser[0];

  // Route the beat by mode
  // A start of frame that changes the mode goes to both paths. The old path ends its frame there
  // and discards the beat, and the new path, which is empty, takes it.
  wire take = s_axis_enc_tvalid && ready;
  wire to_product = take && (!mode_reg || (sof && !enc_stair));
  wire to_stair = take && (mode_reg || (sof && enc_stair));

  assign s_axis_enc_tready = ready;

  // Switch the modes
  // The output passes to the new path as the old path's last beat is taken, so that the first beat
  // of the new mode waits no longer than it would behind a beat of its own mode.
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= 1'b0;
      out_mode_reg <= 1'b0;
    end else begin
      if (take && sof) begin
        mode_reg <= enc_stair;
      end
      if (draining && (out_mode_reg ? stair_drained : product_drained)) begin
        out_mode_reg <= mode_reg;
      end
    end
  end

  mgw_enc_prod u_product (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enc_tvalid (to_product),
      .s_axis_enc_tready (product_ready),
      .s_axis_enc_tdata  (s_axis_enc_tdata),
      .s_axis_enc_tuser  (s_axis_enc_tuser),
      .s_axis_enc_tlast  (s_axis_enc_tlast),
      .leave             (enc_stair),
      .m_axis_enc_tvalid (product_valid),
      .m_axis_enc_tready (m_axis_enc_tready && !out_mode_reg),
      .m_axis_enc_tdata  (product_data),
      .m_axis_enc_tuser  (product_first),
      .m_axis_enc_tlast  (product_last),
      .ev_enc_frame      (product_frame),
      .ev_enc_framing_err(product_errors),
      .drained           (product_drained)
  );

  mgw_enc_stair u_stair (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (to_stair),
      .s_ready       (stair_ready),
      .s_data        (s_axis_enc_tdata[`MGW_SC_INFO_W-1:0]),
      .s_sof         (sof),
      .s_last        (s_axis_enc_tlast),
      .restart       (!mode_reg),
      .leave         (!enc_stair),
      .m_valid       (stair_valid),
      .m_ready       (m_axis_enc_tready && out_mode_reg),
      .m_data        (stair_data),
      .m_sof         (stair_first),
      .m_last        (stair_last),
      .ev_framing_err(stair_errors),
      .drained       (stair_drained)
  );

  // Show the path on the output
  assign m_axis_enc_tvalid = out_mode_reg ? stair_valid : product_valid;
  assign m_axis_enc_tdata = out_mode_reg ? stair_data : product_data;
  assign m_axis_enc_tuser = out_mode_reg ? stair_first : product_first[0];
  assign m_axis_enc_tlast = out_mode_reg ? stair_last : product_last;
  assign ev_enc_frame = out_mode_reg ? (stair_valid && m_axis_enc_tready && stair_last) :
      product_frame;

  // Add the errors of both paths
  // The sum stays below three, because a start of frame that changes the mode can only cut a frame
  // in the old path and end a one-beat frame in the new one.
  assign ev_enc_framing_err = product_errors + stair_errors;

endmodule
