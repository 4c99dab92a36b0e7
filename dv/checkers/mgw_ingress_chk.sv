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
    input       cfg_stair,
    input       cfg_take,
    input       dec_drop,
    input       frame_out,
    input       eg_drop,
    input [4:0] held,
    input       fill_start,
    input       fill_abort,
    input       fill_free,
    input       frame_open,
    input       frame_abort,
    input       frame_stair,
    input       in_frame,
    input       complete,
    input       ch_wr_valid,
    input [1:0] ch_wr_set,
    input [3:0] ch_wr_stripe,
    input       ch_wr_stair,
    input       ch_wr_half,
    input [1:0] start_set,
    input [1:0] frame_set,
    input       fill_done,
    input       sc_done,
    input [3:0] fill_rec_block,
    input       fill_rec_cfg_stair,
    input       chain_break,
    input       flush_end,
    input       ev_frame_in,
    input       ev_drop_sof,
    input [1:0] ev_framing_err,
    input       ev_chain_break
);

  localparam [3:0] LAST_STRIPE = `MGW_STRIPES - 1;
  localparam integer DONE_LAT = `MGW_FB_REQ_LEAD - 1;
  localparam integer FILL_LAT = `MGW_FILL_LAT;
  localparam integer STRIPE_GAP = `MGW_TILE * `MGW_N / `MGW_LLR_PER_BEAT - 1;
  localparam integer AGE_LIMIT = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX;
  localparam integer AGE_LIMIT_6 = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX_6;
  localparam integer AGE_LIMIT_S = `MGW_SC_BEATS - 1 + `MGW_SC_GAP;
  localparam integer HELD_MAX = `MGW_SETS + 1;
  localparam integer PERIOD = `MGW_SC_PERIOD;
  localparam integer ROW_GAP = `MGW_SC_ROWS_BEAT - 1;

  wire handshake = s_axis_llr_tvalid && s_axis_llr_tready;
  wire sof_beat = handshake && s_axis_llr_tuser;
  wire [2:0] leaving = 3'(frame_abort) + 3'(dec_drop) + 3'(frame_out) + 3'(eg_drop);
  wire [1:0] cfg_run = cfg_stair ? 2'd2 : {1'b0, cfg_mode};
  wire block_start = sof_beat && cfg_stair && !ev_drop_sof;

  // Follow the frame in progress, its mode and its age
  logic frame_open_reg;
  logic [1:0] frame_run_reg;
  int age_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open_reg <= 1'b0;
      age_reg <= 0;
    end else begin
      age_reg <= age_reg + 1;
      if (frame_abort || complete) frame_open_reg <= 1'b0;
      if (frame_open) begin
        frame_open_reg <= 1'b1;
        frame_run_reg <= cfg_run;
        age_reg <= 1;
      end
    end
  end

  wire [31:0] age_limit = frame_run_reg[1] ? AGE_LIMIT_S : (frame_run_reg[0] ? AGE_LIMIT_6 : AGE_LIMIT);

  // Follow the held frames and blocks and the running mode, from the starts and leave events
  int held_reg;
  logic [1:0] run_mode_reg;
  logic empty_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 0;
      run_mode_reg <= 2'd0;
      empty_reg <= 1'b1;
    end else begin
      held_reg  <= held_reg + int'(frame_open) - int'(leaving);
      empty_reg <= (held_reg + int'(frame_open) - int'(leaving)) == 0;
      if (frame_open) run_mode_reg <= cfg_run;
    end
  end

  // Follow the staircase chain from the completions, breaks and flush ends
  // A chain exists from the cycle after its first block completes until its break, and the drop
  // window runs from the break pulse (X + 1) to flush_end (F - 1).
  logic chain_reg;
  logic window_reg;
  int period_reg;
  logic [3:0] next_block_reg;
  logic [3:0] open_block_reg;
  logic [3:0] done_block_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_reg <= 1'b0;
      window_reg <= 1'b0;
      period_reg <= 1000;
      next_block_reg <= 4'd0;
    end else begin
      if (complete && frame_stair) chain_reg <= 1'b1;
      if (chain_break) chain_reg <= 1'b0;
      window_reg <= (window_reg || chain_break) && !flush_end;
      period_reg <= block_start ? 1 : period_reg + 1;
      if (block_start) next_block_reg <= next_block_reg + 1'b1;
      if (block_start && frame_open) open_block_reg <= next_block_reg;
      if (complete && frame_stair) done_block_reg <= open_block_reg;
    end
  end

  wire window = window_reg || chain_break;

  // Count the beats of the block in progress
  logic [6:0] beat_count_reg;

  always_ff @(posedge clk) begin
    if (frame_open) beat_count_reg <= 7'd1;
    else if (handshake && in_frame && !s_axis_llr_tuser) beat_count_reg <= beat_count_reg + 1'b1;
  end

  // Check a block's writes against its group: beat 4r + 3 gives tile row r two cycles later
  logic [1:0] row_end_reg;
  logic [2:0] row_reg[2];
  logic [3:0] row_block_reg[2];
  logic abort_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_end_reg <= 2'b00;
      abort_seen_reg <= 1'b0;
    end else begin
      row_end_reg[0] <= 1'b0;
      row_end_reg[1] <= row_end_reg[0] && !frame_abort;
      row_reg[1] <= row_reg[0];
      row_block_reg[1] <= row_block_reg[0];
      if (handshake && frame_open_reg && frame_stair && !s_axis_llr_tuser && in_frame &&
          !frame_abort && beat_count_reg[1:0] == 2'd3) begin
        row_end_reg[0] <= 1'b1;
        row_reg[0] <= beat_count_reg[4:2];
        row_block_reg[0] <= open_block_reg;
      end
    end
  end


  // Follow the reset with ready
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axis_llr_tready)
  else $error("tready high after a reset cycle");

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n |=> s_axis_llr_tready)
  else $error("tready low after reset release");

  // Space stripe writes by 8 beats, and a block's tile-row writes by 4
  a_stripe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && !ch_wr_stair |=> !ch_wr_valid [* STRIPE_GAP])
  else $error("two stripe writes closer than 8 cycles");

  a_row_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && ch_wr_stair |=> !ch_wr_valid [* ROW_GAP])
  else $error("two tile-row writes closer than 4 cycles");

  // Write tile row r of block j to set j[2:1], half j[0], address {j[3], r}
  a_row_write_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && ch_wr_stair |-> row_end_reg[1] &&
      ch_wr_set == row_block_reg[1][2:1] && ch_wr_half == row_block_reg[1][0] &&
      ch_wr_stripe == {row_block_reg[1][3], row_reg[1]})
  else
    $error(
        "tile-row write to set %0d half %0d address %0d, not the block's own row",
        ch_wr_set,
        ch_wr_half,
        ch_wr_stripe
    );

  a_row_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && row_end_reg[1] |-> ch_wr_valid && ch_wr_stair)
  else $error("tile row of a block not written two cycles after its fourth beat");

  // Complete a block at sc_done and count it three cycles later
  a_sc_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && complete |=> sc_done == $past(
      frame_stair
  ) && fill_done == 1'b0)
  else $error("sc_done not the cycle after beat 31 of a block, or given for a frame");

  a_sc_done_record :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && sc_done |->
      fill_rec_block == done_block_reg && fill_rec_cfg_stair ##3 ev_frame_in)
  else
    $error(
        "sc_done with block %0d, expected %0d, or not counted 3 cycles later",
        fill_rec_block,
        done_block_reg
    );

  a_no_alloc_for_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> !(fill_start && cfg_stair) && !(fill_abort && frame_stair))
  else $error("allocator handshake for a staircase block");

  // Drop every start of frame in the window and the one that cuts a block of a chain
  a_window_drop :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && sof_beat && window |-> ev_drop_sof)
  else $error("start of frame taken during a flush");

  a_chain_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sof_beat && in_frame && chain_reg |-> ev_drop_sof ##1 chain_break)
  else $error("start of frame cut a block of a chain without a drop and a break");

  a_block_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sof_beat && cfg_stair && !window && !(in_frame && chain_reg) &&
      (empty_reg || run_mode_reg == 2'd2) |-> !ev_drop_sof)
  else $error("block start dropped outside a flush");

  // Break a chain by its timeout, or by an abort while it exists, and never otherwise
  a_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && chain_reg && !chain_break && period_reg == PERIOD && !block_start |=> chain_break)
  else $error("no break after %0d cycles without a block start", PERIOD);

  a_abort_breaks :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && chain_reg && !chain_break && ev_framing_err != 2'd0 |=> chain_break)
  else $error("framing error in a chain without a break");

  a_break_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && chain_break |-> $past(
      chain_reg && (ev_framing_err != 2'd0 || (period_reg == PERIOD && !block_start))
  ))
  else $error("chain break without an abort or a timeout");

  a_break_event :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> ev_chain_break == chain_break)
  else $error("ev_chain_break differs from chain_break");

  // Write only into the set of an aborted frame after its abort
  // Stripe 15 can still be written for the complete frame before it. A write requested in the cycle of its frame's abort or the next still lands. It is harmless
  // because it goes to the aborted frame's own set, the next frame in that set writes no stripe
  // for 8 cycles (above), and a fill completes only after stripes 0 to 14 were requested since the
  // frame's start (below). So no decoded frame reads a stripe of the aborted frame.
  a_abort_write_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_abort |-> (!ch_wr_valid || ch_wr_stripe == LAST_STRIPE ||
      ch_wr_set == frame_set) ##1
      (!ch_wr_valid || ch_wr_stripe == LAST_STRIPE || ch_wr_set == $past(
      frame_set
  )))
  else $error("write into another set than that of the frame aborted just before");

  // Follow the stripes requested for each set since the start of its frame
  // A request in the cycle of a start into its set belongs to the frame before.
  logic [`MGW_STRIPES-1:0] written_reg[`MGW_SETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < `MGW_SETS; set++) written_reg[set] <= '0;
    end else begin
      if (ch_wr_valid && !ch_wr_stair) written_reg[ch_wr_set][ch_wr_stripe] <= 1'b1;
      if (fill_start) written_reg[start_set] <= '0;
    end
  end

  a_last_stripe_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && !ch_wr_stair && ch_wr_stripe == LAST_STRIPE |->
      written_reg[ch_wr_set] == {1'b0, {(`MGW_STRIPES - 1) {1'b1}}})
  else $error("stripe 15 requested before stripes 0 to 14 of its frame");

  // Time the fill completion a cycle ahead of the RAM write of stripe 15
  a_fill_done_after_last_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fill_done |-> $past(
      ch_wr_valid && !ch_wr_stair && ch_wr_stripe == LAST_STRIPE, DONE_LAT
  ))
  else $error("fill_done not a cycle before the RAM write of stripe 15");

  a_last_stripe_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ch_wr_valid && !ch_wr_stair && ch_wr_stripe == LAST_STRIPE |-> ##DONE_LAT fill_done)
  else $error("stripe 15 written without fill_done");

  a_fill_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && complete && !frame_stair |-> ##(FILL_LAT - 1) fill_done)
  else $error("fill_done not MGW_FILL_LAT - 1 cycles after beat 127");

  a_frame_in :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> ev_frame_in == ($past(
      fill_done
  ) || $past(
      sc_done, 3
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  )))
  else $error("ev_frame_in not in the RAM write cycle of stripe 15");

  // Time the idle allowance by the frame's mode
  a_idle_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && frame_open_reg && in_frame && age_reg == age_limit |-> frame_abort || complete)
  else $error("frame still open after its idle allowance");

  a_idle_abort_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && frame_abort && !handshake |-> frame_open_reg && age_reg == age_limit)
  else $error("idle abort before the allowance ran out");

  a_frame_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> frame_open_reg == in_frame)
  else $error("frame state differs from the allocator handshakes");

  // Drop a start of frame of another mode while frames or blocks are held
  a_mode_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sof_beat && !empty_reg && cfg_run != run_mode_reg |-> ev_drop_sof && !frame_open)
  else $error("start of frame of another mode taken while the decoder holds a frame");

  a_mode_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sof_beat && !cfg_stair && (empty_reg || cfg_run == run_mode_reg) &&
      (in_frame || fill_free) |-> !ev_drop_sof && (fill_start || s_axis_llr_tlast))
  else $error("start of frame dropped though its mode may run");

  a_start_in_running_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && frame_open && !empty_reg |-> cfg_run == run_mode_reg)
  else $error("frame started in a mode other than the running mode");

  // Keep the held count within the frames that can be held
  a_held_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> 32'(held) + 32'(frame_open) >= 32'(leaving))
  else $error("more frames leave than the decoder holds");

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && run_mode_reg != 2'd2 |-> held <= 5'(HELD_MAX))
  else $error("decoder holds more frames than its sets and egress can");

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> int'(held) == held_reg)
  else $error("held count differs from the frames started and left");

  // Check the allocator handshakes
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fill_start |-> fill_free || fill_abort)
  else $error("fill_start on an occupied set");

  a_abort_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && frame_abort |-> in_frame && ev_framing_err != 2'd0)
  else $error("abort outside a frame or without a framing error");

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
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_llr_tvalid (s_axis_llr_tvalid),
    .s_axis_llr_tready (s_axis_llr_tready),
    .s_axis_llr_tuser  (s_axis_llr_tuser[0]),
    .s_axis_llr_tlast  (s_axis_llr_tlast),
    .cfg_mode          (cfg_next[`MGW_CFG_MODE]),
    .cfg_stair         (cfg_next[`MGW_CFG_STAIR]),
    .cfg_take          (cfg_take),
    .dec_drop          (dec_drop),
    .frame_out         (frame_out),
    .eg_drop           (eg_drop),
    .held              (held),
    .fill_start        (fill_start),
    .fill_abort        (fill_abort),
    .fill_free         (fill_free),
    .frame_open        (sof_open),
    .frame_abort       (abort),
    .frame_stair       (frame_cfg_reg[`MGW_CFG_STAIR]),
    .in_frame          (in_frame_reg),
    .complete          (complete),
    .ch_wr_valid       (ch_wr_valid),
    .ch_wr_set         (ch_wr_set),
    .ch_wr_stripe      (ch_wr_stripe),
    .ch_wr_stair       (ch_wr_stair),
    .ch_wr_half        (ch_wr_half),
    .start_set         (start_set),
    .frame_set         (frame_set_reg),
    .fill_done         (fill_done),
    .sc_done           (sc_done),
    .fill_rec_block    (fill_rec_block),
    .fill_rec_cfg_stair(fill_rec_cfg[`MGW_CFG_STAIR]),
    .chain_break       (chain_break),
    .flush_end         (flush_end),
    .ev_frame_in       (ev_frame_in),
    .ev_drop_sof       (ev_drop_sof),
    .ev_framing_err    (ev_framing_err),
    .ev_chain_break    (ev_chain_break)
);
