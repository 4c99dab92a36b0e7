// Information stream egress

`include "mgw_defs.vh"

// Keep HARD unused, because both builds send the same decisions.
/* verilator lint_off UNUSEDPARAM */
module mgw_egress #(
    parameter HARD = 0
) (
    /* verilator lint_on UNUSEDPARAM */
    input                            clk,
    input                            rst_n,
    input  [       `MGW_STAMP_W-1:0] time_now,
    input                            done_valid,
    input  [         `MGW_SET_W-1:0] done_set,
    input  [         `MGW_SEQ_W-1:0] done_seq,
    input  [       `MGW_STAMP_W-1:0] done_stamp,
    input                            done_due,
    input                            done_mode,
    input                            status_valid,
    input  [                    3:0] status_halves,
    input                            status_early,
    input  [         `MGW_CNT_W-1:0] status_fails,
    input                            copy_valid,
    input  [    `MGW_SC_BLOCK_W-1:0] copy_block,
    input  [         `MGW_SEQ_W-1:0] copy_seq,
    input  [       `MGW_STAMP_W-1:0] copy_stamp,
    input  [                    3:0] copy_decodes,
    input                            copy_chain_start,
    input                            copy_chain_end,
    input                            copy_status_valid,
    input  [         `MGW_CNT_W-1:0] copy_fails,
    input                            copy_forced,
    output                           eg_rd_valid,
    output [         `MGW_SET_W-1:0] eg_rd_set,
    output [                    3:0] eg_rd_stripe,
    output                           eg_rd_stair,
    output                           eg_rd_half,
    input                            eg_rd_data_valid,
    input  [`MGW_STRIPES*`MGW_N-1:0] eg_rd_h,
    output                           eg_launch,
    output [         `MGW_SET_W-1:0] eg_launch_set,
    output                           eg_drain,
    output [         `MGW_SET_W-1:0] eg_drain_set,
    output                           m_axis_info_tvalid,
    input                            m_axis_info_tready,
    output [        `MGW_INFO_W-1:0] m_axis_info_tdata,
    output [  `MGW_INFO_TUSER_W-1:0] m_axis_info_tuser,
    output                           m_axis_info_tlast,
    output                           eg_drop,
    output                           ev_frame_out,
    output                           ev_uncorrectable,
    output                           ev_drop_egress
);

  localparam integer N = `MGW_N;
  localparam integer K = `MGW_K;
  localparam integer ROWS = `MGW_STRIPES;
  localparam integer WORDS = `MGW_BANKS;
  localparam integer WORD_W = N / WORDS;
  localparam integer STRIPE_BITS = ROWS * N;
  localparam integer INDEX_W = 7;
  localparam integer PAIR_W = 3;
  localparam integer STRIPE_W = 4;
  localparam integer WAIT_W = 3;
  localparam integer HALVES_W = 4;
  localparam integer STATUS_PTR_W = 3;
  localparam integer STATUS_DEPTH = 1 << STATUS_PTR_W;
  localparam integer STATUS_W = HALVES_W + 1 + `MGW_CNT_W + 1;
  localparam integer LAST_BEAT_N = `MGW_BEATS_OUT - 1;
  localparam integer LAST_STRIPE_N = `MGW_STRIPES - 1;
  localparam integer WAIT_N = `MGW_EG_OUT_LAT - 2;
  localparam [INDEX_W-1:0] LAST_BEAT = LAST_BEAT_N[INDEX_W-1:0];
  localparam [PAIR_W-1:0] LAST_PAIR = {PAIR_W{1'b1}};
  localparam [STRIPE_W-1:0] LAST_STRIPE = LAST_STRIPE_N[STRIPE_W-1:0];
  localparam [WAIT_W-1:0] WAIT_START = WAIT_N[WAIT_W-1:0];

  // Read the queue head
  wire queue_valid;
  wire queue_due;
  // Leave the full flag to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MGW_SET_W-1:0] queue_set;
  wire [`MGW_SEQ_W-1:0] queue_seq;

  // Hold the frame read ahead of its launch
  reg start_wait_reg;
  reg armed_reg;
  reg parity_reg;
  reg [`MGW_SET_W-1:0] next_set_reg;
  reg [`MGW_SEQ_W-1:0] next_seq_reg;

  // Hold the frame in progress
  reg busy_reg;
  reg sending_reg;
  reg frame_parity_reg;
  reg [`MGW_SEQ_W-1:0] frame_seq_reg;
  reg drain_reg;
  reg [`MGW_SET_W-1:0] drain_set_reg;

  // Buffer two stripes
  reg reading_reg;
  reg [STRIPE_W-1:0] read_stripe_reg;
  reg [STRIPE_W-1:0] capture_stripe_reg;
  reg capture_parity_reg;
  reg [1:0] buffer_busy_reg;
  reg [1:0] buffer_full_reg;
  reg [STRIPE_BITS-1:0] cross_reg;
  reg cross_valid_reg;
  reg cross_buffer_reg;
  reg cross_first_reg;
  reg cross_last_reg;
  reg [STRIPE_BITS-1:0] even_buffer_reg;
  reg [STRIPE_BITS-1:0] odd_buffer_reg;

  // Collect the row checks
  reg check_valid_reg;
  reg check_buffer_reg;
  reg check_first_reg;
  reg check_last_reg;
  reg flags_valid_reg;
  reg flags_first_reg;
  reg flags_last_reg;
  reg [`MGW_STRIPES-1:0] stripe_flags_reg;
  wire [`MGW_STRIPES-1:0] stripe_flags;
  reg row_bad_reg;
  reg check_done_reg;
  reg frame_bad_reg;

  // Keep the status of each finished frame until its last beat
  reg [STATUS_W-1:0] status_reg[0:STATUS_DEPTH-1];
  reg [STATUS_PTR_W-1:0] status_head_reg;
  reg [STATUS_PTR_W-1:0] status_tail_reg;

  // Hold the output beat
  reg [WAIT_W-1:0] wait_reg;
  reg [INDEX_W-1:0] beat_reg;
  reg out_valid_reg;
  reg out_last_reg;
  reg out_uncorrectable_reg;
  reg [`MGW_INFO_W-1:0] out_data_reg;
  reg [`MGW_INFO_TUSER_W-1:0] out_user_reg;

  // Choose the frame to read
  // A pushed record passes straight through an empty queue, because a frame can reach egress in
  // the very cycle it falls due. The due flags of the queue and of a pushed record are both
  // registered, so the first read waits on no stamp compare. A frame is read two cycles ahead of
  // its launch, as soon as the previous frame has issued its last read and its parity stripe
  // has left the buffer that stripe 0 takes.
  wire bypass = !queue_valid;
  wire next_buffer = !parity_reg;
  wire start_free = !start_wait_reg && !armed_reg && !reading_reg && !buffer_busy_reg[next_buffer];
  wire start = start_free && (queue_valid ? queue_due : (done_valid && done_due));
  wire [`MGW_SET_W-1:0] start_set = bypass ? done_set : queue_set;

  mgw_eg_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_now  (time_now),
      .store     (done_valid),
      .push      (done_valid && !(start && bypass)),
      .push_due  (done_due),
      .push_mode (done_mode),
      .push_set  (done_set),
      .push_seq  (done_seq),
      .push_stamp(done_stamp),
      .pop       (start && !bypass),
      .head_valid(queue_valid),
      .head_due  (queue_due),
      .head_set  (queue_set),
      .head_seq  (queue_seq),
      .full      (queue_full)
  );

  // Send staircase blocks from their own store
  wire stair_rd_valid;
  wire [`MGW_SET_W-1:0] stair_rd_set;
  wire [3:0] stair_rd_stripe;
  wire stair_rd_half;
  wire stair_returns;
  wire stair_active;
  wire stair_load;
  wire [`MGW_INFO_W-1:0] stair_data;
  wire [`MGW_INFO_TUSER_W-1:0] stair_user;
  wire stair_last;
  wire stair_uncorrectable;
  wire stair_drop;

  mgw_eg_stair u_stair (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_now),
      .copy_valid        (copy_valid),
      .copy_block        (copy_block),
      .copy_seq          (copy_seq),
      .copy_stamp        (copy_stamp),
      .copy_decodes      (copy_decodes),
      .copy_chain_start  (copy_chain_start),
      .copy_chain_end    (copy_chain_end),
      .copy_status_valid (copy_status_valid),
      .copy_fails        (copy_fails),
      .copy_forced       (copy_forced),
      .rd_valid          (stair_rd_valid),
      .rd_set            (stair_rd_set),
      .rd_stripe         (stair_rd_stripe),
      .rd_half           (stair_rd_half),
      .rd_returns        (stair_returns),
      .rd_rows           (cross_reg),
      .out_free          (!out_valid_reg || m_axis_info_tready),
      .out_done          (ev_frame_out),
      .active            (stair_active),
      .load              (stair_load),
      .load_data         (stair_data),
      .load_user         (stair_user),
      .load_last         (stair_last),
      .load_uncorrectable(stair_uncorrectable),
      .drop              (stair_drop)
  );

  // Take only the product stripes into the stripe buffers
  wire stripe_valid = eg_rd_data_valid && !stair_returns;

  // Launch the frame read ahead once the previous frame has left
  wire launch = armed_reg && !busy_reg;

  // Take the row checks of the frame being sent
  // The parity stripe's flags are summed one cycle before the last beat can load at the
  // earliest, so the last beat takes the frame's sum from its register.
  wire stripe_bad = |stripe_flags_reg;
  wire last_flags = flags_valid_reg && flags_last_reg;

  // Select the next beat
  wire [PAIR_W-1:0] pair = beat_reg[PAIR_W-1:0];
  wire beat_buffer = beat_reg[PAIR_W] ^ frame_parity_reg;
  wire last_beat = (beat_reg == LAST_BEAT);
  wire [STRIPE_BITS-1:0] beat_rows = beat_buffer ? odd_buffer_reg : even_buffer_reg;
  wire [K-1:0] lower_row = beat_rows[{pair, 1'b0}*N+:K];
  wire [K-1:0] upper_row = last_beat ? {K{1'b0}} : beat_rows[{pair, 1'b1}*N+:K];
  wire [HALVES_W-1:0] status_halves_head;
  wire status_early_head;
  wire [`MGW_CNT_W-1:0] status_fails_head;
  wire status_failed_head;
  assign {status_halves_head, status_early_head, status_fails_head, status_failed_head} =
      status_reg[status_head_reg];
  wire uncorrectable = status_failed_head || frame_bad_reg;
  wire [`MGW_STATUS_W-1:0] status = {
    1'b0, uncorrectable, status_fails_head, status_early_head, status_halves_head, frame_seq_reg
  };
  wire [`MGW_INFO_TUSER_W-1:0] beat_user = {
    last_beat ? status : {`MGW_STATUS_W{1'b0}}, !last_beat, beat_reg == {INDEX_W{1'b0}}
  };

  // Load a beat when the output is free
  wire handshake = out_valid_reg && m_axis_info_tready;
  wire beat_ready = buffer_full_reg[beat_buffer] && (!last_beat || check_done_reg);
  wire load = sending_reg && (wait_reg == {WAIT_W{1'b0}}) && beat_ready &&
      (!out_valid_reg || m_axis_info_tready);
  wire load_last = load && last_beat;

  // Issue stripe reads
  // Stripe 1 is read at the launch, and every later stripe in the cycle that loads the last pair
  // of the stripe two before it, since its rows reach that buffer six cycles after the request.
  // The RAM read of stripe 15 then lands one cycle after eg_drain, ahead of the first engine
  // read of a frame decoding into the set. Note that eg_rd_valid follows m_axis_info_tready
  // within the cycle. A busy read buffer always holds the stripe being sent, so the releasing
  // beat needs no buffer compare.
  wire beat_release = load && (pair == LAST_PAIR);
  wire read_buffer = read_stripe_reg[0] ^ parity_reg;
  wire read_issue = reading_reg && (!buffer_busy_reg[read_buffer] || beat_release);
  wire read_last = read_issue && (read_stripe_reg == LAST_STRIPE);

  // Take the stripe from the read count, which wraps to stripe 0 after stripe 15
  // The next frame is chosen only after the last read of the frame before, so the set and the
  // stripe 0 buffer of the frame read ahead serve every read of that frame.
  wire frame_read = start || launch || read_issue;

  assign eg_rd_valid = frame_read || stair_rd_valid;
  assign eg_rd_set = stair_rd_valid ? stair_rd_set : start ? start_set : next_set_reg;
  assign eg_rd_stripe = stair_rd_valid ? stair_rd_stripe : read_stripe_reg;
  assign eg_rd_stair = stair_rd_valid;
  assign eg_rd_half = stair_rd_valid && stair_rd_half;
  assign eg_launch = launch;
  assign eg_launch_set = next_set_reg;
  assign eg_drain = drain_reg;
  assign eg_drain_set = drain_set_reg;

  // Update the control state
  always @(posedge clk) begin
    if (!rst_n) begin
      start_wait_reg <= 1'b0;
      armed_reg <= 1'b0;
      parity_reg <= 1'b1;
      busy_reg <= 1'b0;
      sending_reg <= 1'b0;
      frame_parity_reg <= 1'b1;
      reading_reg <= 1'b0;
      read_stripe_reg <= {STRIPE_W{1'b0}};
      capture_stripe_reg <= {STRIPE_W{1'b0}};
      capture_parity_reg <= 1'b0;
      buffer_busy_reg <= 2'b00;
      buffer_full_reg <= 2'b00;
      cross_valid_reg <= 1'b0;
      check_valid_reg <= 1'b0;
      flags_valid_reg <= 1'b0;
      check_done_reg <= 1'b0;
      wait_reg <= {WAIT_W{1'b0}};
      beat_reg <= {INDEX_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin

      // Read stripe 0 of the next frame and arm its launch
      start_wait_reg <= start;
      if (start_wait_reg) begin
        armed_reg <= 1'b1;
      end
      if (start) begin
        parity_reg <= next_buffer;
      end

      // Start sending at the launch
      if (launch) begin
        armed_reg <= 1'b0;
        busy_reg <= 1'b1;
        sending_reg <= 1'b1;
        frame_parity_reg <= parity_reg;
        reading_reg <= 1'b1;
        wait_reg <= WAIT_START;
        beat_reg <= {INDEX_W{1'b0}};
      end else if (wait_reg != {WAIT_W{1'b0}}) begin
        wait_reg <= wait_reg - 1'b1;
      end

      // Count the reads
      if (frame_read) begin
        read_stripe_reg <= read_stripe_reg + 1'b1;
      end
      if (read_last) begin
        reading_reg <= 1'b0;
      end

      // Count returned stripes, which go to alternate buffers except after a parity stripe
      cross_valid_reg <= stripe_valid;
      if (stripe_valid) begin
        capture_stripe_reg <= capture_stripe_reg + 1'b1;
        if (capture_stripe_reg == LAST_STRIPE) begin
          capture_parity_reg <= !capture_parity_reg;
        end
      end
      if (cross_valid_reg) begin
        buffer_full_reg[cross_buffer_reg] <= 1'b1;
      end

      // Release the parity stripe once its row flags are taken
      check_valid_reg <= cross_valid_reg;
      flags_valid_reg <= check_valid_reg;
      if (check_valid_reg && check_last_reg) begin
        buffer_busy_reg[check_buffer_reg] <= 1'b0;
        buffer_full_reg[check_buffer_reg] <= 1'b0;
      end

      // Mark the row checks of a frame complete
      if (last_flags) begin
        check_done_reg <= 1'b1;
      end
      if (load_last) begin
        check_done_reg <= 1'b0;
      end

      // Advance the beats and release a spent stripe
      if (handshake) begin
        out_valid_reg <= 1'b0;
        if (out_last_reg) begin
          busy_reg <= 1'b0;
        end
      end
      if (stair_load) begin
        out_valid_reg <= 1'b1;
      end
      if (load) begin
        out_valid_reg <= 1'b1;
        beat_reg <= beat_reg + 1'b1;
        if (pair == LAST_PAIR) begin
          buffer_busy_reg[beat_buffer] <= 1'b0;
          buffer_full_reg[beat_buffer] <= 1'b0;
        end
        if (last_beat) begin
          sending_reg <= 1'b0;
        end
      end

      // Reserve a buffer for each read
      // This follows the release, because a read takes the buffer that a beat leaves in the
      // same cycle.
      if (start) begin
        buffer_busy_reg[next_buffer] <= 1'b1;
      end
      if (launch || read_issue) begin
        buffer_busy_reg[read_buffer] <= 1'b1;
      end

    end
  end

  // Keep the record of the frame read ahead and of the frame being sent
  always @(posedge clk) begin
    if (start) begin
      next_set_reg <= start_set;
      next_seq_reg <= bypass ? done_seq : queue_seq;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      frame_seq_reg <= next_seq_reg;
    end
  end

  // Pulse eg_drain one cycle after the read of stripe 15, when beat 111 is first valid
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= 1'b0;
    end else begin
      drain_reg <= read_last;
    end
  end

  always @(posedge clk) begin
    drain_set_reg <= next_set_reg;
  end

  // Queue the status words
  // Each status follows its record by two cycles and is needed only in the frame's last beat.
  // Up to four frames can hold a set with their status kept, and one more can be leaving, so
  // the pointers wrap at eight entries rather than five.
  always @(posedge clk) begin
    if (!rst_n) begin
      status_head_reg <= {STATUS_PTR_W{1'b0}};
      status_tail_reg <= {STATUS_PTR_W{1'b0}};
    end else begin
      if (load_last) begin
        status_head_reg <= status_head_reg + 1'b1;
      end
      if (status_valid) begin
        status_tail_reg <= status_tail_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (status_valid) begin
      status_reg[status_tail_reg] <= {
        status_halves, status_early, status_fails, status_fails != {`MGW_CNT_W{1'b0}}
      };
    end
  end

  // Tag each returned stripe with its buffer
  wire capture_buffer = capture_stripe_reg[0] ^ capture_parity_reg;

  always @(posedge clk) begin
    if (stripe_valid) begin
      cross_buffer_reg <= capture_buffer;
      cross_first_reg  <= (capture_stripe_reg == {STRIPE_W{1'b0}});
      cross_last_reg   <= (capture_stripe_reg == LAST_STRIPE);
    end
  end

  always @(posedge clk) begin
    if (cross_valid_reg) begin
      check_buffer_reg <= cross_buffer_reg;
      check_first_reg  <= cross_first_reg;
      check_last_reg   <= cross_last_reg;
    end
  end

  // Register the returned rows where they arrive
  // The crossing register loads in every cycle, so that no enable spans its 4,096 bits.
  always @(posedge clk) begin
    cross_reg <= eg_rd_h;
  end

  // Rotate each row into column order and fill the buffers
  // Every row has its own copies of the stripe amount, the buffer loads and the check select,
  // because one register would drive the multiplexers or enables of all 4,096 bits. Synthesis
  // must not merge the copies.
  wire [STRIPE_BITS-1:0] check_rows;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      (* keep *) reg [STRIPE_W-1:0] amount_reg;
      (* keep *) reg load_even_reg;
      (* keep *) reg load_odd_reg;
      (* keep *) reg select_reg;
      wire [N-1:0] rotated;

      always @(posedge clk) begin
        if (!rst_n) begin
          load_even_reg <= 1'b0;
          load_odd_reg  <= 1'b0;
        end else begin
          load_even_reg <= stripe_valid && !capture_buffer;
          load_odd_reg  <= stripe_valid && capture_buffer;
        end
      end

      always @(posedge clk) begin
        amount_reg <= capture_stripe_reg;
        select_reg <= load_odd_reg;
      end

      mgw_fbuf_rot #(
          .WORD_W (WORD_W),
          .INVERSE(0)
      ) u_rot (
          .amount  (amount_reg[2:0]),
          .level8  ({WORDS{amount_reg[3]}}),
          .data_in (cross_reg[row*N+:N]),
          .data_out(rotated)
      );

      always @(posedge clk) begin
        if (load_even_reg) begin
          even_buffer_reg[row*N+:N] <= rotated;
        end
        if (load_odd_reg) begin
          odd_buffer_reg[row*N+:N] <= rotated;
        end
      end

      assign check_rows[row*N+:N] = select_reg ? odd_buffer_reg[row*N+:N] :
          even_buffer_reg[row*N+:N];
    end
  endgenerate

  // Check the rows of the stripe buffered last
  // The row flags are registered before they are ORed, to keep the buffer select, the
  // syndromes and the reduction out of one cycle.
  mgw_eg_check u_check (
      .rows(check_rows),
      .bad (stripe_flags)
  );

  always @(posedge clk) begin
    if (check_valid_reg) begin
      stripe_flags_reg <= stripe_flags;
      flags_first_reg  <= check_first_reg;
      flags_last_reg   <= check_last_reg;
    end
  end

  // Sum the row checks of a frame, and keep the sum for its last beat
  // The next frame's first stripes can be checked before the last beat is taken.
  always @(posedge clk) begin
    if (flags_valid_reg) begin
      row_bad_reg <= (row_bad_reg && !flags_first_reg) || stripe_bad;
    end
    if (last_flags) begin
      frame_bad_reg <= row_bad_reg || stripe_bad;
    end
  end

  // Load the output registers
  // The next beat is kept apart from the load enable, which comes late from the output ready,
  // so that synthesis does not fold the enable into the row selection. The staircase beat is
  // chosen by the block in progress for the same reason.
  (* keep *) wire [`MGW_INFO_W-1:0] out_next = stair_active ? stair_data : {upper_row, lower_row};
  wire out_load = load || stair_load;

  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= out_next;
      out_user_reg <= stair_active ? stair_user : beat_user;
      out_uncorrectable_reg <= stair_active ? stair_uncorrectable : last_beat && uncorrectable;
    end
  end

  // Reset the last-beat flag, so that tlast is known from the first cycle of a reset
  always @(posedge clk) begin
    if (!rst_n) begin
      out_last_reg <= 1'b0;
    end else if (out_load) begin
      out_last_reg <= stair_active ? stair_last : last_beat;
    end
  end

  assign m_axis_info_tvalid = out_valid_reg;
  assign m_axis_info_tdata = out_data_reg;
  assign m_axis_info_tuser = out_user_reg;
  assign m_axis_info_tlast = out_last_reg;
  assign ev_frame_out = handshake && out_last_reg;
  assign ev_uncorrectable = handshake && out_uncorrectable_reg;
  assign eg_drop = stair_drop;
  assign ev_drop_egress = stair_drop;

endmodule
