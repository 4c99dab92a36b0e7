// Egress queue, status and launch proof harness

`include "mgw_defs.vh"

module mgw_eg_queue_fv (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           done_valid,
    input logic [         `MGW_SET_W-1:0] done_set,
    input logic [                    9:0] done_age,
    input logic                           done_mode,
    input logic [`MGW_STRIPES*`MGW_N-1:0] eg_rd_h,
    input logic                           m_axis_info_tready
);

  localparam int SET_W = `MGW_SET_W;
  localparam int SEQ_W = `MGW_SEQ_W;
  localparam int STAMP_W = `MGW_STAMP_W;
  localparam int DEPTH = `MGW_SETS;
  localparam int AGE_W = 10;
  localparam int TAG_W = 3;
  localparam int COUNT_W = 3;
  localparam int LEAD = `MGW_EG_ROT_LAT;
  localparam int RD_LAT = `MGW_EG_RD_LAT;
  localparam int STAGES = RD_LAT + 2;
  localparam int STATUS_MAX = DEPTH + 1;
  localparam int DRAIN_HOLD = RD_LAT + LEAD + 1;
  localparam logic [3:0] DRAIN_DONE = 4'(DRAIN_HOLD + 1);
  localparam logic [AGE_W-1:0] START = AGE_W'(`MGW_LAUNCH - LEAD);
  localparam logic [AGE_W-1:0] START_6 = AGE_W'(`MGW_LAUNCH_6 - LEAD);
  localparam logic [3:0] LAST_STRIPE = 4'(`MGW_STRIPES - 1);

  logic started = 1'b0;

  // Free-running time, as the scheduler keeps it
  logic [STAMP_W-1:0] time_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) time_reg <= '0;
    else time_reg <= time_reg + 1'b1;
  end

  // Tag each frame with its push count
  logic [  TAG_W-1:0] tag_reg;
  logic [  SEQ_W-1:0] done_seq;
  logic [STAMP_W-1:0] done_stamp;
  assign done_seq   = SEQ_W'(tag_reg);
  assign done_stamp = time_reg - STAMP_W'(done_age);

  // Read each frame two cycles ahead of the launch offset of its mode
  logic [AGE_W-1:0] done_start;
  assign done_start = done_mode ? START_6 : START;

  // Give each record its status two cycles later, made from its tag
  function automatic logic [4+1+`MGW_CNT_W-1:0] status_of(input logic [TAG_W-1:0] tag);
    return {{1'b0, tag}, ^tag, `MGW_CNT_W'(tag)};
  endfunction

  function automatic logic [4+1+`MGW_CNT_W:0] entry_of(input logic [TAG_W-1:0] tag);
    return {status_of(tag), tag != 0};
  endfunction

  logic [LEAD-1:0] status_pipe_reg;
  logic [TAG_W-1:0] status_tag_reg[LEAD];
  logic status_valid;
  logic [3:0] status_halves;
  logic status_early;
  logic [`MGW_CNT_W-1:0] status_fails;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_pipe_reg <= '0;
    end else begin
      status_pipe_reg   <= {status_pipe_reg[LEAD-2:0], done_valid};
      status_tag_reg[0] <= tag_reg;
      for (int k = 1; k < LEAD; k++) status_tag_reg[k] <= status_tag_reg[k-1];
    end
  end

  assign status_valid = status_pipe_reg[LEAD-1];
  assign {status_halves, status_early, status_fails} = status_of(status_tag_reg[LEAD-1]);

  // Return egress reads after the frame store latency, following each read's stripe and buffer
  logic [STAGES-1:0] read_pipe_reg;
  logic [3:0] pipe_stripe_reg[STAGES];
  logic pipe_buffer_reg[STAGES];

  logic eg_rd_valid;
  logic [SET_W-1:0] eg_rd_set;
  logic [3:0] eg_rd_stripe;
  logic eg_launch;
  logic [SET_W-1:0] eg_launch_set;
  logic eg_drain;
  logic [SET_W-1:0] eg_drain_set;
  logic m_axis_info_tvalid;
  logic [`MGW_INFO_W-1:0] m_axis_info_tdata;
  logic [`MGW_INFO_TUSER_W-1:0] m_axis_info_tuser;
  logic m_axis_info_tlast;
  logic ev_frame_out;
  logic ev_uncorrectable;

  // Stripe 0 takes the buffer other than the previous stripe 0's, and every later stripe of the
  // frame alternates from its stripe 0's
  logic read_buffer;
  logic last_read;
  assign read_buffer = eg_rd_stripe == 0 ? !u_egress.parity_reg :
      eg_rd_stripe[0] ^ u_egress.parity_reg;
  assign last_read = eg_rd_valid && eg_rd_stripe == LAST_STRIPE;

  always_ff @(posedge clk) begin
    if (!rst_n) read_pipe_reg <= '0;
    else read_pipe_reg <= {read_pipe_reg[STAGES-2:0], eg_rd_valid};
    pipe_stripe_reg[0] <= eg_rd_stripe;
    pipe_buffer_reg[0] <= read_buffer;
    for (int k = 1; k < STAGES; k++) begin
      pipe_stripe_reg[k] <= pipe_stripe_reg[k-1];
      pipe_buffer_reg[k] <= pipe_buffer_reg[k-1];
    end
  end

  mgw_egress u_egress (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_reg),
      .done_valid        (done_valid),
      .done_set          (done_set),
      .done_seq          (done_seq),
      .done_stamp        (done_stamp),
      .done_due          (done_age == done_start),
      .done_mode         (done_mode),
      .status_valid      (status_valid),
      .status_halves     (status_halves),
      .status_early      (status_early),
      .status_fails      (status_fails),
      .eg_rd_valid       (eg_rd_valid),
      .eg_rd_set         (eg_rd_set),
      .eg_rd_stripe      (eg_rd_stripe),
      .eg_rd_data_valid  (read_pipe_reg[RD_LAT-1]),
      .eg_rd_h           (eg_rd_h),
      .eg_launch         (eg_launch),
      .eg_launch_set     (eg_launch_set),
      .eg_drain          (eg_drain),
      .eg_drain_set      (eg_drain_set),
      .m_axis_info_tvalid(m_axis_info_tvalid),
      .m_axis_info_tready(m_axis_info_tready),
      .m_axis_info_tdata (m_axis_info_tdata),
      .m_axis_info_tuser (m_axis_info_tuser),
      .m_axis_info_tlast (m_axis_info_tlast),
      .copy_valid        (1'b0),
      .copy_block        ('0),
      .copy_seq          ('0),
      .copy_stamp        ('0),
      .copy_decodes      ('0),
      .copy_chain_start  (1'b0),
      .copy_chain_end    (1'b0),
      .copy_status_valid (1'b0),
      .copy_fails        ('0),
      .copy_forced       (1'b0),
      .eg_rd_stair       (),
      .eg_rd_half        (),
      .eg_drop           (),
      .ev_frame_out      (ev_frame_out),
      .ev_uncorrectable  (ev_uncorrectable),
      .ev_drop_egress    ()
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  // Keep the waiting frames oldest first, the frame read ahead and the frame leaving
  logic [COUNT_W-1:0] waiting_reg;
  logic [SET_W-1:0] set_reg[DEPTH];
  logic [TAG_W-1:0] seq_reg[DEPTH];
  logic [AGE_W-1:0] age_reg[DEPTH];
  logic [AGE_W-1:0] start_reg[DEPTH];
  logic pending_reg;
  logic [1:0] pending_age_reg;
  logic [SET_W-1:0] pending_set_reg;
  logic [TAG_W-1:0] pending_seq_reg;
  logic open_reg;
  logic [SET_W-1:0] open_set_reg;
  logic [TAG_W-1:0] open_seq_reg;
  logic reading_reg;
  logic [3:0] drain_age_reg;
  logic [TAG_W-1:0] popped_tag_reg;

  // Name the head frame, which may be pushed in this very cycle
  logic head_now;
  logic head_valid;
  logic [SET_W-1:0] head_set;
  logic [TAG_W-1:0] head_seq;
  logic head_due;
  logic first_read;
  logic start_free;
  logic launch_free;
  logic last_handshake;
  logic [SEQ_W-1:0] out_seq;
  logic [4+1+`MGW_CNT_W-1:0] out_status;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] statuses;

  always_comb begin
    head_now = (waiting_reg == 0);
    head_valid = !head_now || done_valid;
    head_set = head_now ? done_set : set_reg[0];
    head_seq = head_now ? tag_reg : seq_reg[0];
    head_due = head_valid && (head_now ? done_age == done_start : age_reg[0] == start_reg[0]);
    first_read = eg_rd_valid && eg_rd_stripe == 0;
    start_free = !pending_reg && !reading_reg && drain_age_reg >= 4'(DRAIN_HOLD);
    launch_free = pending_reg && pending_age_reg == 2'(LEAD) && !open_reg;
    last_handshake = m_axis_info_tvalid && m_axis_info_tready && m_axis_info_tlast;
    out_seq = m_axis_info_tuser[2+:SEQ_W];
    out_status = {
      m_axis_info_tuser[2+16+:4], m_axis_info_tuser[2+20], m_axis_info_tuser[2+21+:`MGW_CNT_W]
    };
    in_flight = COUNT_W'(status_pipe_reg[0]) + COUNT_W'(status_pipe_reg[1]);
    statuses = waiting_reg + COUNT_W'(pending_reg) + COUNT_W'(u_egress.sending_reg) - in_flight;
  end

  // Keep the environment to the decoder's limits
  // A frame holds its set until its launch, so at most four frames wait or are read ahead, and
  // a record comes no later than two cycles ahead of its launch time. The mode of each frame is
  // free, so frames of both modes may wait side by side.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n && done_valid) begin
      assume (waiting_reg + COUNT_W'(pending_reg) < COUNT_W'(DEPTH));
      assume (done_age <= done_start);
    end
  end

  // Follow each frame from push to its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_reg <= '0;
      waiting_reg <= '0;
      pending_reg <= 1'b0;
      pending_age_reg <= 2'(LEAD);
      open_reg <= 1'b0;
      reading_reg <= 1'b0;
      drain_age_reg <= DRAIN_DONE;
      popped_tag_reg <= '0;
    end else begin
      logic [COUNT_W-1:0] count;
      count = waiting_reg;

      // Age the waiting frames
      for (int k = 0; k < DEPTH; k++) begin
        if (age_reg[k] != start_reg[k]) age_reg[k] <= age_reg[k] + 1'b1;
      end

      // Shift out a frame read ahead
      if (first_read && !head_now) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          set_reg[k]   <= set_reg[k+1];
          seq_reg[k]   <= seq_reg[k+1];
          start_reg[k] <= start_reg[k+1];
          age_reg[k]   <= (age_reg[k+1] == start_reg[k+1]) ? start_reg[k+1] : age_reg[k+1] + 1'b1;
        end
        count = count - 1'b1;
      end

      // Append a pushed frame unless it is read at once
      if (done_valid) begin
        tag_reg <= tag_reg + 1'b1;
        if (!(first_read && head_now)) begin
          set_reg[count]   <= done_set;
          seq_reg[count]   <= tag_reg;
          start_reg[count] <= done_start;
          age_reg[count]   <= (done_age == done_start) ? done_start : done_age + 1'b1;
          count = count + 1'b1;
        end
      end
      waiting_reg <= count;

      if (pending_age_reg != 2'(LEAD)) pending_age_reg <= pending_age_reg + 1'b1;
      if (first_read) begin
        pending_reg <= 1'b1;
        pending_age_reg <= 2'd1;
        pending_set_reg <= head_set;
        pending_seq_reg <= head_seq;
      end
      if (eg_launch) begin
        pending_reg  <= 1'b0;
        open_reg     <= 1'b1;
        open_set_reg <= pending_set_reg;
        open_seq_reg <= pending_seq_reg;
        reading_reg  <= 1'b1;
      end else if (last_handshake) begin
        open_reg <= 1'b0;
      end

      if (drain_age_reg != DRAIN_DONE) drain_age_reg <= drain_age_reg + 1'b1;
      if (last_read) begin
        reading_reg   <= 1'b0;
        drain_age_reg <= 4'd1;
      end
      if (u_egress.load_last) popped_tag_reg <= popped_tag_reg + 1'b1;
    end
  end

  // Read the head frame alone, exactly when it falls due and egress can take it, and launch it
  // two cycles later, or once the frame before has left
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (!first_read || head_valid);
      assert (!first_read || eg_rd_set == head_set);
      assert (!first_read || head_due);
      assert (!first_read || start_free);
      assert (!(head_due && start_free) || first_read);
      assert (!eg_launch || launch_free);
      assert (!eg_launch || eg_launch_set == pending_set_reg);
      assert (!launch_free || eg_launch);
      assert (!last_read || reading_reg);
      assert (eg_launch == (eg_rd_valid && eg_rd_stripe == 1));
      assert (!(eg_rd_valid && eg_rd_stripe > 1) || eg_rd_set == open_set_reg);
      assert (!eg_launch || eg_rd_set == pending_set_reg);
      assert (eg_drain == (open_reg && !reading_reg && drain_age_reg == 4'd1));
      assert (!eg_drain || eg_drain_set == open_set_reg);
      assert (!last_handshake || open_reg);
      assert (!last_handshake || out_seq == SEQ_W'(open_seq_reg));
      assert (!last_handshake || out_status == status_of(open_seq_reg));
    end
  end

  // Keep the status FIFO within its depth, and pair each status with its frame
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (statuses <= COUNT_W'(STATUS_MAX));
      assert (!status_valid || statuses < COUNT_W'(STATUS_MAX));
      assert (!u_egress.load_last || statuses != 0);
      assert (!u_egress.load_last || popped_tag_reg == open_seq_reg);
    end
  end

  // Tie the egress state to the frames followed here
  // These hold the induction to a few steps. They name internal registers, so a rewrite of
  // egress or its queue must bring them along.
  logic [SET_W-1:0] queue_head;
  logic [SET_W-1:0] queue_count;

  always_comb begin
    queue_head  = u_egress.u_queue.head_reg;
    queue_count = u_egress.u_queue.tail_reg - queue_head;
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin

      // Queue
      assert (waiting_reg + COUNT_W'(pending_reg) <= COUNT_W'(DEPTH));
      assert (queue_count == SET_W'(waiting_reg));
      for (int k = 0; k < DEPTH; k++) begin
        logic [SET_W-1:0] entry;
        entry = queue_head + SET_W'(k);
        assert (u_egress.u_queue.valid_reg[entry] == (k < waiting_reg));
        if (k < waiting_reg) begin
          assert (start_reg[k] == START || start_reg[k] == START_6);
          assert (age_reg[k] <= start_reg[k]);
          assert (u_egress.u_queue.record_reg[entry][SEQ_W+:SET_W] == set_reg[k]);
          assert (u_egress.u_queue.record_reg[entry][SEQ_W-1:0] == SEQ_W'(seq_reg[k]));
          assert (u_egress.u_queue.due_reg[entry] == (age_reg[k] == start_reg[k]));
          assert (age_reg[k] == start_reg[k] || u_egress.u_queue.target_reg[entry] ==
                  time_reg + STAMP_W'(start_reg[k] - age_reg[k]));
        end
        if (k + 1 < waiting_reg) assert (seq_reg[k+1] == seq_reg[k] + 1'b1);
      end
      if (waiting_reg != 0) assert (seq_reg[waiting_reg-1] + 1'b1 == tag_reg);
      if (waiting_reg != 0 && pending_reg) assert (seq_reg[0] == pending_seq_reg + 1'b1);
      if (pending_reg) assert (pending_seq_reg + 1'b1 + TAG_W'(waiting_reg) == tag_reg);
      if (open_reg) begin
        assert (open_seq_reg + 1'b1 + TAG_W'(pending_reg) + TAG_W'(waiting_reg) == tag_reg);
      end

      // Frame read ahead and frame leaving
      assert (pending_age_reg != 0);
      assert (u_egress.start_wait_reg == (pending_reg && pending_age_reg == 2'd1));
      assert (u_egress.armed_reg == (pending_reg && pending_age_reg == 2'(LEAD)));
      assert (!pending_reg || u_egress.next_set_reg == pending_set_reg);
      assert (!pending_reg || u_egress.next_seq_reg == SEQ_W'(pending_seq_reg));
      assert (u_egress.busy_reg == open_reg);
      assert (!open_reg || u_egress.frame_seq_reg == SEQ_W'(open_seq_reg));
      assert (!pending_reg || !open_reg || pending_seq_reg == open_seq_reg + 1'b1);
      assert (u_egress.reading_reg == reading_reg);
      assert (!open_reg || pending_reg || u_egress.next_set_reg == open_set_reg);
      assert (!reading_reg && !pending_reg || u_egress.read_stripe_reg != 0);
      assert (reading_reg || pending_reg || u_egress.read_stripe_reg == 0);
      assert (!pending_reg || u_egress.read_stripe_reg == 4'd1);

      // Read each stripe from 2 on as the last pair of the stripe two before it is loaded
      assert ((eg_rd_valid && eg_rd_stripe > 1) == (u_egress.load &&
              u_egress.beat_reg[2:0] == 3'd7 && u_egress.beat_reg < 7'd112));
      assert (!(eg_rd_valid && eg_rd_stripe > 1) ||
              eg_rd_stripe == 4'(u_egress.beat_reg >> 3) + 4'd2);
      assert (!reading_reg || open_reg);
      assert (!reading_reg || !pending_reg);
      assert (!u_egress.sending_reg || u_egress.busy_reg);
      assert (!u_egress.out_valid_reg || u_egress.busy_reg);
      assert (!(u_egress.out_valid_reg && u_egress.out_last_reg) || !u_egress.sending_reg);
      assert (!(u_egress.out_valid_reg && u_egress.out_last_reg) ||
              u_egress.out_user_reg[2+:SEQ_W] == u_egress.frame_seq_reg);
      assert (!(u_egress.out_valid_reg && u_egress.out_last_reg) || {
        u_egress.out_user_reg[2+16+:4], u_egress.out_user_reg[2+20], u_egress.out_user_reg[2+21+:`MGW_CNT_W]
      } == status_of(
          open_seq_reg
      ));
      assert (open_reg == (u_egress.sending_reg || u_egress.out_valid_reg));
      assert (!u_egress.out_valid_reg || u_egress.sending_reg || u_egress.out_last_reg);
      assert (!u_egress.sending_reg || u_egress.beat_reg <= 7'(`MGW_BEATS_OUT - 1));
      assert (reading_reg || !u_egress.sending_reg || u_egress.beat_reg >= 7'(112));
      assert (!reading_reg || u_egress.read_stripe_reg != 0);
      assert (!reading_reg || u_egress.sending_reg);
      assert (u_egress.frame_parity_reg == u_egress.parity_reg || pending_reg);
      assert (!pending_reg || u_egress.frame_parity_reg != u_egress.parity_reg || !open_reg);

      // Status FIFO, entries oldest first from the frame to pop next
      assert (popped_tag_reg == (u_egress.sending_reg ? open_seq_reg : (pending_reg ?
              pending_seq_reg : (waiting_reg != 0 ? seq_reg[0] : tag_reg - 3'(in_flight)))));
      assert (u_egress.status_tail_reg - u_egress.status_head_reg == statuses);
      for (int k = 0; k < STATUS_MAX; k++) begin
        if (k < statuses) begin
          assert (u_egress.status_reg[u_egress.status_head_reg+3'(k)] ==
                  entry_of(popped_tag_reg + 3'(k)));
        end
      end

      // Reads in flight return in order with their stripe and buffer
      assert (!u_egress.cross_valid_reg || read_pipe_reg[RD_LAT]);
      assert (u_egress.cross_valid_reg == read_pipe_reg[RD_LAT]);
      assert (u_egress.check_valid_reg == read_pipe_reg[RD_LAT+1]);
      if (read_pipe_reg[RD_LAT-1]) begin
        assert (u_egress.capture_stripe_reg == pipe_stripe_reg[RD_LAT-1]);
        assert (u_egress.capture_buffer == pipe_buffer_reg[RD_LAT-1]);
      end
      if (read_pipe_reg[RD_LAT]) begin
        assert (u_egress.cross_buffer_reg == pipe_buffer_reg[RD_LAT]);
        assert (u_egress.cross_last_reg == (pipe_stripe_reg[RD_LAT] == LAST_STRIPE));
      end
      if (read_pipe_reg[RD_LAT+1]) begin
        assert (u_egress.check_buffer_reg == pipe_buffer_reg[RD_LAT+1]);
        assert (u_egress.check_last_reg == (pipe_stripe_reg[RD_LAT+1] == LAST_STRIPE));
      end
      for (int k = 0; k < STAGES; k++) begin
        if (read_pipe_reg[k]) begin
          if (pipe_stripe_reg[k] == LAST_STRIPE) begin
            assert (!reading_reg && !pending_reg && drain_age_reg == 4'(k + 1));
          end
          if (pipe_stripe_reg[k] == 0) begin
            assert (pending_reg && 32'(pending_age_reg) == ((k + 1 < LEAD) ? k + 1 : LEAD) ||
                    open_reg && !pending_reg);
            assert (pipe_buffer_reg[k] == u_egress.parity_reg);
          end else begin
            assert (open_reg && !pending_reg);
            assert (pipe_buffer_reg[k] == (pipe_stripe_reg[k][0] ^ u_egress.frame_parity_reg));
          end
          if (pipe_stripe_reg[k] != 0 && pipe_stripe_reg[k] != LAST_STRIPE) begin
            if (reading_reg)
              assert (pipe_stripe_reg[k] < u_egress.read_stripe_reg);
              else assert (open_reg && 32'(drain_age_reg) <= k);
            assert (7'(pipe_stripe_reg[k]) >= u_egress.beat_reg >> 3);
          end
          if (pipe_stripe_reg[k] == 0 && open_reg && !pending_reg) begin
            assert (reading_reg && u_egress.beat_reg < 7'd8);
          end
        end
      end

      if (open_reg && !reading_reg && drain_age_reg < 4'(DRAIN_HOLD)) begin
        assert (read_pipe_reg[drain_age_reg-1'b1] && pipe_stripe_reg[drain_age_reg-1'b1] ==
                LAST_STRIPE);
      end

      // Follow the capture count from the oldest read in flight, or the next read to issue
      begin
        logic found;
        logic [3:0] newest;
        found = 1'b0;
        for (int k = RD_LAT - 1; k >= 0; k--) begin
          if (read_pipe_reg[k]) begin
            if (!found) begin
              assert (u_egress.capture_stripe_reg == pipe_stripe_reg[k]);
              assert (u_egress.capture_buffer == pipe_buffer_reg[k]);
            end else begin
              assert (pipe_stripe_reg[k] == newest + 4'd1);
            end
            found  = 1'b1;
            newest = pipe_stripe_reg[k];
          end
        end
        if (found) assert (u_egress.read_stripe_reg == newest + 4'd1);
        if (!found) begin
          if (reading_reg) begin
            assert (u_egress.capture_stripe_reg == u_egress.read_stripe_reg);
            assert (u_egress.capture_buffer == (u_egress.read_stripe_reg[0] ^ u_egress.parity_reg));
          end else if (pending_reg) begin
            assert (u_egress.capture_stripe_reg == 4'd1);
            assert (u_egress.capture_parity_reg == u_egress.parity_reg);
          end else begin
            assert (u_egress.capture_stripe_reg == 0);
            assert (u_egress.capture_parity_reg == !u_egress.parity_reg);
          end
        end
      end

      // Reserve a buffer from each read to its last beat, or to the check of the parity stripe
      begin
        logic [1:0] busy;
        logic [4:0] requested;
        logic [4:0] released;
        logic fp;
        busy = '0;
        fp = u_egress.frame_parity_reg;
        requested = reading_reg ? 5'(u_egress.read_stripe_reg) : 5'd16;
        released = u_egress.sending_reg ? 5'(u_egress.beat_reg >> 3) : 5'd15;
        if (open_reg) begin
          for (int stripe = 0; stripe < 15; stripe++) begin
            if (5'(stripe) < requested && 5'(stripe) >= released) busy[stripe%2^fp] = 1'b1;
          end
          if (!reading_reg && drain_age_reg < 4'(DRAIN_HOLD)) busy[!fp] = 1'b1;
          if (reading_reg) assert (requested == released + 5'd2);
        end
        if (pending_reg) busy[u_egress.parity_reg] = 1'b1;
        assert (u_egress.buffer_busy_reg == busy);

        // Fill a buffer when its stripe leaves the crossing register
        for (int k = 0; k <= RD_LAT; k++) begin
          if (read_pipe_reg[k]) busy[pipe_buffer_reg[k]] = 1'b0;
        end
        assert (u_egress.buffer_full_reg == busy);
      end
      assert (drain_age_reg != 0 && drain_age_reg <= DRAIN_DONE);
      if (!open_reg) assert (drain_age_reg == DRAIN_DONE);
      if (open_reg && !u_egress.sending_reg) assert (!reading_reg && drain_age_reg == DRAIN_DONE);

      // Sum the row checks before the last beat can load
      if (u_egress.sending_reg && !reading_reg && drain_age_reg != DRAIN_DONE) begin
        assert (u_egress.beat_reg <= 7'd111 + 7'(drain_age_reg));
      end
      if (u_egress.sending_reg && !reading_reg && drain_age_reg == DRAIN_DONE) begin
        assert (u_egress.check_done_reg);
      end

      // Finish the row checks once the parity stripe's flags are registered
      assert (!(u_egress.flags_valid_reg && u_egress.flags_last_reg) ||
              open_reg && !reading_reg && drain_age_reg == 4'(DRAIN_HOLD));
      if (open_reg && !reading_reg && drain_age_reg == 4'(DRAIN_HOLD)) begin
        assert (u_egress.flags_valid_reg && u_egress.flags_last_reg && u_egress.sending_reg);
      end
      assert (!u_egress.check_done_reg ||
              u_egress.sending_reg && !reading_reg && drain_age_reg == DRAIN_DONE);
      if (!reading_reg && !pending_reg && drain_age_reg >= 4'(DRAIN_HOLD)) begin
        assert (read_pipe_reg == '0);
      end
    end
  end

endmodule
