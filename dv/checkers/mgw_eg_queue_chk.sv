// Egress frame queue and launch checker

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
  localparam int SLOTS = 8;
  localparam int INDEX_W = 3;
  localparam int AGE_W = 10;
  localparam logic [AGE_W-1:0] LAUNCH = AGE_W'(`MGW_LAUNCH);
  localparam logic [AGE_W-1:0] LAUNCH_6 = AGE_W'(`MGW_LAUNCH_6);

  // Frames in push order
  logic [INDEX_W-1:0] pushed_reg;
  logic [INDEX_W-1:0] launched_reg;
  logic [INDEX_W-1:0] sent_reg;
  logic open_reg;
  logic [SET_W-1:0] set_reg[SLOTS];
  logic [SEQ_W-1:0] seq_reg[SLOTS];
  logic [AGE_W-1:0] age_reg[SLOTS];
  logic [AGE_W-1:0] launch_reg[SLOTS];

  // Name the head frame, which may arrive in this cycle
  logic [INDEX_W-1:0] waiting;
  logic [AGE_W-1:0] push_age;
  logic [AGE_W-1:0] push_launch;
  logic head_now;
  logic head_valid;
  logic [SET_W-1:0] head_set;
  logic head_due;
  logic last_handshake;
  logic [SEQ_W-1:0] out_seq;

  always_comb begin
    waiting = pushed_reg - launched_reg;
    push_age = AGE_W'(STAMP_W'(time_now - done_stamp));
    push_launch = done_mode ? LAUNCH_6 : LAUNCH;
    head_now = (waiting == 0);
    head_valid = !head_now || done_valid;
    head_set = head_now ? done_set : set_reg[launched_reg];
    head_due = head_valid && (head_now ? push_age >= push_launch :
        age_reg[launched_reg] >= launch_reg[launched_reg]);
    last_handshake = m_axis_info_tvalid && m_axis_info_tready && m_axis_info_tlast;
    out_seq = m_axis_info_tuser[2+:SEQ_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_reg <= '0;
      launched_reg <= '0;
      sent_reg <= '0;
      open_reg <= 1'b0;
    end else begin

      // Age every waiting frame up to its launch time
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (age_reg[slot] < launch_reg[slot]) age_reg[slot] <= age_reg[slot] + 1'b1;
      end

      // Record a finished decode with the launch offset of its mode
      if (done_valid) begin
        set_reg[pushed_reg] <= done_set;
        seq_reg[pushed_reg] <= done_seq;
        launch_reg[pushed_reg] <= push_launch;
        age_reg[pushed_reg] <= (push_age >= push_launch) ? push_launch : push_age + 1'b1;
        pushed_reg <= pushed_reg + 1'b1;
      end

      // Follow the frame on the output
      if (eg_launch) begin
        launched_reg <= launched_reg + 1'b1;
        open_reg <= 1'b1;
      end else if (last_handshake) begin
        open_reg <= 1'b0;
      end
      if (last_handshake) sent_reg <= sent_reg + 1'b1;
    end
  end

  // Hold at most one frame a set
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_valid |-> waiting < INDEX_W'(`MGW_SETS))
  else $error("a fifth frame waits for launch");

  // Launch the head frame alone, exactly when it falls due
  a_launch_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eg_launch |-> head_valid)
  else $error("launch with no frame waiting");

  a_launch_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eg_launch |-> eg_launch_set == head_set)
  else $error("launch of a frame other than the oldest");

  a_launch_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eg_launch |-> head_due)
  else $error("launch before the frame falls due");

  a_launch_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eg_launch |-> !open_reg)
  else $error("launch while the previous frame is still leaving");

  a_launch_due :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && head_due && !open_reg |-> eg_launch)
  else $error("due frame not launched while egress is free");

  // Send every launched frame once, in order
  a_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && last_handshake |-> open_reg)
  else $error("last beat of a frame that was not launched");

  a_sent_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && last_handshake |-> out_seq == seq_reg[sent_reg])
  else $error("frame left out of order");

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
    .eg_launch         (eg_launch),
    .eg_launch_set     (eg_launch_set),
    .m_axis_info_tvalid(m_axis_info_tvalid),
    .m_axis_info_tready(m_axis_info_tready),
    .m_axis_info_tuser (m_axis_info_tuser),
    .m_axis_info_tlast (m_axis_info_tlast)
);
