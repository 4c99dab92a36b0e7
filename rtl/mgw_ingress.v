// LLR stream ingress

`include "mgw_defs.vh"

module mgw_ingress #(
    parameter HARD = 0
) (
    input                                            clk,
    input                                            rst_n,
    input                                            s_axis_llr_tvalid,
    output                                           s_axis_llr_tready,
    input  [  `MGW_LLR_PER_BEAT*`MGW_IN_W(HARD)-1:0] s_axis_llr_tdata,
    input  [                                    0:0] s_axis_llr_tuser,
    input                                            s_axis_llr_tlast,
    input  [                       `MGW_STAMP_W-1:0] time_now,
    input  [                         `MGW_CFG_W-1:0] cfg_next,
    output                                           cfg_take,
    input  [                         `MGW_SET_W-1:0] fill_set,
    input                                            fill_free,
    input                                            dec_drop,
    input                                            frame_out,
    input                                            eg_drop,
    input                                            flush_end,
    output                                           fill_start,
    output                                           fill_abort,
    output                                           ch_wr_valid,
    output [                         `MGW_SET_W-1:0] ch_wr_set,
    output [                                    3:0] ch_wr_stripe,
    output                                           ch_wr_stair,
    output                                           ch_wr_half,
    output [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_wr_data,
    output                                           fill_done,
    output                                           sc_done,
    output [                         `MGW_SET_W-1:0] fill_rec_set,
    output [                         `MGW_SEQ_W-1:0] fill_rec_seq,
    output [                       `MGW_STAMP_W-1:0] fill_rec_stamp,
    output [                         `MGW_CFG_W-1:0] fill_rec_cfg,
    output [                    `MGW_SC_BLOCK_W-1:0] fill_rec_block,
    output                                           chain_break,
    output                                           ev_frame_in,
    output                                           ev_drop_sof,
    output [                                    1:0] ev_framing_err,
    output                                           ev_chain_break
);

  localparam integer CH_W = `MGW_CH_W(HARD);
  localparam integer BEAT_W = `MGW_LLR_PER_BEAT * CH_W;
  localparam integer STAGE_W = `MGW_STRIPES * `MGW_N * CH_W;
  localparam integer INDEX_W = 7;
  localparam integer PAIR_W = 3;
  localparam integer PAIRS = 1 << PAIR_W;
  localparam integer STRIPE_W = 4;
  localparam integer AGE_W = 8;
  localparam integer WORDS = `MGW_BANKS;
  localparam integer ROW = `MGW_N;
  localparam integer COPIES = `MGW_TILE;
  localparam integer COPY_W = BEAT_W / COPIES;
  localparam integer LAST_BEAT_N = `MGW_BEATS_IN - 1;
  localparam integer LAST_BEAT_S_N = `MGW_SC_BEATS - 1;
  localparam integer LAST_STRIPE_N = `MGW_STRIPES - 1;
  localparam integer AGE_LIMIT_N = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX;
  localparam integer AGE_LIMIT_6_N = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX_6;
  localparam integer AGE_LIMIT_S_N = `MGW_SC_BEATS - 1 + `MGW_SC_GAP;
  localparam [INDEX_W-1:0] LAST_BEAT = LAST_BEAT_N[INDEX_W-1:0];
  localparam [INDEX_W-1:0] LAST_BEAT_S = LAST_BEAT_S_N[INDEX_W-1:0];
  localparam [PAIR_W-1:0] LAST_PAIR = {PAIR_W{1'b1}};
  localparam [STRIPE_W-1:0] LAST_STRIPE = LAST_STRIPE_N[STRIPE_W-1:0];
  localparam [AGE_W-1:0] AGE_BEFORE_LIMIT = AGE_LIMIT_N[AGE_W-1:0] - 1'b1;
  localparam [AGE_W-1:0] AGE_BEFORE_LIMIT_6 = AGE_LIMIT_6_N[AGE_W-1:0] - 1'b1;
  localparam [AGE_W-1:0] AGE_BEFORE_LIMIT_S = AGE_LIMIT_S_N[AGE_W-1:0] - 1'b1;

  // Staircase blocks: rows a beat, tile rows and the block-start period
  localparam integer BLOCK_W = `MGW_SC_BLOCK_W;
  localparam integer QUAD_W = 2;
  localparam integer HALF_WORDS = WORDS / 2;
  localparam integer PERIOD_W = 6;
  localparam [QUAD_W-1:0] LAST_QUAD = {QUAD_W{1'b1}};
  localparam [2:0] LAST_TILE_ROW = 3'd7;
  localparam [PERIOD_W-1:0] PERIOD = `MGW_SC_PERIOD;
  localparam [PERIOD_W-1:0] PERIOD_MAX = {PERIOD_W{1'b1}};

  // Running modes
  localparam [1:0] RUN_4 = 2'b00;
  localparam [1:0] RUN_6 = 2'b01;
  localparam [1:0] RUN_STAIR = 2'b10;

  // Hold count, wide enough for every block between its start and its copy plus the egress store
  localparam integer HELD_W = 5;
  localparam integer LEAVING_MAX = 4;

  // Track the stream and the frame
  reg tready_reg;
  reg in_frame_reg;
  reg in_frame_next;
  reg [INDEX_W-1:0] beat_reg;
  reg [INDEX_W-1:0] beat_next;
  reg [AGE_W-1:0] age_reg;
  reg [AGE_W-1:0] age_next;
  reg at_limit_reg;
  reg [`MGW_SEQ_W-1:0] seq_reg;
  reg [`MGW_SET_W-1:0] frame_set_reg;
  reg [`MGW_SEQ_W-1:0] frame_seq_reg;
  reg [`MGW_STAMP_W-1:0] frame_stamp_reg;
  reg [`MGW_CFG_W-1:0] frame_cfg_reg;
  reg [BLOCK_W-1:0] frame_block_reg;
  reg [BLOCK_W-1:0] block_reg;

  // Follow the staircase chain and the flush after its break
  reg chain_reg;
  reg flush_reg;
  reg chain_break_reg;
  reg [PERIOD_W-1:0] period_reg;
  reg period_end_reg;

  // Follow the frames the decoder holds and its running mode
  // The events of a cycle are registered and summed in the next one, so that the count and the
  // mode check load nothing from the late stream inputs. held is the exact count of the current
  // cycle: the frames started and not left in an earlier cycle.
  reg [HELD_W-1:0] held_base_reg;
  reg held_open_reg;
  reg held_abort_reg;
  reg held_drop_reg;
  reg held_out_reg;
  reg held_eg_drop_reg;
  reg [1:0] run_mode_reg;
  wire [HELD_W-1:0] held = held_base_reg + {{(HELD_W - 1) {1'b0}}, held_open_reg} -
      {{(HELD_W - 1) {1'b0}}, held_abort_reg} - {{(HELD_W - 1) {1'b0}}, held_drop_reg} -
      {{(HELD_W - 1) {1'b0}}, held_out_reg} - {{(HELD_W - 1) {1'b0}}, held_eg_drop_reg};

  // Tell an empty decoder without the sum
  // The mode check would otherwise wait for the whole sum of held. held_base_small_reg[k] is set
  // when held_base_reg is k, and held is zero exactly when the base equals the frames leaving
  // less the frame opened, which is at most four.
  reg [LEAVING_MAX:0] held_base_small_reg;
  wire [2:0] leaving = {2'b00, held_abort_reg} + {2'b00, held_drop_reg} + {2'b00, held_out_reg} +
      {2'b00, held_eg_drop_reg};
  wire [LEAVING_MAX:0] base_when_empty = ({{LEAVING_MAX{1'b0}}, 1'b1} << leaving) >> held_open_reg;
  wire held_zero = |(held_base_small_reg & base_when_empty);

  // Stage the scaled beats
  reg scale_valid_reg;
  reg [INDEX_W-1:0] scale_beat_reg;
  reg [`MGW_SET_W-1:0] scale_set_reg;
  reg scale_stair_reg;
  reg [BLOCK_W-1:0] scale_block_reg;
  wire [STAGE_W-1:0] staging;
  reg ch_wr_valid_reg;
  reg [`MGW_SET_W-1:0] ch_wr_set_reg;
  reg [STRIPE_W-1:0] ch_wr_stripe_reg;
  reg ch_wr_stair_reg;
  reg ch_wr_half_reg;
  reg frame_in_reg;

  // Keep the record of a completed frame
  reg fill_done_reg;
  reg block_done_reg;
  reg sc_done_reg;
  reg [BLOCK_W-1:0] rec_block_reg;
  reg [`MGW_SET_W-1:0] rec_set_reg;
  reg [`MGW_SEQ_W-1:0] rec_seq_reg;
  reg [`MGW_STAMP_W-1:0] rec_stamp_reg;
  reg [`MGW_CFG_W-1:0] rec_cfg_reg;

  wire [BEAT_W-1:0] scaled;

  // Classify the beat
  // A beat on the edge that samples the reset is discarded by the reset of every register here.
  // Only the commit take and the monitor events, which leave the reset domain, are gated by
  // rst_n, so that the late reset input stays off the start-of-frame decision.
  wire handshake = s_axis_llr_tvalid && tready_reg;
  wire sof_beat = handshake && s_axis_llr_tuser[0];
  wire data_beat = handshake && !s_axis_llr_tuser[0] && in_frame_reg;
  wire frame_stair = frame_cfg_reg[`MGW_CFG_STAIR];
  wire at_last_beat = (beat_reg == (frame_stair ? LAST_BEAT_S : LAST_BEAT));
  wire data_good = data_beat && (s_axis_llr_tlast == at_last_beat);
  wire data_bad = data_beat && (s_axis_llr_tlast != at_last_beat);
  wire complete = data_good && at_last_beat;
  wire timeout = in_frame_reg && !handshake && at_limit_reg;
  wire timeout_beat = data_good && !at_last_beat && at_limit_reg;

  // Decide the start-of-frame outcome
  // The mode check comes from registers alone, because this decision already enables the frame
  // record and the set pointer from the late stream inputs. A staircase block takes no set, and
  // a start of frame that cuts a block of a chain, or comes during a flush, is dropped.
  wire sof_stair = cfg_next[`MGW_CFG_STAIR];
  wire [1:0] sof_mode = sof_stair ? RUN_STAIR : (cfg_next[`MGW_CFG_MODE] ? RUN_6 : RUN_4);
  wire mode_block = !held_zero && (sof_mode != run_mode_reg);
  wire no_set = !sof_stair && !in_frame_reg && !fill_free;
  wire chain_cut = chain_reg && in_frame_reg;
  wire sof_drop = sof_beat && (no_set || mode_block || flush_reg || chain_cut);
  wire sof_take = sof_beat && !no_set && !mode_block && !flush_reg && !chain_cut;
  wire sof_open = sof_take && !s_axis_llr_tlast;
  wire sof_cut = sof_beat && in_frame_reg;
  wire sof_single = sof_take && s_axis_llr_tlast;
  wire block_start = sof_take && sof_stair;
  wire [`MGW_SET_W-1:0] start_set = sof_cut ? frame_set_reg : fill_set;

  // Decide the abort
  wire abort = in_frame_reg && (data_bad || timeout || timeout_beat || sof_cut);
  wire accept = sof_open || (data_good && !timeout_beat);

  // Break the chain on an abort, or when no block starts within the period of the last start
  // A chain exists only in the staircase mode, so the aborted frame is a block of the chain.
  wire break_abort = chain_reg && (abort || sof_single);
  wire break_timeout = chain_reg && period_end_reg && !block_start;
  wire break_now = break_abort || break_timeout;

  assign s_axis_llr_tready = tready_reg;
  assign cfg_take = sof_beat && rst_n;
  assign fill_start = sof_open && !sof_stair;
  assign fill_abort = abort && !frame_stair;
  assign ev_drop_sof = sof_drop && rst_n;
  // Count a one-beat frame that cuts a frame as two errors
  assign ev_framing_err = rst_n ? ({1'b0, abort} + {1'b0, sof_single}) : 2'b00;

  // Compute the next frame state
  always @* begin
    in_frame_next = in_frame_reg;
    beat_next = beat_reg;
    age_next = age_reg + 1'b1;

    if (abort || complete) begin
      in_frame_next = 1'b0;
    end
    // Count data beats apart from the start of frame, so that the late start decision only
    // selects the result and stays off the carry of the count.
    if (data_good && !timeout_beat) begin
      beat_next = beat_reg + 1'b1;
    end
    if (sof_open) begin
      in_frame_next = 1'b1;
      beat_next = {{(INDEX_W - 1) {1'b0}}, 1'b1};
      age_next = {{(AGE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Flag the last cycle of the idle allowance a cycle ahead
  wire frame_mode = frame_cfg_reg[`MGW_CFG_MODE];
  wire [AGE_W-1:0] age_before_limit = frame_stair ? AGE_BEFORE_LIMIT_S :
      (frame_mode ? AGE_BEFORE_LIMIT_6 : AGE_BEFORE_LIMIT);
  wire limit_next = !sof_open && (age_reg == age_before_limit);

  // Update the frame state
  always @(posedge clk) begin
    if (!rst_n) begin
      tready_reg <= 1'b0;
      in_frame_reg <= 1'b0;
      beat_reg <= {INDEX_W{1'b0}};
      age_reg <= {AGE_W{1'b0}};
      at_limit_reg <= 1'b0;
      seq_reg <= {`MGW_SEQ_W{1'b0}};
    end else begin
      tready_reg <= 1'b1;
      in_frame_reg <= in_frame_next;
      beat_reg <= beat_next;
      if (in_frame_next) begin
        age_reg <= age_next;
        at_limit_reg <= limit_next;
      end
      if (sof_beat) begin
        seq_reg <= seq_reg + 1'b1;
      end
    end
  end

  // Count the held frames and blocks
  // Up to three frames leave in one cycle: one aborted here, one dropped at its decode start
  // and one whose last output beat is taken. In the staircase mode a block dropped at its egress
  // copy takes the place of the decode-start drop.
  wire [1:0] run_mode_next = sof_open ? sof_mode : run_mode_reg;

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_base_reg       <= {HELD_W{1'b0}};
      held_base_small_reg <= {{LEAVING_MAX{1'b0}}, 1'b1};
      held_open_reg       <= 1'b0;
      held_abort_reg      <= 1'b0;
      held_drop_reg       <= 1'b0;
      held_out_reg        <= 1'b0;
      held_eg_drop_reg    <= 1'b0;
      run_mode_reg        <= RUN_4;
    end else begin
      held_base_reg <= held;
      for (k = 0; k <= LEAVING_MAX; k = k + 1) begin
        held_base_small_reg[k] <= (held == k[HELD_W-1:0]);
      end
      held_open_reg    <= sof_open;
      held_abort_reg   <= abort;
      held_drop_reg    <= dec_drop;
      held_out_reg     <= frame_out;
      held_eg_drop_reg <= eg_drop;
      run_mode_reg     <= run_mode_next;
    end
  end

  // Capture the frame record at its start
  always @(posedge clk) begin
    if (sof_open) begin
      frame_set_reg   <= start_set;
      frame_seq_reg   <= seq_reg;
      frame_stamp_reg <= time_now;
      frame_cfg_reg   <= cfg_next;
      frame_block_reg <= block_reg;
    end
  end

  // Number the block starts and time the period from the last one
  wire [PERIOD_W-1:0] period_next = block_start ? {{(PERIOD_W - 1) {1'b0}}, 1'b1} :
      (period_reg == PERIOD_MAX ? PERIOD_MAX : period_reg + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      block_reg      <= {BLOCK_W{1'b0}};
      period_reg     <= PERIOD_MAX;
      period_end_reg <= 1'b0;
    end else begin
      if (block_start) begin
        block_reg <= block_reg + 1'b1;
      end
      period_reg     <= period_next;
      period_end_reg <= (period_next == PERIOD);
    end
  end

  // Open a chain with its first complete block and hold the drop window until the flush ends
  // A start of frame in the cycle of flush_end is still dropped, because the flag clears at its
  // edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg       <= 1'b0;
      flush_reg       <= 1'b0;
      chain_break_reg <= 1'b0;
    end else begin
      if (complete && frame_stair) begin
        chain_reg <= 1'b1;
      end
      if (break_now) begin
        chain_reg <= 1'b0;
      end
      if (flush_end) begin
        flush_reg <= 1'b0;
      end
      if (break_now) begin
        flush_reg <= 1'b1;
      end
      chain_break_reg <= break_now;
    end
  end

  // Scale the beat
  // Every handshake loads the scaler's input and every start of frame its scale, so that the
  // framing and mode decisions stay off these wide enables. A discarded beat is never marked
  // valid below, and a dropped start of frame leaves no frame that uses the old scale. The
  // enables take their own copy of the ready flag, which keeps their buffer trees off the
  // handshake of the framing logic. Synthesis must not merge the copy.
  (* keep *) reg load_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_ready_reg <= 1'b0;
    end else begin
      load_ready_reg <= 1'b1;
    end
  end

  wire load_beat = s_axis_llr_tvalid && load_ready_reg;

  mgw_in_scale #(
      .HARD(HARD)
  ) u_scale (
      .clk       (clk),
      .in_valid  (load_beat),
      .in_data   (s_axis_llr_tdata),
      .scale_load(load_beat && s_axis_llr_tuser[0]),
      .scale     (cfg_next[`MGW_CFG_SCALE]),
      .out_ch    (scaled)
  );

  // Request a stripe write after its eighth beat, or a tile-row write after its fourth
  // The request leaves two cycles ahead of the RAM write, so an abort cancels it only while the
  // beat is in the scaler's first stage. A write whose frame aborts in the cycle of its request
  // or the next still lands in the aborted frame's set, with that frame's own data. This is
  // harmless. The engine reads a channel store only for a frame whose fill completed, and the
  // set's previous frame was launched after its last engine read. The next frame in the set
  // requests its first write at least 9 cycles after its start and writes all 16 stripes before
  // it can be decoded. An aborted block's late write lands in its own block slot, which no pair
  // of the chain or its flush reads, because the block is never part of a pair.
  wire stripe_end = scale_valid_reg && (scale_stair_reg ? (scale_beat_reg[QUAD_W-1:0] == LAST_QUAD) :
      (scale_beat_reg[PAIR_W-1:0] == LAST_PAIR));

  // Register the request and the fill completion
  // fill_done leads the last stripe's RAM write by a cycle, because the scheduler decides the
  // start in that cycle. The monitor still counts the frame in the cycle of the write.
  // A staircase block is complete for the scheduler at sc_done, three cycles before its last
  // write, and the product scheduler never sees it.
  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
      ch_wr_valid_reg <= 1'b0;
      fill_done_reg   <= 1'b0;
      block_done_reg  <= 1'b0;
      frame_in_reg    <= 1'b0;
      sc_done_reg     <= 1'b0;
    end else begin
      scale_valid_reg <= accept;
      ch_wr_valid_reg <= stripe_end && !abort;
      fill_done_reg <= ch_wr_valid_reg && !ch_wr_stair_reg && (ch_wr_stripe_reg == LAST_STRIPE);
      block_done_reg  <= ch_wr_valid_reg && ch_wr_stair_reg && (ch_wr_stripe_reg[2:0] == LAST_TILE_ROW);
      frame_in_reg <= fill_done_reg || block_done_reg;
      sc_done_reg <= complete && frame_stair;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      scale_beat_reg  <= sof_open ? {INDEX_W{1'b0}} : beat_reg;
      scale_set_reg   <= sof_open ? start_set : frame_set_reg;
      scale_stair_reg <= sof_open ? sof_stair : frame_stair;
      scale_block_reg <= sof_open ? block_reg : frame_block_reg;
    end
  end

  // Address a block's tile row in its group: set j[2:1], bank half j[0], address {j[3], r}
  always @(posedge clk) begin
    if (scale_valid_reg) begin
      ch_wr_set_reg <= scale_stair_reg ? scale_block_reg[2:1] : scale_set_reg;
      ch_wr_stripe_reg <= scale_stair_reg ? {scale_block_reg[3], scale_beat_reg[QUAD_W+2:QUAD_W]} :
          scale_beat_reg[INDEX_W-1:PAIR_W];
      ch_wr_stair_reg <= scale_stair_reg;
      ch_wr_half_reg <= scale_stair_reg && scale_block_reg[0];
    end
  end

  // Decode the staging slots a cycle ahead of their write
  // A block beat fills two slots, rows 4k and 4k + 1 in the even one and 4k + 2 and 4k + 3 in
  // the odd one.
  wire [PAIRS-1:0] scale_slot = scale_stair_reg ?
      ({{(PAIRS - 2) {1'b0}}, 2'b11} << {scale_beat_reg[QUAD_W-1:0], 1'b0}) :
      ({{(PAIRS - 1) {1'b0}}, 1'b1} << scale_beat_reg[PAIR_W-1:0]);

  // Rotate a block's tile row r by r inside its bank half
  // Word k takes the other half where k mod 8 < r, which wraps the row inside the half, and the
  // halves trade places for a block in bank half 1. The selects are the write-back's own.
  wire [STRIPE_W-1:0] scale_stripe = scale_stair_reg ? {1'b0, scale_beat_reg[QUAD_W+2:QUAD_W]} :
      scale_beat_reg[INDEX_W-1:PAIR_W];
  wire [2:0] scale_amount = scale_stripe[2:0];
  wire [WORDS-1:0] scale_level8;

  mgw_fbuf_level8 #(
      .INVERSE(1)
  ) u_level8 (
      .stair (scale_stair_reg),
      .odd   (!scale_block_reg[0]),
      .stripe(scale_stripe),
      .level8(scale_level8)
  );

  // Rotate and stage two rows a beat, or four block rows
  // Copy j takes cell j of every 16-cell word of both rows, so that it rotates its own slice of
  // the beat into bank order. Each copy has its own slot enables, stripe amount and level-8
  // selects, because one register would load every bit of the beat. Synthesis must not merge the
  // copies. A discarded beat may still load a slot, but it is never part of a requested write.
  // A block beat is paired as rows 4k and 4k + 1 in words 0 to 7 and rows 4k + 2 and 4k + 3 in
  // words 8 to 15, so that after the rotation the first pair lies in the block's bank half and
  // the second in the other half, which the odd slot swaps back.
  genvar copy;
  genvar pair;
  genvar word;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg [PAIRS-1:0] slot_reg;
      (* keep *) reg [2:0] amount_reg;
      (* keep *) reg [WORDS-1:0] level8_reg;
      (* keep *) reg stair_reg;
      wire [COPY_W-1:0] cells;
      wire [COPY_W-1:0] rotated;
      wire [COPY_W-1:0] swapped;

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_reg <= {PAIRS{1'b0}};
        end else begin
          slot_reg <= {PAIRS{scale_valid_reg}} & scale_slot;
        end
      end

      always @(posedge clk) begin
        amount_reg <= scale_amount;
        level8_reg <= scale_level8;
        stair_reg  <= scale_stair_reg;
      end

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        if (word < HALF_WORDS) begin : g_low
          assign cells[word*2*CH_W+:2*CH_W] = {
            stair_reg ? scaled[((word+HALF_WORDS)*COPIES+copy)*CH_W+:CH_W] :
                scaled[(ROW+word*COPIES+copy)*CH_W+:CH_W],
            scaled[(word*COPIES+copy)*CH_W+:CH_W]
          };
        end else begin : g_high
          assign cells[word*2*CH_W+:2*CH_W] = {
            scaled[(ROW+word*COPIES+copy)*CH_W+:CH_W],
            stair_reg ? scaled[(ROW+(word-HALF_WORDS)*COPIES+copy)*CH_W+:CH_W] :
                scaled[(word*COPIES+copy)*CH_W+:CH_W]
          };
        end
      end

      mgw_fbuf_rot #(
          .WORD_W (2 * CH_W),
          .INVERSE(1)
      ) u_rot (
          .amount  (amount_reg),
          .level8  (level8_reg),
          .data_in (cells),
          .data_out(rotated)
      );

      assign swapped = stair_reg ? {rotated[0+:COPY_W/2], rotated[COPY_W/2+:COPY_W/2]} : rotated;

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        localparam integer ODD = pair % 2;
        reg [COPY_W-1:0] slice_reg;

        always @(posedge clk) begin
          if (slot_reg[pair]) begin
            slice_reg <= (ODD != 0) ? swapped : rotated;
          end
        end

        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          assign staging[pair*BEAT_W+(word*COPIES+copy)*CH_W+:CH_W] = slice_reg[word*2*CH_W+:CH_W];
          assign staging[pair*BEAT_W+(ROW+word*COPIES+copy)*CH_W+:CH_W] =
              slice_reg[word*2*CH_W+CH_W+:CH_W];
        end
      end
    end
  endgenerate

  // Hold the record of the frame being completed
  always @(posedge clk) begin
    if (complete) begin
      rec_set_reg   <= frame_set_reg;
      rec_seq_reg   <= frame_seq_reg;
      rec_stamp_reg <= frame_stamp_reg;
      rec_cfg_reg   <= frame_cfg_reg;
      rec_block_reg <= frame_block_reg;
    end
  end

  assign ch_wr_valid = ch_wr_valid_reg;
  assign ch_wr_set = ch_wr_set_reg;
  assign ch_wr_stripe = ch_wr_stripe_reg;
  assign ch_wr_stair = ch_wr_stair_reg;
  assign ch_wr_half = ch_wr_half_reg;
  assign ch_wr_data = staging;
  assign fill_done = fill_done_reg;
  assign sc_done = sc_done_reg;
  assign fill_rec_set = rec_set_reg;
  assign fill_rec_seq = rec_seq_reg;
  assign fill_rec_stamp = rec_stamp_reg;
  assign fill_rec_cfg = rec_cfg_reg;
  assign fill_rec_block = rec_block_reg;
  assign chain_break = chain_break_reg;
  assign ev_frame_in = frame_in_reg;
  assign ev_chain_break = chain_break_reg;

endmodule
