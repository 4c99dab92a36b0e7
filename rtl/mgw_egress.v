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
    input  [                    3:0] done_halves,
    input                            done_early,
    input  [         `MGW_CNT_W-1:0] done_fails,
    output                           eg_rd_valid,
    output [         `MGW_SET_W-1:0] eg_rd_set,
    output [                    3:0] eg_rd_stripe,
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
    output                           ev_frame_out,
    output                           ev_uncorrectable
);

  localparam integer N = `MGW_N;
  localparam integer K = `MGW_K;
  localparam integer STRIPE_BITS = `MGW_STRIPES * N;
  localparam integer INDEX_W = 7;
  localparam integer PAIR_W = 3;
  localparam integer STRIPE_W = 4;
  localparam integer WAIT_W = 3;
  localparam integer HALVES_W = 4;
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
  wire [HALVES_W-1:0] queue_halves;
  wire queue_early;
  wire [`MGW_CNT_W-1:0] queue_fails;

  // Hold the frame in progress
  reg busy_reg;
  reg sending_reg;
  reg [`MGW_SET_W-1:0] frame_set_reg;
  reg [`MGW_SEQ_W-1:0] frame_seq_reg;
  reg [HALVES_W-1:0] frame_halves_reg;
  reg frame_early_reg;
  reg [`MGW_CNT_W-1:0] frame_fails_reg;

  // Buffer two stripes
  reg reading_reg;
  reg [STRIPE_W-1:0] read_stripe_reg;
  reg [STRIPE_W-1:0] capture_stripe_reg;
  reg [1:0] buffer_busy_reg;
  reg [1:0] buffer_full_reg;
  reg [STRIPE_BITS-1:0] even_buffer_reg;
  reg [STRIPE_BITS-1:0] odd_buffer_reg;

  // Collect the row checks
  reg check_valid_reg;
  reg check_buffer_reg;
  reg check_last_reg;
  reg check_done_reg;
  reg row_bad_reg;
  reg flags_valid_reg;
  reg flags_last_reg;
  reg [`MGW_STRIPES-1:0] stripe_flags_reg;
  wire [`MGW_STRIPES-1:0] stripe_flags;

  // Hold the output beat
  reg [WAIT_W-1:0] wait_reg;
  reg [INDEX_W-1:0] beat_reg;
  reg out_valid_reg;
  reg out_last_reg;
  reg out_uncorrectable_reg;
  reg [`MGW_INFO_W-1:0] out_data_reg;
  reg [`MGW_INFO_TUSER_W-1:0] out_user_reg;

  // Choose the frame to launch
  // Pass a pushed record straight through an empty queue, because a frame can reach egress in
  // the very cycle it falls due. The due flags of the queue and of a pushed record are both
  // registered, so the launch waits on no stamp compare. It feeds the registered RAM controls
  // of the frame store, which read stripe 0 in the next cycle.
  wire bypass = !queue_valid;
  wire launch = !busy_reg && (queue_valid ? queue_due : (done_valid && done_due));
  wire [`MGW_SET_W-1:0] launch_set = bypass ? done_set : queue_set;

  mgw_eg_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .time_now   (time_now),
      .store      (done_valid),
      .push       (done_valid && !(launch && bypass)),
      .push_due   (done_due),
      .push_mode  (done_mode),
      .push_set   (done_set),
      .push_seq   (done_seq),
      .push_stamp (done_stamp),
      .push_halves(done_halves),
      .push_early (done_early),
      .push_fails (done_fails),
      .pop        (launch && !bypass),
      .head_valid (queue_valid),
      .head_due   (queue_due),
      .head_set   (queue_set),
      .head_seq   (queue_seq),
      .head_halves(queue_halves),
      .head_early (queue_early),
      .head_fails (queue_fails),
      .full       (queue_full)
  );

  // Issue stripe reads
  wire read_issue = reading_reg && !buffer_busy_reg[read_stripe_reg[0]];

  assign eg_rd_valid = launch || read_issue;
  assign eg_rd_set = launch ? launch_set : frame_set_reg;
  assign eg_rd_stripe = launch ? {STRIPE_W{1'b0}} : read_stripe_reg;
  assign eg_launch = launch;
  assign eg_launch_set = launch_set;
  assign eg_drain = read_issue && (read_stripe_reg == LAST_STRIPE);
  assign eg_drain_set = frame_set_reg;

  // Select the next beat
  wire [PAIR_W-1:0] pair = beat_reg[PAIR_W-1:0];
  wire beat_buffer = beat_reg[PAIR_W];
  wire last_beat = (beat_reg == LAST_BEAT);
  wire [STRIPE_BITS-1:0] beat_rows = beat_buffer ? odd_buffer_reg : even_buffer_reg;
  wire [K-1:0] lower_row = beat_rows[{pair, 1'b0}*N+:K];
  wire [K-1:0] upper_row = last_beat ? {K{1'b0}} : beat_rows[{pair, 1'b1}*N+:K];
  wire uncorrectable = (frame_fails_reg != {`MGW_CNT_W{1'b0}}) || row_bad_reg;
  wire [`MGW_STATUS_W-1:0] status = {
    1'b0, uncorrectable, frame_fails_reg, frame_early_reg, frame_halves_reg, frame_seq_reg
  };
  wire [`MGW_INFO_TUSER_W-1:0] beat_user = {
    last_beat ? status : {`MGW_STATUS_W{1'b0}}, !last_beat, beat_reg == {INDEX_W{1'b0}}
  };

  // Load a beat when the output is free
  wire handshake = out_valid_reg && m_axis_info_tready;
  wire beat_ready = buffer_full_reg[beat_buffer] && (!last_beat || check_done_reg);
  wire load = sending_reg && (wait_reg == {WAIT_W{1'b0}}) && beat_ready &&
      (!out_valid_reg || m_axis_info_tready);

  // Update the control state
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      sending_reg <= 1'b0;
      reading_reg <= 1'b0;
      read_stripe_reg <= {STRIPE_W{1'b0}};
      capture_stripe_reg <= {STRIPE_W{1'b0}};
      buffer_busy_reg <= 2'b00;
      buffer_full_reg <= 2'b00;
      check_valid_reg <= 1'b0;
      flags_valid_reg <= 1'b0;
      check_done_reg <= 1'b0;
      row_bad_reg <= 1'b0;
      wait_reg <= {WAIT_W{1'b0}};
      beat_reg <= {INDEX_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin

      // Start a frame
      if (launch) begin
        busy_reg <= 1'b1;
        sending_reg <= 1'b1;
        reading_reg <= 1'b1;
        read_stripe_reg <= {{(STRIPE_W - 1) {1'b0}}, 1'b1};
        capture_stripe_reg <= {STRIPE_W{1'b0}};
        buffer_busy_reg[0] <= 1'b1;
        check_done_reg <= 1'b0;
        row_bad_reg <= 1'b0;
        wait_reg <= WAIT_START;
        beat_reg <= {INDEX_W{1'b0}};
      end else if (wait_reg != {WAIT_W{1'b0}}) begin
        wait_reg <= wait_reg - 1'b1;
      end

      // Reserve a buffer for each read
      if (read_issue) begin
        buffer_busy_reg[read_stripe_reg[0]] <= 1'b1;
        read_stripe_reg <= read_stripe_reg + 1'b1;
        if (read_stripe_reg == LAST_STRIPE) begin
          reading_reg <= 1'b0;
        end
      end

      // Capture returned stripes
      check_valid_reg <= eg_rd_data_valid;
      if (eg_rd_data_valid) begin
        buffer_full_reg[capture_stripe_reg[0]] <= 1'b1;
        capture_stripe_reg <= capture_stripe_reg + 1'b1;
      end

      // Release the parity stripe once its row flags are taken
      flags_valid_reg <= check_valid_reg;
      if (check_valid_reg && check_last_reg) begin
        buffer_busy_reg[check_buffer_reg] <= 1'b0;
        buffer_full_reg[check_buffer_reg] <= 1'b0;
      end

      // Accumulate the row checks
      if (flags_valid_reg) begin
        row_bad_reg <= row_bad_reg || (|stripe_flags_reg);
        if (flags_last_reg) begin
          check_done_reg <= 1'b1;
        end
      end

      // Advance the beats and release a spent stripe
      if (handshake) begin
        out_valid_reg <= 1'b0;
        if (out_last_reg) begin
          busy_reg <= 1'b0;
        end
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

    end
  end

  // Keep the record of the launched frame
  always @(posedge clk) begin
    if (launch) begin
      frame_set_reg    <= launch_set;
      frame_seq_reg    <= bypass ? done_seq : queue_seq;
      frame_halves_reg <= bypass ? done_halves : queue_halves;
      frame_early_reg  <= bypass ? done_early : queue_early;
      frame_fails_reg  <= bypass ? done_fails : queue_fails;
    end
  end

  // Capture the stripe data
  always @(posedge clk) begin
    if (eg_rd_data_valid) begin
      if (capture_stripe_reg[0]) begin
        odd_buffer_reg <= eg_rd_h;
      end else begin
        even_buffer_reg <= eg_rd_h;
      end
      check_buffer_reg <= capture_stripe_reg[0];
      check_last_reg   <= (capture_stripe_reg == LAST_STRIPE);
    end
  end

  // Select the stripe to check
  // Every row has its own copy of the buffer select, because one select would drive the
  // multiplexers of all 4,096 bits. Synthesis must not merge the copies.
  wire [STRIPE_BITS-1:0] check_rows;

  genvar row;
  generate
    for (row = 0; row < `MGW_STRIPES; row = row + 1) begin : g_check_row
      (* keep *) reg select_reg;

      always @(posedge clk) begin
        if (eg_rd_data_valid) begin
          select_reg <= capture_stripe_reg[0];
        end
      end

      assign check_rows[row*N+:N] = select_reg ? odd_buffer_reg[row*N+:N] :
          even_buffer_reg[row*N+:N];
    end
  endgenerate

  // Check the rows of the stripe captured last
  // The row flags are registered before they are ORed, to keep the buffer select, the
  // syndromes and the reduction out of one cycle.
  mgw_eg_check u_check (
      .rows(check_rows),
      .bad (stripe_flags)
  );

  always @(posedge clk) begin
    if (check_valid_reg) begin
      stripe_flags_reg <= stripe_flags;
      flags_last_reg   <= check_last_reg;
    end
  end

  // Load the output registers
  // The next beat is kept apart from the load enable, which comes late from the output ready,
  // so that synthesis does not fold the enable into the row selection.
  (* keep *) wire [`MGW_INFO_W-1:0] out_next = {upper_row, lower_row};

  always @(posedge clk) begin
    if (load) begin
      out_data_reg <= out_next;
      out_user_reg <= beat_user;
      out_uncorrectable_reg <= last_beat && uncorrectable;
    end
  end

  // Reset the last-beat flag, so that tlast is known from the first cycle of a reset
  always @(posedge clk) begin
    if (!rst_n) begin
      out_last_reg <= 1'b0;
    end else if (load) begin
      out_last_reg <= last_beat;
    end
  end

  assign m_axis_info_tvalid = out_valid_reg;
  assign m_axis_info_tdata = out_data_reg;
  assign m_axis_info_tuser = out_user_reg;
  assign m_axis_info_tlast = out_last_reg;
  assign ev_frame_out = handshake && out_last_reg;
  assign ev_uncorrectable = handshake && out_uncorrectable_reg;

endmodule
