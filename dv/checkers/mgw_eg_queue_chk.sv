// Egress frame queue, status and launch checker

`include "mgw_defs.vh"

module mgw_eg_queue_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic [     `MGW_STAMP_W-1:0] time_now,
    input logic                         done_valid,
    input logic [       `MGW_SET_W-1:0] done_set,
    input logic [       `MGW_SEQ_W-1:0] done_seq,
    input logic [     `MGW_STAMP_W-1:0] done_stamp,
    input logic                         done_mode,
    input logic                         status_valid,
    input logic [                  3:0] status_halves,
    input logic                         status_early,
    input logic [       `MGW_CNT_W-1:0] status_fails,
    input logic                         status_pop,
    input logic                         eg_rd_valid,
    input logic [       `MGW_SET_W-1:0] eg_rd_set,
    input logic [                  3:0] eg_rd_stripe,
    input logic                         eg_launch,
    input logic [       `MGW_SET_W-1:0] eg_launch_set,
    input logic                         m_axis_info_tvalid,
    input logic                         m_axis_info_tready,
    input logic [`MGW_INFO_TUSER_W-1:0] m_axis_info_tuser,
    input logic                         m_axis_info_tlast
);

  localparam int SET_W = `MGW_SET_W;
  localparam int SEQ_W = `MGW_SEQ_W;
  localparam int STAMP_W = `MGW_STAMP_W;
  localparam int STATUS_W = 4 + 1 + `MGW_CNT_W;
  localparam int SLOTS = 8;
  localparam int INDEX_W = 3;
  localparam int AGE_W = 10;
  localparam int LEAD = `MGW_EG_ROT_LAT;
  localparam int STATUS_MAX = `MGW_SETS + 1;
  localparam logic [AGE_W-1:0] START = AGE_W'(`MGW_LAUNCH - LEAD);
  localparam logic [AGE_W-1:0] START_6 = AGE_W'(`MGW_LAUNCH_6 - LEAD);

  // The read of stripe 15 takes its buffer for this many cycles, and stripe 0 of the next frame
  // reuses it.
  localparam int DRAIN_HOLD = `MGW_EG_RD_LAT + LEAD + 1;

  // Frames in push order
  logic [INDEX_W-1:0] pushed_reg;
  logic [INDEX_W-1:0] started_reg;
  logic [INDEX_W-1:0] sent_reg;
  logic [INDEX_W-1:0] statuses_reg;
  logic [INDEX_W-1:0] popped_reg;
  logic pending_reg;
  logic open_reg;
  logic reading_reg;
  int drain_age_reg;
  logic [SET_W-1:0] set_reg[SLOTS];
  logic [SEQ_W-1:0] seq_reg[SLOTS];
  logic [STATUS_W-1:0] status_reg[SLOTS];
  logic [AGE_W-1:0] age_reg[SLOTS];
  logic [AGE_W-1:0] start_reg[SLOTS];

  // Name the head frame, which may arrive in this cycle
  logic [INDEX_W-1:0] waiting;
  logic [AGE_W-1:0] push_age;
  logic [AGE_W-1:0] push_start;
  logic head_now;
  logic head_valid;
  logic [SET_W-1:0] head_set;
  logic head_due;
  logic first_read;
  logic last_read;
  logic start_free;
  logic last_handshake;
  logic [SEQ_W-1:0] out_seq;
  logic [STATUS_W-1:0] out_status;

  always_comb begin
    waiting = pushed_reg - started_reg;
    push_age = AGE_W'(STAMP_W'(time_now - done_stamp));
    push_start = done_mode ? START_6 : START;
    head_now = (waiting == 0);
    head_valid = !head_now || done_valid;
    head_set = head_now ? done_set : set_reg[started_reg];
    head_due = head_valid && (head_now ? push_age >= push_start :
        age_reg[started_reg] >= start_reg[started_reg]);
    first_read = eg_rd_valid && eg_rd_stripe == 0;
    last_read = eg_rd_valid && eg_rd_stripe == 4'(`MGW_STRIPES - 1);
    start_free = !pending_reg && !reading_reg && drain_age_reg >= DRAIN_HOLD;
    last_handshake = m_axis_info_tvalid && m_axis_info_tready && m_axis_info_tlast;
    out_seq = m_axis_info_tuser[2+:SEQ_W];
    out_status = m_axis_info_tuser[2+SEQ_W+:STATUS_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_reg <= '0;
      started_reg <= '0;
      sent_reg <= '0;
      statuses_reg <= '0;
      popped_reg <= '0;
      pending_reg <= 1'b0;
      open_reg <= 1'b0;
      reading_reg <= 1'b0;
      drain_age_reg <= DRAIN_HOLD;
    end else begin

      // Age every waiting frame up to its first read
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (age_reg[slot] < start_reg[slot]) age_reg[slot] <= age_reg[slot] + 1'b1;
      end

      // Record a finished decode with the first-read offset of its mode
      if (done_valid) begin
        set_reg[pushed_reg] <= done_set;
        seq_reg[pushed_reg] <= done_seq;
        start_reg[pushed_reg] <= push_start;
        age_reg[pushed_reg] <= (push_age >= push_start) ? push_start : push_age + 1'b1;
        pushed_reg <= pushed_reg + 1'b1;
      end
      if (status_valid) begin
        status_reg[statuses_reg] <= {status_fails, status_early, status_halves};
        statuses_reg <= statuses_reg + 1'b1;
      end
      if (status_pop) popped_reg <= popped_reg + 1'b1;

      // Follow the frame from its first read to its last beat
      if (first_read) begin
        started_reg <= started_reg + 1'b1;
        pending_reg <= 1'b1;
      end
      if (eg_launch) begin
        pending_reg <= 1'b0;
        open_reg <= 1'b1;
        reading_reg <= 1'b1;
      end else if (last_handshake) begin
        open_reg <= 1'b0;
      end
      drain_age_reg <= drain_age_reg + 1;
      if (last_read) begin
        reading_reg   <= 1'b0;
        drain_age_reg <= 1;
      end
      if (last_handshake) sent_reg <= sent_reg + 1'b1;
    end
  end

  // Hold at most one frame a set
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_valid |-> waiting < INDEX_W'(`MGW_SETS))
  else $error("a fifth frame waits for its first read");

  // Read the head frame alone, exactly when it falls due and egress can take it
  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && first_read |-> head_valid)
  else $error("stripe 0 read with no frame waiting");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && first_read |-> eg_rd_set == head_set)
  else $error("stripe 0 read of a frame other than the oldest");

  a_read_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && first_read |-> head_due)
  else $error("stripe 0 read before the frame falls due");

  a_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && first_read |-> start_free)
  else $error("stripe 0 read while the previous frame still reads or holds its buffer");

  a_read_due :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && head_due && start_free |-> first_read)
  else $error("due frame not read while egress can take it");

  a_launch_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && eg_launch |-> pending_reg && eg_launch_set == set_reg[started_reg-1'b1])
  else $error("launch of a frame other than the one read ahead");

  // Count the edges in a row that sampled rst_n high, up to LEAD
  int unsigned high_run_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) high_run_reg <= 0;
    else if (high_run_reg < LEAD) high_run_reg <= high_run_reg + 1;
  end

  // Give every record one status, two cycles later, and keep each until its last beat
  // A one-cycle rst_n between the record and its status discards both, so every edge between
  // them must sample rst_n high.
  a_status_follows_record :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && high_run_reg >= LEAD |->
      status_valid == $past(
      done_valid, LEAD
  ))
  else $error("status not two cycles after its record");

  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && status_valid |-> INDEX_W'(statuses_reg - popped_reg) < INDEX_W'(STATUS_MAX))
  else $error("status FIFO overflow");

  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && status_pop |-> statuses_reg != popped_reg)
  else $error("status FIFO underflow");

  // Send every launched frame once, in order, with its own status
  a_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && last_handshake |-> open_reg)
  else $error("last beat of a frame that was not launched");

  a_sent_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && last_handshake |-> out_seq == seq_reg[sent_reg])
  else $error("frame left out of order");

  a_sent_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && last_handshake |-> out_status == status_reg[sent_reg])
  else $error("last beat carries the status of another frame");

endmodule

bind mgw_egress mgw_eg_queue_chk u_eg_queue_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .time_now          (time_now),
    .done_valid        (done_valid),
    .done_set          (done_set),
    .done_seq          (done_seq),
    .done_stamp        (done_stamp),
    .done_mode         (done_mode),
    .status_valid      (status_valid),
    .status_halves     (status_halves),
    .status_early      (status_early),
    .status_fails      (status_fails),
    .status_pop        (load_last),
    .eg_rd_valid       (eg_rd_valid && !eg_rd_stair),
    .eg_rd_set         (eg_rd_set),
    .eg_rd_stripe      (eg_rd_stripe),
    .eg_launch         (eg_launch),
    .eg_launch_set     (eg_launch_set),
    .m_axis_info_tvalid(m_axis_info_tvalid && !stair_active),
    .m_axis_info_tready(m_axis_info_tready),
    .m_axis_info_tuser (m_axis_info_tuser),
    .m_axis_info_tlast (m_axis_info_tlast)
);
