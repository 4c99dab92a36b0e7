// Staircase encoder store proof harness

`include "mgw_defs.vh"

module mgw_enc_stair_fv (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_sof,
    input logic s_last,
    input logic restart,
    input logic leave,
    input logic m_ready
);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic s_ready;
  logic m_valid;
  logic m_sof;
  logic m_last;
  logic [1:0] ev_framing_err;
  logic drained;
  logic [`MGW_ENC_OUT_W-1:0] m_data;

  mgw_enc_stair u_stair (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        ('0),
      .s_sof         (s_sof),
      .s_last        (s_last),
      .restart       (restart),
      .leave         (leave),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .m_sof         (m_sof),
      .m_last        (m_last),
      .ev_framing_err(ev_framing_err),
      .drained       (drained)
  );

  // Give the store one access a cycle, and write each tile row before its rows can change
  logic waited_reg = 1'b0;

  always_ff @(posedge clk) waited_reg <= rst_n && u_stair.write_pending_reg && !u_stair.write;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (!(u_stair.fetch && u_stair.write));
      if (u_stair.write_pending_reg && u_stair.advance && u_stair.load_valid_reg)
        assert (u_stair.write);
      if (waited_reg) assert (u_stair.write);
    end
  end

  // Tie the stages to the beat that enters next, which holds the induction to a few steps
  // These name internal registers, so a rewrite of the path must bring them along.
  logic [4:0] next_beat;
  logic fresh_reset_reg;

  always_ff @(posedge clk) fresh_reset_reg <= !rst_n;

  always_comb begin
    if (u_stair.fill_valid_reg) next_beat = u_stair.fill_beat_reg;
    else if (u_stair.hold_valid_reg && u_stair.hold_keep_reg) next_beat = u_stair.hold_beat_reg;
    else if (u_stair.in_frame_reg) next_beat = u_stair.beat_reg;
    else next_beat = 5'd0;
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      if (u_stair.in_valid_reg) assert (next_beat == u_stair.in_beat_reg + 5'd1);
      if (!u_stair.in_valid_reg && u_stair.load_valid_reg)
        assert (next_beat == u_stair.load_beat_reg + 5'd1);
      if (u_stair.in_valid_reg && u_stair.load_valid_reg)
        assert (u_stair.in_beat_reg == u_stair.load_beat_reg + 5'd1);
      if (u_stair.in_frame_reg) assert (u_stair.beat_reg != 5'd0);
      if (u_stair.fill_valid_reg && u_stair.in_frame_reg)
        assert (u_stair.hold_valid_reg && u_stair.hold_keep_reg);
      if (u_stair.hold_valid_reg && u_stair.hold_keep_reg) begin
        assert (u_stair.beat_reg == u_stair.hold_beat_reg + 5'd1);
        assert (u_stair.in_frame_reg == !u_stair.hold_end_reg);
        if (u_stair.fill_valid_reg) assert (u_stair.hold_beat_reg == 5'd0);
      end
      assert (u_stair.ready_reg ==
              (!u_stair.hold_valid_reg && !u_stair.fill_valid_reg && !fresh_reset_reg));
      if (u_stair.take) assert (!u_stair.in_valid_reg || u_stair.in_beat_reg[1:0] == 2'd0);
      if (u_stair.need && (u_stair.fetch_reg || u_stair.kept_reg) &&
          !(u_stair.in_valid_reg && u_stair.in_beat_reg[1:0] == 2'd0))
        assert (u_stair.fetch_address_reg == u_stair.need_address);
      if (u_stair.write_pending_reg) begin
        assert (!u_stair.load_valid_reg || u_stair.load_beat_reg[1:0] == 2'd0);
        if (u_stair.in_valid_reg) assert (u_stair.in_beat_reg[1:0] != 2'd3);
        if (!u_stair.in_valid_reg && !u_stair.load_valid_reg) assert (next_beat[1:0] == 2'd0);
      end
    end
  end

endmodule
