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
    output                                           fill_start,
    output                                           fill_abort,
    output                                           ch_wr_valid,
    output [                         `MGW_SET_W-1:0] ch_wr_set,
    output [                                    3:0] ch_wr_stripe,
    output [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_wr_data,
    output                                           fill_done,
    output [                         `MGW_SET_W-1:0] fill_rec_set,
    output [                         `MGW_SEQ_W-1:0] fill_rec_seq,
    output [                       `MGW_STAMP_W-1:0] fill_rec_stamp,
    output [                         `MGW_CFG_W-1:0] fill_rec_cfg,
    output                                           ev_frame_in,
    output                                           ev_drop_sof,
    output [                                    1:0] ev_framing_err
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
  localparam integer LAST_STRIPE_N = `MGW_STRIPES - 1;
  localparam integer HELD_W = 3;
  localparam integer AGE_LIMIT_N = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX;
  localparam integer AGE_LIMIT_6_N = `MGW_BEATS_IN - 1 + `MGW_IDLE_MAX_6;
  localparam [INDEX_W-1:0] LAST_BEAT = LAST_BEAT_N[INDEX_W-1:0];
  localparam [PAIR_W-1:0] LAST_PAIR = {PAIR_W{1'b1}};
  localparam [STRIPE_W-1:0] LAST_STRIPE = LAST_STRIPE_N[STRIPE_W-1:0];
  localparam [AGE_W-1:0] AGE_BEFORE_LIMIT = AGE_LIMIT_N[AGE_W-1:0] - 1'b1;
  localparam [AGE_W-1:0] AGE_BEFORE_LIMIT_6 = AGE_LIMIT_6_N[AGE_W-1:0] - 1'b1;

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

  // Follow the frames the decoder holds and its running mode
  // The events of a cycle are registered and summed in the next one, so that the count and the
  // mode check load nothing from the late stream inputs. held is the exact count of the current
  // cycle: the frames started and not left in an earlier cycle.
  reg [HELD_W-1:0] held_base_reg;
  reg held_open_reg;
  reg held_abort_reg;
  reg held_drop_reg;
  reg held_out_reg;
  reg run_mode_reg;
  wire [HELD_W-1:0] held = held_base_reg + {{(HELD_W - 1) {1'b0}}, held_open_reg} -
      {{(HELD_W - 1) {1'b0}}, held_abort_reg} - {{(HELD_W - 1) {1'b0}}, held_drop_reg} -
      {{(HELD_W - 1) {1'b0}}, held_out_reg};

  // Stage the scaled beats
  reg scale_valid_reg;
  reg [INDEX_W-1:0] scale_beat_reg;
  reg [`MGW_SET_W-1:0] scale_set_reg;
  wire [STAGE_W-1:0] staging;
  reg ch_wr_valid_reg;
  reg [`MGW_SET_W-1:0] ch_wr_set_reg;
  reg [STRIPE_W-1:0] ch_wr_stripe_reg;
  reg frame_in_reg;

  // Keep the record of a completed frame
  reg fill_done_reg;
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
  wire at_last_beat = (beat_reg == LAST_BEAT);
  wire data_good = data_beat && (s_axis_llr_tlast == at_last_beat);
  wire data_bad = data_beat && (s_axis_llr_tlast != at_last_beat);
  wire complete = data_good && at_last_beat;
  wire timeout = in_frame_reg && !handshake && at_limit_reg;
  wire timeout_beat = data_good && !at_last_beat && at_limit_reg;

  // Decide the start-of-frame outcome
  // The mode check comes from registers alone, because this decision already enables the frame
  // record and the set pointer from the late stream inputs.
  wire sof_mode = cfg_next[`MGW_CFG_MODE];
  wire mode_block = (held != {HELD_W{1'b0}}) && (sof_mode != run_mode_reg);
  wire sof_drop = sof_beat && ((!in_frame_reg && !fill_free) || mode_block);
  wire sof_take = sof_beat && (in_frame_reg || fill_free) && !mode_block;
  wire sof_open = sof_take && !s_axis_llr_tlast;
  wire sof_cut = sof_beat && in_frame_reg;
  wire sof_single = sof_take && s_axis_llr_tlast;
  wire [`MGW_SET_W-1:0] start_set = sof_cut ? frame_set_reg : fill_set;

  // Decide the abort
  wire abort = in_frame_reg && (data_bad || timeout || timeout_beat || sof_cut);
  wire accept = sof_open || (data_good && !timeout_beat);

  assign s_axis_llr_tready = tready_reg;
  assign cfg_take = sof_beat && rst_n;
  assign fill_start = sof_open;
  assign fill_abort = abort;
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
    if (accept) begin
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
  wire limit_next = !sof_open && (age_reg == (frame_mode ? AGE_BEFORE_LIMIT_6 : AGE_BEFORE_LIMIT));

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

  // Count the held frames
  // Up to three frames leave in one cycle: one aborted here, one dropped at its decode start
  // and one whose last output beat is taken.
  wire run_mode_next = sof_open ? sof_mode : run_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_base_reg  <= {HELD_W{1'b0}};
      held_open_reg  <= 1'b0;
      held_abort_reg <= 1'b0;
      held_drop_reg  <= 1'b0;
      held_out_reg   <= 1'b0;
      run_mode_reg   <= `MGW_MODE_4;
    end else begin
      held_base_reg  <= held;
      held_open_reg  <= sof_open;
      held_abort_reg <= abort;
      held_drop_reg  <= dec_drop;
      held_out_reg   <= frame_out;
      run_mode_reg   <= run_mode_next;
    end
  end

  // Capture the frame record at its start
  always @(posedge clk) begin
    if (sof_open) begin
      frame_set_reg   <= start_set;
      frame_seq_reg   <= seq_reg;
      frame_stamp_reg <= time_now;
      frame_cfg_reg   <= cfg_next;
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

  // Request a stripe write after its eighth beat
  // The request leaves two cycles ahead of the RAM write, so an abort cancels it only while the
  // beat is in the scaler's first stage. A write whose frame aborts in the cycle of its request
  // or the next still lands in the aborted frame's set, with that frame's own data. This is
  // harmless. The engine reads a channel store only for a frame whose fill completed, and the
  // set's previous frame was launched after its last engine read. The next frame in the set
  // requests its first write at least 9 cycles after its start and writes all 16 stripes before
  // it can be decoded.
  wire stripe_end = scale_valid_reg && (scale_beat_reg[PAIR_W-1:0] == LAST_PAIR);

  // Register the request and the fill completion
  // fill_done leads the last stripe's RAM write by a cycle, because the scheduler decides the
  // start in that cycle. The monitor still counts the frame in the cycle of the write.
  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
      ch_wr_valid_reg <= 1'b0;
      fill_done_reg   <= 1'b0;
      frame_in_reg    <= 1'b0;
    end else begin
      scale_valid_reg <= accept;
      ch_wr_valid_reg <= stripe_end && !abort;
      fill_done_reg   <= ch_wr_valid_reg && (ch_wr_stripe_reg == LAST_STRIPE);
      frame_in_reg    <= fill_done_reg;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      scale_beat_reg <= sof_open ? {INDEX_W{1'b0}} : beat_reg;
      scale_set_reg  <= sof_open ? start_set : frame_set_reg;
    end
  end

  always @(posedge clk) begin
    if (scale_valid_reg) begin
      ch_wr_set_reg    <= scale_set_reg;
      ch_wr_stripe_reg <= scale_beat_reg[INDEX_W-1:PAIR_W];
    end
  end

  // Decode the staging slot a cycle ahead of its write
  wire [PAIRS-1:0] scale_slot = {{(PAIRS - 1) {1'b0}}, 1'b1} << scale_beat_reg[PAIR_W-1:0];

  // Rotate and stage two rows a beat
  // Copy j takes cell j of every 16-cell word of both rows, so that it rotates its own slice of
  // the beat into bank order. Each copy has its own slot enables and stripe amount, because one
  // register would load every bit of the beat. Synthesis must not merge the copies. A discarded
  // beat may still load a slot, but it is never part of a requested write.
  genvar copy;
  genvar pair;
  genvar word;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg [PAIRS-1:0] slot_reg;
      (* keep *) reg [STRIPE_W-1:0] amount_reg;
      wire [COPY_W-1:0] cells;
      wire [COPY_W-1:0] rotated;

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_reg <= {PAIRS{1'b0}};
        end else begin
          slot_reg <= {PAIRS{scale_valid_reg}} & scale_slot;
        end
      end

      always @(posedge clk) begin
        amount_reg <= scale_beat_reg[INDEX_W-1:PAIR_W];
      end

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        assign cells[word*2*CH_W+:2*CH_W] = {
          scaled[(ROW+word*COPIES+copy)*CH_W+:CH_W], scaled[(word*COPIES+copy)*CH_W+:CH_W]
        };
      end

      mgw_fbuf_rot #(
          .WORD_W (2 * CH_W),
          .INVERSE(1)
      ) u_rot (
          .amount  (amount_reg[2:0]),
          .level8  ({WORDS{amount_reg[3]}}),
          .data_in (cells),
          .data_out(rotated)
      );

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        reg [COPY_W-1:0] slice_reg;

        always @(posedge clk) begin
          if (slot_reg[pair]) begin
            slice_reg <= rotated;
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
    end
  end

  assign ch_wr_valid = ch_wr_valid_reg;
  assign ch_wr_set = ch_wr_set_reg;
  assign ch_wr_stripe = ch_wr_stripe_reg;
  assign ch_wr_data = staging;
  assign fill_done = fill_done_reg;
  assign fill_rec_set = rec_set_reg;
  assign fill_rec_seq = rec_seq_reg;
  assign fill_rec_stamp = rec_stamp_reg;
  assign fill_rec_cfg = rec_cfg_reg;
  assign ev_frame_in = frame_in_reg;

endmodule
