// Egress checker

`include "mgw_defs.vh"

module mgw_egress_chk (
    input                         clk,
    input                         rst_n,
    input [     `MGW_STAMP_W-1:0] time_now,
    input                         done_valid,
    input [     `MGW_STAMP_W-1:0] done_stamp,
    input                         done_due,
    input                         done_mode,
    input                         queue_push,
    input                         queue_pop,
    input                         queue_full,
    input                         eg_rd_valid,
    input                         eg_rd_stair,
    input [                  3:0] eg_rd_stripe,
    input [       `MGW_SET_W-1:0] eg_rd_set,
    input                         eg_launch,
    input [       `MGW_SET_W-1:0] eg_launch_set,
    input                         eg_drain,
    input [       `MGW_SET_W-1:0] eg_drain_set,
    input                         stair_active,
    input                         m_axis_info_tvalid,
    input                         m_axis_info_tready,
    input [      `MGW_INFO_W-1:0] m_axis_info_tdata,
    input [`MGW_INFO_TUSER_W-1:0] m_axis_info_tuser,
    input                         m_axis_info_tlast,
    input                         ev_frame_out
);

  localparam [3:0] LAST_STRIPE = `MGW_STRIPES - 1;
  localparam [6:0] DRAIN_BEAT = 7'd111;
  localparam integer OUT_LAT = `MGW_EG_OUT_LAT;
  localparam integer LEAD = `MGW_EG_ROT_LAT;
  localparam [`MGW_STAMP_W-1:0] LAUNCH = `MGW_LAUNCH;
  localparam [`MGW_STAMP_W-1:0] LAUNCH_6 = `MGW_LAUNCH_6;

  // Age the finished frame from its start of frame, two cycles ahead of its decode end
  wire [`MGW_STAMP_W-1:0] done_age = time_now - done_stamp + `MGW_STAMP_W'(LEAD);
  wire [`MGW_STAMP_W-1:0] done_launch = done_mode ? LAUNCH_6 : LAUNCH;

  wire handshake = m_axis_info_tvalid && m_axis_info_tready;
  wire sof = m_axis_info_tuser[`MGW_TUSER_SOF];

  reg held_reg;
  reg open_reg;
  reg read_reg;
  reg [`MGW_SET_W-1:0] read_set_reg;
  reg [`MGW_SET_W-1:0] frame_set_reg;
  reg [6:0] beat_count_reg;
  reg later_read_reg;
  reg [6:0] later_read_beat_reg;
  reg last_read_reg;
  reg [`MGW_SET_W-1:0] last_read_set_reg;
  int read_age_reg;
  wire frame_read = eg_rd_valid && !eg_rd_stair;
  wire first_read = frame_read && eg_rd_stripe == 0;
  wire later_read = frame_read && eg_rd_stripe > 1;
  wire last_read = frame_read && eg_rd_stripe == LAST_STRIPE;

  // Track a held beat, the frame in progress and a first read not yet launched
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
      open_reg <= 1'b0;
      read_reg <= 1'b0;
      later_read_reg <= 1'b0;
      last_read_reg <= 1'b0;
    end else begin
      held_reg <= m_axis_info_tvalid && !m_axis_info_tready;
      later_read_reg <= later_read;
      later_read_beat_reg <= {eg_rd_stripe - 4'd2, 3'b111};
      last_read_reg <= last_read;
      last_read_set_reg <= eg_rd_set;
      if (eg_launch) begin
        open_reg <= 1'b1;
        frame_set_reg <= eg_launch_set;
      end else if (handshake && m_axis_info_tlast) begin
        open_reg <= 1'b0;
      end
      read_age_reg <= read_age_reg + 1;
      if (eg_launch) read_reg <= 1'b0;
      if (first_read) begin
        read_reg <= 1'b1;
        read_set_reg <= eg_rd_set;
        read_age_reg <= 1;
      end
    end
  end

  // Number each beat from its start of frame, leaving the staircase blocks to their own checker
  wire new_beat = m_axis_info_tvalid && !held_reg && !stair_active;
  wire [6:0] beat_index = sof ? 7'd0 : beat_count_reg;
  wire spent_beat = new_beat && beat_index[2:0] == 3'b111 && beat_index <= DRAIN_BEAT;

  always @(posedge clk) begin
    if (handshake) beat_count_reg <= beat_index + 7'd1;
  end

  // Check the stream rules
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_info_tvalid)
  else $error("tvalid high after a reset cycle");

  a_hold_under_backpressure :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_info_tvalid && !m_axis_info_tready |=>
      m_axis_info_tvalid && $stable(
      m_axis_info_tdata
  ) && $stable(
      m_axis_info_tuser
  ) && $stable(
      m_axis_info_tlast
  ))
  else $error("beat changed or withdrawn under backpressure");

  a_last_has_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_info_tvalid && !m_axis_info_tlast |->
      m_axis_info_tuser[`MGW_TUSER_STATUS] == 0 && m_axis_info_tuser[`MGW_TUSER_UPPER])
  else $error("status or upper flag on a beat other than the last");

  a_last_lower_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_info_tvalid && m_axis_info_tlast && !stair_active |->
      !m_axis_info_tuser[`MGW_TUSER_UPPER] && !sof &&
      m_axis_info_tdata[`MGW_INFO_W-1:`MGW_K] == 0)
  else $error("last beat carries an upper row");

  // Never overflow the queue
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && queue_push && queue_full |-> queue_pop)
  else $error("frame queue overflow");

  // Mark a finished frame due from the launch time of its mode
  a_done_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_valid |-> done_due == (done_age >= done_launch))
  else $error("due flag of a finished frame differs from its stamp and mode");

  // Launch two cycles after the first read, or once the previous frame has left
  a_one_first_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && first_read |-> !read_reg)
  else $error("read of stripe 0 while another frame waits for its launch");

  a_launch_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && eg_launch |-> read_reg && read_age_reg >= LEAD && eg_launch_set == read_set_reg)
  else $error("launch without the read of its stripe 0 two cycles before");

  a_launch_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eg_launch |-> !open_reg)
  else $error("launch while a frame is still leaving");

  a_launch_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && read_reg && read_age_reg >= LEAD && !open_reg |-> eg_launch)
  else $error("read-ahead frame not launched while egress is free");

  // Read stripe 1 at the launch and each later stripe as the last pair of the stripe two before
  // it is loaded, so that the RAM read of stripe 15 lands one cycle after eg_drain
  a_read_stripe_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> eg_launch == (frame_read && eg_rd_stripe == 1))
  else $error("read of stripe 1 apart from the launch");

  a_read_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && later_read |-> open_reg && eg_rd_set == frame_set_reg)
  else $error("read of stripe %0d outside the frame being sent", eg_rd_stripe);

  a_read_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && later_read_reg |-> new_beat && beat_index == later_read_beat_reg)
  else $error("stripe read not one cycle before beat %0d is first valid", later_read_beat_reg);

  a_beat_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && spent_beat |-> later_read_reg && later_read_beat_reg == beat_index)
  else $error("beat %0d first valid without the stripe read a cycle before", beat_index);

  a_drain_after_stripe_15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> eg_drain == last_read_reg && (!eg_drain || eg_drain_set == last_read_set_reg))
  else $error("eg_drain apart from the cycle after the read of stripe 15");

  a_drain_at_beat_111 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> eg_drain == (new_beat && beat_index == DRAIN_BEAT))
  else $error("eg_drain apart from the first valid cycle of beat 111");

  // Time the first beat exactly
  a_first_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eg_launch |-> ##OUT_LAT(new_beat && sof))
  else $error("first beat not valid MGW_EG_OUT_LAT cycles after launch");

  a_first_beat_launched :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && new_beat && sof |-> $past(
      eg_launch, OUT_LAT
  ))
  else $error("first beat without a launch MGW_EG_OUT_LAT cycles before");

  a_frame_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_frame_out == (handshake && m_axis_info_tlast))
  else $error("ev_frame_out differs from the last handshake");

endmodule

bind mgw_egress mgw_egress_chk u_egress_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .time_now          (time_now),
    .done_valid        (done_valid),
    .done_stamp        (done_stamp),
    .done_due          (done_due),
    .done_mode         (done_mode),
    .queue_push        (done_valid && !(start && bypass)),
    .queue_pop         (start && !bypass),
    .queue_full        (queue_full),
    .eg_rd_valid       (eg_rd_valid),
    .eg_rd_stair       (eg_rd_stair),
    .eg_rd_stripe      (eg_rd_stripe),
    .eg_rd_set         (eg_rd_set),
    .eg_launch         (eg_launch),
    .eg_launch_set     (eg_launch_set),
    .eg_drain          (eg_drain),
    .eg_drain_set      (eg_drain_set),
    .stair_active      (stair_active),
    .m_axis_info_tvalid(m_axis_info_tvalid),
    .m_axis_info_tready(m_axis_info_tready),
    .m_axis_info_tdata (m_axis_info_tdata),
    .m_axis_info_tuser (m_axis_info_tuser),
    .m_axis_info_tlast (m_axis_info_tlast),
    .ev_frame_out      (ev_frame_out)
);

// Staircase egress checker
module mgw_eg_stair_chk (
    input                         clk,
    input                         rst_n,
    input [     `MGW_STAMP_W-1:0] time_now,
    input                         copy_valid,
    input [  `MGW_SC_BLOCK_W-1:0] copy_block,
    input [       `MGW_SEQ_W-1:0] copy_seq,
    input [     `MGW_STAMP_W-1:0] copy_stamp,
    input                         rd_valid,
    input [       `MGW_SET_W-1:0] rd_set,
    input [                  3:0] rd_stripe,
    input                         rd_half,
    input                         kept,
    input                         drop,
    input                         store_write,
    input                         store_read,
    input [                  5:0] store_addr,
    input                         launch,
    input [                  2:0] head_slot,
    input                         sending,
    input                         busy,
    input [                  2:0] wait_count,
    input                         out_free,
    input                         out_done,
    input                         load,
    input [                  4:0] beat,
    input [`MGW_INFO_TUSER_W-1:0] load_user
);

  localparam int LAUNCH = `MGW_SC_LAUNCH;
  localparam int COPY_LEAD = 3;
  localparam int READ_FIRST = COPY_LEAD - `MGW_FB_REQ_LEAD;
  localparam int SPACE = `MGW_SC_COPY_SPACE;
  localparam int TILES = `MGW_SC_TILES;
  localparam int OUT_LAT = `MGW_EG_OUT_LAT;
  localparam logic [4:0] FREE_BEAT = 5'(`MGW_SC_SLOT_FREE_BEAT);
  localparam logic [4:0] LAST_BEAT = 5'(`MGW_SC_BEATS - 1);

  typedef struct {
    int slot;
    int seq;
    int launch;
  } block_t;

  int cycle;
  int age;
  logic [`MGW_SC_BLOCK_W-1:0] block;
  logic [`MGW_SEQ_W-1:0] seq;
  logic [`MGW_STAMP_W-1:0] stamp;
  logic [63:0] pending;
  logic [7:0] held;
  logic free_reg;
  int last_done;
  int due;
  block_t waiting[$];
  block_t leaving[$];
  block_t entry;

  // Expect the copy reads in C_j - 2 + 2s, one tile row s at a time
  wire read_due = age >= READ_FIRST && age <= READ_FIRST + SPACE * (TILES - 1) &&
      (age - READ_FIRST) % SPACE == 0;
  wire [2:0] read_row = 3'((age - READ_FIRST) / SPACE);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      age <= 1 << 20;
      pending <= '0;
      held <= '0;
      free_reg <= 1'b0;
      last_done <= -(1 << 20);
      waiting.delete();
      leaving.delete();
    end else begin
      age <= age + 1;
      if (copy_valid) begin
        age   <= 1;
        block <= copy_block;
        seq   <= copy_seq;
        stamp <= copy_stamp;
      end

      // Follow every store word from its write to its read
      if (store_write) pending[store_addr] <= 1'b1;
      if (store_read) pending[store_addr] <= 1'b0;

      // Hold a slot from the keep until beat 28 of its block has been valid
      free_reg <= load && beat == FREE_BEAT;
      if (free_reg) held[leaving[0].slot] <= 1'b0;
      if (kept) begin
        held[block[2:0]] <= 1'b1;
        entry.slot = block[2:0];
        entry.seq = seq;
        entry.launch = cycle + int'(12'(stamp + 12'(LAUNCH) - time_now));
        waiting.push_back(entry);
      end

      // Follow each block from its launch to its last beat
      if (launch) begin
        leaving.push_back(waiting[0]);
        waiting.pop_front();
      end
      if (load && beat == LAST_BEAT) leaving.pop_front();
      if (out_done && busy) last_done <= cycle;
    end
  end

  // Give the cycle in which the next first beat is due on the output
  always_comb begin
    due = 0;
    if (leaving.size() != 0) begin
      due = leaving[0].launch + OUT_LAT;
      if (out_done && busy) begin
        if (cycle + 1 > due) due = cycle + 1;
      end else if (last_done + 1 > due) begin
        due = last_done + 1;
      end
    end
  end

  // Check the copy
  a_copy_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_valid |-> age >= `MGW_SC_STEP)
  else $error("copy commands less than a step apart");

  a_copy_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> rd_valid == read_due)
  else $error("copy read %b %0d cycles after copy_valid", rd_valid, age);

  a_copy_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rd_valid |->
      rd_stripe == {block[3], read_row} && rd_set == block[2:1] && rd_half == block[0])
  else $error("copy read of the wrong block or tile row");

  // Drop exactly when the slot still holds a block short of its beat 28
  a_drop_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (kept || drop) |-> age == COPY_LEAD)
  else $error("keep or drop apart from C_j");

  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && age == COPY_LEAD |-> (kept || drop) && drop == held[block[2:0]])
  else
    $error(
        "block %0d %s with its store slot %s",
        block,
        drop ? "dropped" : "kept",
        held[block[2:0]] ? "held" : "free"
    );

  // Never overwrite a tile row before it has been read, nor read one twice
  a_store_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && store_write |-> !pending[store_addr])
  else $error("store word %0d written before its last read", store_addr);

  a_store_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && store_read |-> pending[store_addr])
  else $error("store word %0d read without a write", store_addr);

  // Launch the oldest block, and send its first beat at L + 6 or right after the previous
  // block's last beat
  a_launch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && launch |-> waiting.size() != 0 && head_slot == waiting[0].slot)
  else $error("launch of a block other than the oldest kept");

  a_launch_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && launch |-> cycle >= waiting[0].launch)
  else $error("launch ahead of the block's launch time");

  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && load && beat == 0 |-> leaving.size() != 0 && cycle + 1 == due)
  else $error("first beat valid in cycle %0d, due in %0d", cycle + 1, due);

  // Never miss a beat with the output free
  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sending && (beat != 0 || wait_count == 0) && out_free |-> load)
  else $error("beat %0d not ready with the output free", beat);

  a_sent_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && load && beat == LAST_BEAT |->
      leaving.size() != 0 && load_user[2+:`MGW_SEQ_W] == `MGW_SEQ_W'(leaving[0].seq))
  else $error("last beat carries the status of another block");

endmodule

bind mgw_eg_stair mgw_eg_stair_chk u_eg_stair_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .time_now   (time_now),
    .copy_valid (copy_valid),
    .copy_block (copy_block),
    .copy_seq   (copy_seq),
    .copy_stamp (copy_stamp),
    .rd_valid   (rd_valid),
    .rd_set     (rd_set),
    .rd_stripe  (rd_stripe),
    .rd_half    (rd_half),
    .kept       (kept),
    .drop       (drop),
    .store_write(store_write),
    .store_read (store_read),
    .store_addr (store_addr),
    .launch     (launch),
    .head_slot  (head_slot),
    .sending    (sending_reg),
    .busy       (busy_reg),
    .wait_count (wait_reg),
    .out_free   (out_free),
    .out_done   (out_done),
    .load       (load),
    .beat       (beat_reg),
    .load_user  (load_user)
);
