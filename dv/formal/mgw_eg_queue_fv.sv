// Egress queue and launch proof harness

`include "mgw_defs.vh"

module mgw_eg_queue_fv (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           done_valid,
    input logic [         `MGW_SET_W-1:0] done_set,
    input logic [                    9:0] done_age,
    input logic                           done_mode,
    input logic [                    3:0] done_halves,
    input logic                           done_early,
    input logic [         `MGW_CNT_W-1:0] done_fails,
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
  localparam logic [AGE_W-1:0] LAUNCH = AGE_W'(`MGW_LAUNCH);
  localparam logic [AGE_W-1:0] LAUNCH_6 = AGE_W'(`MGW_LAUNCH_6);
  localparam int RD_LAT = `MGW_EG_RD_LAT;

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

  // Launch each frame at the offset of its mode
  logic [AGE_W-1:0] done_launch;
  assign done_launch = done_mode ? LAUNCH_6 : LAUNCH;

  // Return egress reads after the frame store latency
  logic [RD_LAT-1:0] read_pipe_reg;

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

  always_ff @(posedge clk) begin
    if (!rst_n) read_pipe_reg <= '0;
    else read_pipe_reg <= {read_pipe_reg[RD_LAT-2:0], eg_rd_valid};
  end

  mgw_egress u_egress (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_reg),
      .done_valid        (done_valid),
      .done_set          (done_set),
      .done_seq          (done_seq),
      .done_stamp        (done_stamp),
      .done_due          (done_age == done_launch),
      .done_mode         (done_mode),
      .done_halves       (done_halves),
      .done_early        (done_early),
      .done_fails        (done_fails),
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
      .ev_frame_out      (ev_frame_out),
      .ev_uncorrectable  (ev_uncorrectable)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  // Keep the waiting frames oldest first
  logic [COUNT_W-1:0] waiting_reg;
  logic [SET_W-1:0] set_reg[DEPTH];
  logic [TAG_W-1:0] seq_reg[DEPTH];
  logic [AGE_W-1:0] age_reg[DEPTH];
  logic [AGE_W-1:0] launch_reg[DEPTH];
  logic open_reg;
  logic [TAG_W-1:0] open_seq_reg;

  // Name the head frame, which may be pushed in this very cycle
  logic head_now;
  logic head_valid;
  logic [SET_W-1:0] head_set;
  logic [TAG_W-1:0] head_seq;
  logic head_due;
  logic last_handshake;
  logic [SEQ_W-1:0] out_seq;

  always_comb begin
    head_now = (waiting_reg == 0);
    head_valid = !head_now || done_valid;
    head_set = head_now ? done_set : set_reg[0];
    head_seq = head_now ? tag_reg : seq_reg[0];
    head_due = head_valid && (head_now ? done_age == done_launch : age_reg[0] == launch_reg[0]);
    last_handshake = m_axis_info_tvalid && m_axis_info_tready && m_axis_info_tlast;
    out_seq = m_axis_info_tuser[2+:SEQ_W];
  end

  // Keep the environment to the decoder's limits
  // At most four frames wait for launch, because each holds a frame set until then, and a frame
  // is done no later than its launch time. The mode of each frame is free, so frames of both
  // modes may wait side by side.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n && done_valid) begin
      assume (waiting_reg < COUNT_W'(DEPTH));
      assume (done_age <= done_launch);
    end
  end

  // Follow each frame from push to its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_reg <= '0;
      waiting_reg <= '0;
      open_reg <= 1'b0;
    end else begin
      logic [COUNT_W-1:0] count;
      count = waiting_reg;

      // Age the waiting frames
      for (int k = 0; k < DEPTH; k++) begin
        if (age_reg[k] != launch_reg[k]) age_reg[k] <= age_reg[k] + 1'b1;
      end

      // Shift out a launched frame
      if (eg_launch && !head_now) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          set_reg[k] <= set_reg[k+1];
          seq_reg[k] <= seq_reg[k+1];
          launch_reg[k] <= launch_reg[k+1];
          age_reg[k] <= (age_reg[k+1] == launch_reg[k+1]) ? launch_reg[k+1] : age_reg[k+1] + 1'b1;
        end
        count = count - 1'b1;
      end

      // Append a pushed frame unless it leaves at once
      if (done_valid) begin
        tag_reg <= tag_reg + 1'b1;
        if (!(eg_launch && head_now)) begin
          set_reg[count] <= done_set;
          seq_reg[count] <= tag_reg;
          launch_reg[count] <= done_launch;
          age_reg[count] <= (done_age == done_launch) ? done_launch : done_age + 1'b1;
          count = count + 1'b1;
        end
      end
      waiting_reg <= count;

      if (eg_launch) begin
        open_reg <= 1'b1;
        open_seq_reg <= head_seq;
      end else if (last_handshake) begin
        open_reg <= 1'b0;
      end
    end
  end

  // Launch the head frame alone, exactly when it falls due with egress free
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (!eg_launch || head_valid);
      assert (!eg_launch || eg_launch_set == head_set);
      assert (!eg_launch || head_due);
      assert (!eg_launch || !open_reg);
      assert (!(head_due && !open_reg) || eg_launch);
      assert (!last_handshake || open_reg);
      assert (!last_handshake || out_seq == SEQ_W'(open_seq_reg));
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
      assert (u_egress.busy_reg == open_reg);
      assert (!u_egress.busy_reg || u_egress.frame_seq_reg == SEQ_W'(open_seq_reg));
      assert (!u_egress.sending_reg || u_egress.busy_reg);
      assert (!u_egress.out_valid_reg || u_egress.busy_reg);
      assert (!(u_egress.out_valid_reg && u_egress.out_last_reg) || !u_egress.sending_reg);
      assert (!(u_egress.out_valid_reg && u_egress.out_last_reg) ||
              u_egress.out_user_reg[2+:SEQ_W] == u_egress.frame_seq_reg);
      assert (waiting_reg <= COUNT_W'(DEPTH));
      assert (queue_count == SET_W'(waiting_reg));
      for (int k = 0; k < DEPTH; k++) begin
        logic [SET_W-1:0] entry;
        entry = queue_head + SET_W'(k);
        assert (u_egress.u_queue.valid_reg[entry] == (k < waiting_reg));
        if (k < waiting_reg) begin
          assert (launch_reg[k] == LAUNCH || launch_reg[k] == LAUNCH_6);
          assert (age_reg[k] <= launch_reg[k]);
          assert (u_egress.u_queue.record_reg[entry][SEQ_W+4+1+`MGW_CNT_W+:SET_W] == set_reg[k]);
          assert (u_egress.u_queue.record_reg[entry][4+1+`MGW_CNT_W+:SEQ_W] == SEQ_W'(seq_reg[k]));
          assert (u_egress.u_queue.due_reg[entry] == (age_reg[k] == launch_reg[k]));
          assert (age_reg[k] == launch_reg[k] || u_egress.u_queue.target_reg[entry] ==
                  time_reg + STAMP_W'(launch_reg[k] - age_reg[k]));
        end
      end
    end
  end

endmodule
