// Ingress checker

`include "mgw_defs.vh"

module mgw_ingress_chk (
    input       clk,
    input       rst_n,
    input       s_axis_llr_tvalid,
    input       s_axis_llr_tready,
    input       s_axis_llr_tuser,
    input       s_axis_llr_tlast,
    input       cfg_mode,
    input       cfg_take,
    input       dec_drop,
    input       frame_out,
    input [2:0] held,
    input       fill_start,
    input       fill_abort,
    input       fill_free,
    input       in_frame,
    input       complete,
    input       ch_wr_valid,
    input [1:0] ch_wr_set,
    input [3:0] ch_wr_stripe,
    input [1:0] start_set,
    input [1:0] frame_set,
    input       fill_done,
    input       ev_frame_in,
    input       ev_drop_sof,
    input [1:0] ev_framing_err
);

  localparam [3:0] LAST_STRIPE = `MGW_STRIPES - 1;
  localparam integer DONE_LAT = `MGW_FB_REQ_LEAD - 1;
  localparam integer FILL_LAT = `MGW_FILL_LAT;
  localparam integer STRIPE_GAP = `MGW_TILE * `MGW_N / `MGW_LLR_PER_BEAT - 1;
  localparam integer AGE_LIMIT = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX;
  localparam integer AGE_LIMIT_6 = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX_6;
  localparam integer HELD_MAX = `MGW_SETS + 1;

  wire handshake = s_axis_llr_tvalid && s_axis_llr_tready;
  wire sof_beat = handshake && s_axis_llr_tuser;
  wire [1:0] leaving = 2'(fill_abort) + 2'(dec_drop) + 2'(frame_out);

  // Follow the frame in progress, its mode and its age
  logic frame_open_reg;
  logic frame_mode_reg;
  int age_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open_reg <= 1'b0;
      age_reg <= 0;
    end else begin
      age_reg <= age_reg + 1;
      if (fill_abort || complete) frame_open_reg <= 1'b0;
      if (fill_start) begin
        frame_open_reg <= 1'b1;
        frame_mode_reg <= cfg_mode;
        age_reg <= 1;
      end
    end
  end

  wire [31:0] age_limit = frame_mode_reg ? AGE_LIMIT_6 : AGE_LIMIT;

  // Follow the held frames and the running mode, from the allocator and leave events
  int held_reg;
  logic run_mode_reg;
  logic empty_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 0;
      run_mode_reg <= `MGW_MODE_4;
      empty_reg <= 1'b1;
    end else begin
      held_reg  <= held_reg + int'(fill_start) - int'(leaving);
      empty_reg <= (held_reg + int'(fill_start) - int'(leaving)) == 0;
      if (fill_start) run_mode_reg <= cfg_mode;
    end
  end

  // Follow the reset with ready
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axis_llr_tready)
  else $error("tready high after a reset cycle");

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n |=> s_axis_llr_tready)
  else $error("tready low after reset release");

  // Space stripe writes by 8 beats
  a_stripe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ch_wr_valid |=> !ch_wr_valid [* STRIPE_GAP])
  else $error("two stripe writes closer than 8 cycles");

  // Write only into the set of an aborted frame after its abort
  // Stripe 15 can still be written for the complete frame before it. A write requested in the cycle of its frame's abort or the next still lands. It is harmless
  // because it goes to the aborted frame's own set, the next frame in that set writes no stripe
  // for 8 cycles (above), and a fill completes only after stripes 0 to 14 were requested since the
  // frame's start (below). So no decoded frame reads a stripe of the aborted frame.
  a_abort_write_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_abort |-> (!ch_wr_valid || ch_wr_stripe == LAST_STRIPE ||
      ch_wr_set == frame_set) ##1
      (!ch_wr_valid || ch_wr_stripe == LAST_STRIPE || ch_wr_set == $past(frame_set)))
  else $error("write into another set than that of the frame aborted just before");

  // Follow the stripes requested for each set since the start of its frame
  // A request in the cycle of a start into its set belongs to the frame before.
  logic [`MGW_STRIPES-1:0] written_reg[`MGW_SETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < `MGW_SETS; set++) written_reg[set] <= '0;
    end else begin
      if (ch_wr_valid) written_reg[ch_wr_set][ch_wr_stripe] <= 1'b1;
      if (fill_start) written_reg[start_set] <= '0;
    end
  end

  a_last_stripe_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && ch_wr_stripe == LAST_STRIPE |->
      written_reg[ch_wr_set] == {1'b0, {(`MGW_STRIPES - 1) {1'b1}}})
  else $error("stripe 15 requested before stripes 0 to 14 of its frame");

  // Time the fill completion a cycle ahead of the RAM write of stripe 15
  a_fill_done_after_last_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fill_done |-> $past(
      ch_wr_valid && ch_wr_stripe == LAST_STRIPE, DONE_LAT
  ))
  else $error("fill_done not a cycle before the RAM write of stripe 15");

  a_last_stripe_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && ch_wr_stripe == LAST_STRIPE |-> ##DONE_LAT fill_done)
  else $error("stripe 15 written without fill_done");

  a_fill_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && complete |-> ##(FILL_LAT - 1) fill_done)
  else $error("fill_done not MGW_FILL_LAT - 1 cycles after beat 127");

  a_frame_in :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) |-> ev_frame_in == $past(fill_done))
  else $error("ev_frame_in not in the RAM write cycle of stripe 15");

  // Time the idle allowance by the frame's mode
  a_idle_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && frame_open_reg && in_frame && age_reg == age_limit |-> fill_abort || complete)
  else $error("frame still open after its idle allowance");

  a_idle_abort_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_abort && !handshake |-> frame_open_reg && age_reg == age_limit)
  else $error("idle abort before the allowance ran out");

  a_frame_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> frame_open_reg == in_frame)
  else $error("frame state differs from the allocator handshakes");

  // Drop a start of frame of the other mode while frames are held
  a_mode_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sof_beat && !empty_reg && cfg_mode != run_mode_reg |-> ev_drop_sof && !fill_start)
  else $error("start of frame of the other mode taken while the decoder holds a frame");

  a_mode_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sof_beat && (empty_reg || cfg_mode == run_mode_reg) && (in_frame || fill_free) |->
      !ev_drop_sof && (fill_start || s_axis_llr_tlast))
  else $error("start of frame dropped though its mode may run");

  a_start_in_running_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_start && !empty_reg |-> cfg_mode == run_mode_reg)
  else $error("frame started in a mode other than the running mode");

  // Keep the held count within the frames that can be held
  a_held_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> 32'(held) + 32'(fill_start) >= 32'(leaving))
  else $error("more frames leave than the decoder holds");

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> held <= 3'(HELD_MAX))
  else $error("decoder holds more frames than its sets and egress can");

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> int'(held) == held_reg)
  else $error("held count differs from the frames started and left");

  // Check the allocator handshakes
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fill_start |-> fill_free || fill_abort)
  else $error("fill_start on an occupied set");

  a_abort_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fill_abort |-> in_frame && ev_framing_err != 2'd0)
  else $error("fill_abort outside a frame or without a framing error");

  a_drop_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ev_drop_sof |-> !fill_start)
  else $error("dropped start of frame took a set");

  a_take_on_sof :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cfg_take |-> sof_beat)
  else $error("cfg_take without a start-of-frame beat");

  a_sof_takes_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && sof_beat |-> cfg_take)
  else $error("start-of-frame beat without cfg_take");

endmodule

bind mgw_ingress mgw_ingress_chk u_ingress_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_llr_tvalid(s_axis_llr_tvalid),
    .s_axis_llr_tready(s_axis_llr_tready),
    .s_axis_llr_tuser (s_axis_llr_tuser[0]),
    .s_axis_llr_tlast (s_axis_llr_tlast),
    .cfg_mode         (cfg_next[`MGW_CFG_MODE]),
    .cfg_take         (cfg_take),
    .dec_drop         (dec_drop),
    .frame_out        (frame_out),
    .held             (held),
    .fill_start       (fill_start),
    .fill_abort       (fill_abort),
    .fill_free        (fill_free),
    .in_frame         (in_frame_reg),
    .complete         (complete),
    .ch_wr_valid      (ch_wr_valid),
    .ch_wr_set        (ch_wr_set),
    .ch_wr_stripe     (ch_wr_stripe),
    .start_set        (start_set),
    .frame_set        (frame_set_reg),
    .fill_done        (fill_done),
    .ev_frame_in      (ev_frame_in),
    .ev_drop_sof      (ev_drop_sof),
    .ev_framing_err   (ev_framing_err)
);
