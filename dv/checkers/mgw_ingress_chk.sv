// Ingress checker

`include "mgw_defs.vh"

module mgw_ingress_chk (
    input       clk,
    input       rst_n,
    input       s_axis_llr_tvalid,
    input       s_axis_llr_tready,
    input       s_axis_llr_tuser,
    input       cfg_take,
    input       fill_start,
    input       fill_abort,
    input       fill_free,
    input       in_frame,
    input       complete,
    input       ch_wr_valid,
    input [3:0] ch_wr_stripe,
    input       fill_done,
    input       ev_frame_in,
    input       ev_drop_sof,
    input [1:0] ev_framing_err
);

  localparam [3:0] LAST_STRIPE = `MGW_STRIPES - 1;
  localparam integer WRITE_LAT = `MGW_FB_CH_WR_LAT;
  localparam integer FILL_LAT = `MGW_FILL_LAT;
  localparam integer STRIPE_GAP = `MGW_TILE * `MGW_N / `MGW_LLR_PER_BEAT - 1;

  wire sof_beat = s_axis_llr_tvalid && s_axis_llr_tready && s_axis_llr_tuser;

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

  // Time the fill completion
  a_fill_done_after_last_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fill_done |-> $past(
      ch_wr_valid && ch_wr_stripe == LAST_STRIPE, WRITE_LAT
  ))
  else $error("fill_done not in the RAM write cycle of stripe 15");

  a_last_stripe_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && ch_wr_stripe == LAST_STRIPE |-> ##WRITE_LAT fill_done)
  else $error("stripe 15 written without fill_done");

  a_fill_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && complete |-> ##[1:FILL_LAT] fill_done)
  else $error("fill_done later than MGW_FILL_LAT after beat 127");

  a_frame_in :
  assert property (@(posedge clk) disable iff (!rst_n) ev_frame_in == fill_done)
  else $error("ev_frame_in differs from fill_done");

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
    .cfg_take         (cfg_take),
    .fill_start       (fill_start),
    .fill_abort       (fill_abort),
    .fill_free        (fill_free),
    .in_frame         (in_frame_reg),
    .complete         (complete),
    .ch_wr_valid      (ch_wr_valid),
    .ch_wr_stripe     (ch_wr_stripe),
    .fill_done        (fill_done),
    .ev_frame_in      (ev_frame_in),
    .ev_drop_sof      (ev_drop_sof),
    .ev_framing_err   (ev_framing_err)
);
