// Scheduler start, channel, set-use and staircase step proof harness

`include "mgw_defs.vh"

module mgw_sched_fv (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fill_done,
    input logic [  `MGW_SET_W-1:0] fill_rec_set,
    input logic [  `MGW_SEQ_W-1:0] fill_rec_seq,
    input logic [`MGW_STAMP_W-1:0] fill_rec_stamp,
    input logic [  `MGW_CFG_W-1:0] fill_rec_cfg,
    input logic                    res_early_valid,
    input logic [             3:0] res_early_ok,
    input logic [             3:0] res_early_changed,
    input logic                    res_valid,
    input logic [  `MGW_TAG_W-1:0] res_tag,
    input logic [             3:0] res_ok,
    input logic [             3:0] res_vetoed,
    input logic [4*`MGW_CNT_W-1:0] res_ones,
    input logic [4*`MGW_CNT_W-1:0] res_zeros,
    input logic                    eg_launch,
    input logic [  `MGW_SET_W-1:0] eg_launch_set,
    input logic                    eg_drain,
    input logic [  `MGW_SET_W-1:0] eg_drain_set,

    input logic                       sc_done,
    input logic [`MGW_SC_BLOCK_W-1:0] sc_block,
    input logic [     `MGW_CFG_W-1:0] sc_cfg,
    input logic                       sc_break
);

  localparam int LANES = 4;
  localparam int SETS = `MGW_SETS;
  localparam int SET_W = `MGW_SET_W;
  localparam int STAMP_W = `MGW_STAMP_W;
  localparam int AGE_W = 9;
  localparam int WAIT_W = 6;
  localparam int WRITE_LAT = `MGW_FB_RD_LAT + `MGW_LANE_LAT + `MGW_FB_WR_LAT;
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(`MGW_WAIT_MAX);
  localparam logic [STAMP_W-1:0] START_6 = STAMP_W'(`MGW_START_6);
  localparam int REQ_LEAD = `MGW_FB_REQ_LEAD;
  localparam logic [STAMP_W-1:0] LAUNCH_4 = STAMP_W'(`MGW_LAUNCH);
  localparam logic [STAMP_W-1:0] LAUNCH_6 = STAMP_W'(`MGW_LAUNCH_6);

  logic started = 1'b0;

  logic [STAMP_W-1:0] time_now;
  logic [SETS-1:0] st_busy;
  logic dec_start;
  logic [SET_W-1:0] dec_start_set;
  logic dec_drop;
  logic [SET_W-1:0] dec_drop_set;
  logic rd_req_valid;
  logic [`MGW_TAG_W-1:0] rd_req_tag;
  logic rd_valid;
  logic [`MGW_TAG_W-1:0] rd_tag;
  logic done_valid;
  logic [SET_W-1:0] done_set;
  logic [STAMP_W-1:0] done_stamp;
  logic done_due;
  logic done_mode;
  logic status_valid;
  logic [1:0][AGE_W-1:0] hold;

  // Fill side of the allocator, unused here
  logic [SET_W-1:0] fill_set;
  logic fill_free;

  mgw_sched #(
      .HARD (0),
      .LANES(LANES)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_now         (time_now),
      .fill_done        (fill_done),
      .fill_rec_set     (fill_rec_set),
      .fill_rec_seq     (fill_rec_seq),
      .fill_rec_stamp   (fill_rec_stamp),
      .fill_rec_cfg     (fill_rec_cfg),
      .sc_done          (1'b0),
      .fill_rec_block   ('0),
      .chain_break      (1'b0),
      .flush_end        (),
      .st_busy          (st_busy),
      .dec_start        (dec_start),
      .dec_start_set    (dec_start_set),
      .dec_drop         (dec_drop),
      .dec_drop_set     (dec_drop_set),
      .eg_drain         (eg_drain),
      .eg_drain_set     (eg_drain_set),
      .rd_req_valid     (rd_req_valid),
      .rd_req_tag       (rd_req_tag),
      .res_early_valid  (res_early_valid),
      .res_early_ok     (res_early_ok),
      .res_early_changed(res_early_changed),
      .res_valid        (res_valid),
      .res_tag          (res_tag),
      .res_ok           (res_ok),
      .res_vetoed       (res_vetoed),
      .res_ones         (res_ones),
      .res_zeros        (res_zeros),
      .res_ones_lo      ('0),
      .res_zeros_lo     ('0),
      .done_valid       (done_valid),
      .done_set         (done_set),
      .done_stamp       (done_stamp),
      .done_due         (done_due),
      .done_mode        (done_mode),
      .status_valid     (status_valid)
  );

  // Take each request to the cycle of its RAM read
  logic [REQ_LEAD:1] req_valid_pipe;
  logic [SET_W-1:0] req_set_pipe[1:REQ_LEAD];
  logic req_chan_pipe[1:REQ_LEAD];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_pipe <= '0;
    end else begin
      req_valid_pipe <= {req_valid_pipe[REQ_LEAD-1:1], rd_req_valid};
    end
    req_set_pipe[1]  <= rd_req_tag[`MGW_TAG_SET];
    req_chan_pipe[1] <= rd_req_tag[`MGW_TAG_CHAN];
    for (int stage = 2; stage <= REQ_LEAD; stage++) begin
      req_set_pipe[stage]  <= req_set_pipe[stage-1];
      req_chan_pipe[stage] <= req_chan_pipe[stage-1];
    end
  end

  always_comb begin
    rd_valid = req_valid_pipe[REQ_LEAD];
    rd_tag = '0;
    rd_tag[`MGW_TAG_SET] = req_set_pipe[REQ_LEAD];
    rd_tag[`MGW_TAG_CHAN] = req_chan_pipe[REQ_LEAD];
  end

  mgw_alloc u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_start   (1'b0),
      .fill_abort   (1'b0),
      .fill_set     (fill_set),
      .fill_free    (fill_free),
      .dec_start    (dec_start),
      .dec_start_set(dec_start_set),
      .dec_drop     (dec_drop),
      .dec_drop_set (dec_drop_set),
      .eg_launch    (eg_launch),
      .eg_launch_set(eg_launch_set),
      .eg_drain     (eg_drain),
      .eg_drain_set (eg_drain_set),
      .st_busy      (st_busy)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  // Follow the pending frame and each channel
  logic fill_mode;
  logic [STAMP_W-1:0] fill_age;
  logic [STAMP_W-1:0] stamp_last_reg;
  logic [STAMP_W-1:0] done_launch;
  logic chan_now;
  logic slot_start;
  logic pend;
  logic pend_next;
  logic [SET_W-1:0] pend_set;
  logic pend_mode;
  logic [STAMP_W-1:0] pend_age;
  logic pend_ready;
  logic [WAIT_W-1:0] wait_count;
  logic [1:0] live;
  logic [1:0][AGE_W-1:0] age;
  logic [1:0][SET_W-1:0] chan_set;
  logic [1:0] chan_mode;
  logic [1:0] ending;

  mgw_sched_track #(
      .AGE_W (AGE_W),
      .WAIT_W(WAIT_W)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_now      (time_now),
      .fill_done     (fill_done),
      .fill_rec_set  (fill_rec_set),
      .fill_rec_stamp(fill_rec_stamp),
      .fill_rec_mode (fill_mode),
      .dec_start     (dec_start),
      .dec_start_set (dec_start_set),
      .dec_drop      (dec_drop),
      .chan_now      (chan_now),
      .slot_start    (slot_start),
      .pend          (pend),
      .pend_next     (pend_next),
      .pend_set      (pend_set),
      .pend_mode     (pend_mode),
      .pend_age      (pend_age),
      .pend_ready    (pend_ready),
      .wait_count    (wait_count),
      .live          (live),
      .age           (age),
      .chan_set      (chan_set),
      .chan_mode     (chan_mode),
      .ending        (ending)
  );

  // Take each finished record to its decode end, two cycles after it
  logic [1:0] record_valid_reg;
  logic [SET_W-1:0] record_set_reg[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= '0;
    end else begin
      record_valid_reg <= {record_valid_reg[0], done_valid};
    end
    record_set_reg[0] <= done_set;
    record_set_reg[1] <= record_set_reg[0];
  end

  // Follow the sets held and the sets egress reads
  logic [SETS-1:0] held_reg;
  logic [SETS-1:0] decoded_reg;
  logic [SETS-1:0] reading_reg;
  logic [WRITE_LAT-1:0] write_pipe_reg;
  logic [SET_W-1:0] write_set_reg[WRITE_LAT];

  logic [SETS-1:0] reading_now;
  logic write_valid;
  logic [SET_W-1:0] write_set;
  logic read_chan;

  always_comb begin
    reading_now = reading_reg;
    if (eg_launch) reading_now[eg_launch_set] = 1'b1;
    write_valid = write_pipe_reg[WRITE_LAT-1];
    write_set = write_set_reg[WRITE_LAT-1];
    read_chan = rd_tag[`MGW_TAG_CHAN];
    fill_mode = fill_rec_cfg[`MGW_CFG_MODE];
    fill_age = time_now - fill_rec_stamp;
    done_launch = done_mode ? LAUNCH_6 : LAUNCH_4;
  end

  // Keep the stamp of the previous cycle
  always_ff @(posedge clk) stamp_last_reg <= fill_rec_stamp;

  // Keep the inputs to what ingress, the register file and egress can do
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      // The next frame may fill once the scheduler has decided the pending one
      assume (!fill_done || !pend || dec_start || dec_drop ||
              ((u_sched.launch_reg || u_sched.drop_reg) && !pend_next));
      assume (!fill_done || !pend_next);
      assume (!fill_done || !held_reg[fill_rec_set]);
      assume (!fill_done || !fill_rec_cfg[`MGW_CFG_STAIR]);
      assume (!fill_done || (fill_rec_cfg[`MGW_CFG_ITERS] >= 3'd1 &&
                             fill_rec_cfg[`MGW_CFG_ITERS] <= (fill_mode ? 3'd6 : 3'd4)));
      assume (!fill_done || fill_rec_cfg[`MGW_CFG_WINDOW] <= (fill_mode ? 3'd6 : 3'd4));
      assume (!fill_done || !fill_mode || fill_age <= START_6 - STAMP_W'(1));
      assume (!fill_done || fill_rec_stamp == stamp_last_reg);
      assume (!fill_done || !live[0] || chan_mode[0] == fill_mode);
      assume (!fill_done || !live[1] || chan_mode[1] == fill_mode);
      assume (!fill_done || !pend || pend_mode == fill_mode);
      assume (!eg_launch || (decoded_reg[eg_launch_set] && reading_reg == '0));
      assume (!eg_drain || reading_reg[eg_drain_set]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= '0;
      decoded_reg <= '0;
      reading_reg <= '0;
      write_pipe_reg <= '0;
    end else begin

      // Hold sets from fill to drop or launch
      if (fill_done) held_reg[fill_rec_set] <= 1'b1;
      if (dec_drop) held_reg[dec_drop_set] <= 1'b0;
      if (eg_launch) held_reg[eg_launch_set] <= 1'b0;
      if (record_valid_reg[1]) decoded_reg[record_set_reg[1]] <= 1'b1;
      if (eg_launch) decoded_reg[eg_launch_set] <= 1'b0;
      if (eg_launch) reading_reg[eg_launch_set] <= 1'b1;
      if (eg_drain) reading_reg[eg_drain_set] <= 1'b0;

      // Delay each read to its write-back
      write_pipe_reg <= {write_pipe_reg[WRITE_LAT-2:0], rd_valid};
    end
    write_set_reg[0] <= rd_tag[`MGW_TAG_SET];
    for (int stage = 1; stage < WRITE_LAT; stage++) begin
      write_set_reg[stage] <= write_set_reg[stage-1];
    end
  end

  // Start or drop the pending frame in time, one frame a channel, and no write under egress
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_start_or_drop : assert (!(dec_start && dec_drop));
      a_start_pending : assert (!dec_start || (pend && dec_start_set == pend_set && slot_start));
      a_drop_pending : assert (!dec_drop || (pend && dec_drop_set == pend_set));
      a_wait_limit : assert (!(pend && wait_count >= WAIT_MAX) || dec_start || dec_drop);
      a_channel_free : assert (!dec_start || !live[chan_now] || ending[chan_now]);
      a_channel_done :
      assert (!done_valid || (live[!chan_now] &&
          age[!chan_now] == hold[!chan_now] - AGE_W'(2) && done_set == chan_set[!chan_now]));
      a_channel_ends : assert (!(|ending) || (status_valid && ending == (2'b01 << chan_now)));
      a_channel_reads :
      assert (!rd_valid ||
          (live[read_chan] && rd_tag[`MGW_TAG_SET] == chan_set[read_chan]) ||
          (dec_start && chan_now == read_chan && rd_tag[`MGW_TAG_SET] == dec_start_set));
      a_no_write_under_egress : assert (!write_valid || !reading_now[write_set]);
      a_start_ready : assert (!(dec_start || dec_drop) || (pend_ready && slot_start));
      a_start_window_6 :
      assert (!(pend && pend_mode && (dec_start || dec_drop)) ||
          (pend_age > START_6 && pend_age <= START_6 + STAMP_W'(`MGW_WAIT_MAX)));
      a_done_mode : assert (!done_valid || done_mode == chan_mode[!chan_now]);
      a_done_flag :
      assert (!done_valid || done_due == (STAMP_W'(time_now + 2'd2 - done_stamp) >= done_launch));
      a_done_order : assert (!(done_valid && live[chan_now]) || age[chan_now] < age[!chan_now]);
    end
  end

  // Name the scheduler registers that the lemmas below tie to the model
  logic [1:0] rtl_live;
  logic [1:0] rtl_go;
  logic [1:0] rtl_late;
  logic [1:0][3:0] rtl_half;
  logic [1:0][SET_W-1:0] rtl_set;
  logic [1:0][STAMP_W-1:0] rtl_stamp;
  logic [1:0] rtl_mode;

  assign rtl_live = {u_sched.g_chan[1].u_chan.live_reg, u_sched.g_chan[0].u_chan.live_reg};
  assign rtl_go = {u_sched.g_chan[1].u_chan.go_reg, u_sched.g_chan[0].u_chan.go_reg};
  assign rtl_late = {u_sched.g_chan[1].u_chan.late_reg, u_sched.g_chan[0].u_chan.late_reg};
  assign rtl_half = {u_sched.g_chan[1].u_chan.half_reg, u_sched.g_chan[0].u_chan.half_reg};
  assign rtl_set = {u_sched.g_chan[1].u_chan.set_reg, u_sched.g_chan[0].u_chan.set_reg};
  assign rtl_stamp = {u_sched.g_chan[1].u_chan.stamp_reg, u_sched.g_chan[0].u_chan.stamp_reg};
  assign rtl_mode = {
    u_sched.g_chan[1].u_chan.cfg_reg[`MGW_CFG_MODE], u_sched.g_chan[0].u_chan.cfg_reg[`MGW_CFG_MODE]
  };

  // Work out the slot phase, the channel holds and the launch targets
  // The scheduler decides at phase 14, two cycles before the slot start it serves, so a frame
  // counts a slot start once its decision cycle has passed.
  logic [3:0] phase;
  logic [3:0] since_edge;
  logic [1:0][STAMP_W-1:0] launch_ahead;
  logic [STAMP_W-1:0] phase_late;
  logic [STAMP_W-1:0] rtl_pend_age;
  logic [STAMP_W-1:0] time_request;
  logic [STAMP_W-1:0] time_after;
  logic request_chan;
  logic start_chan;
  logic [1:0][AGE_W-1:0] age_next;

  always_comb begin
    phase = time_now[3:0];
    since_edge = phase + 4'd1;
    time_after = time_now + 1'b1;
    time_request = time_now + STAMP_W'(REQ_LEAD);
    request_chan = time_request[4];
    start_chan = time_after[4];
    phase_late = START_6 - STAMP_W'(1) + STAMP_W'(since_edge);
    rtl_pend_age = time_now - u_sched.pend_stamp_reg;
    for (int chan = 0; chan < 2; chan++) begin
      hold[chan] = chan_mode[chan] ? AGE_W'(`MGW_DECODE_CYCLES_6) : AGE_W'(`MGW_DECODE_CYCLES);
      launch_ahead[chan] = rtl_mode[chan] ? LAUNCH_6 : LAUNCH_4;
      age_next[chan] = age[chan] + 1'b1;
    end
  end

  // Note whether the previous cycle ran out of reset
  logic run_reg = 1'b0;
  always_ff @(posedge clk) run_reg <= rst_n;

  // Follow the channel of each read to its write-back
  logic [WRITE_LAT-1:0] write_chan_reg;
  always_ff @(posedge clk) write_chan_reg <= {write_chan_reg[WRITE_LAT-2:0], read_chan};

  // Name the channel frames the scheduler holds in this cycle
  // A started frame is live in the scheduler from the cycle after its decision, two cycles
  // before the model starts it, and leaves a cycle before the model's decode end.
  logic [1:0] model_live;
  logic [1:0] model_go;

  always_comb begin
    for (int chan = 0; chan < 2; chan++) begin
      model_live[chan] = (live[chan] && age_next[chan] < hold[chan]) ||
          (dec_start && chan_now == chan) || (u_sched.launch_reg && start_chan == chan);
      model_go[chan] = rtl_live[chan] && rtl_go[chan];
    end
  end

  // Tie the scheduler registers to the model
  // These lemmas make the properties above inductive. A rewrite of the scheduler must update them.
  always_ff @(posedge clk) begin
    if (started && rst_n) begin

      // Leave the staircase steps of this instance at rest
      assert (!u_sched.u_stair.run_reg && !u_sched.u_stair.start_reg &&
              !u_sched.u_stair.flush_pend_reg);

      // Count time in slots from reset
      assert (run_reg || (time_now == '0 && !u_sched.old_reg));
      assert (u_sched.slot_edge_reg == (phase == 4'he));
      assert (u_sched.record_edge_reg == (phase == 4'hd));
      assert (u_sched.next_chan_reg == request_chan);
      assert (u_sched.next_stripe_reg == time_request[3:0]);

      // Carry the decision to the slot start
      assert (!u_sched.launch_reg || (phase == 4'hf && pend && !u_sched.pend_valid_reg &&
                                      u_sched.decide_set_reg == pend_set &&
                                      !reading_reg[pend_set]));
      assert (!u_sched.drop_reg || (phase == 4'hf && pend && !u_sched.pend_valid_reg &&
                                    u_sched.decide_set_reg == pend_set));
      assert (!(u_sched.launch_reg && u_sched.drop_reg));
      assert (!(u_sched.launch_reg || u_sched.drop_reg) ||
              (wait_count < WAIT_MAX && (!pend_mode || (pend_age >= START_6 &&
                                                         pend_age < START_6 + STAMP_W'(`MGW_WAIT_MAX)))));
      assert (!u_sched.launch_reg || !live[start_chan] || age_next[start_chan] == hold[start_chan]);

      // Hold the pending record
      assert (u_sched.pend_hold_reg == u_sched.pend_valid_reg);
      assert (!u_sched.pend_second_reg || u_sched.pend_valid_reg);
      assert (pend == (u_sched.pend_valid_reg || u_sched.launch_reg || u_sched.drop_reg ||
                       dec_start || dec_drop));
      assert (!(dec_start || dec_drop) || !u_sched.pend_valid_reg || pend_next);
      assert (!pend_next || (pend && (dec_start || dec_drop) && u_sched.pend_valid_reg &&
                             !u_sched.pend_second_reg && u_track.next_set_reg != pend_set &&
                             u_sched.pend_hold_reg && u_track.next_mode_reg == pend_mode &&
                             held_reg[u_track.next_set_reg] && !decoded_reg[u_track.next_set_reg] &&
                             u_sched.pend_set_reg == u_track.next_set_reg &&
                             u_sched.pend_stamp_reg == u_track.next_stamp_reg &&
                             u_sched.pend_cfg_reg[`MGW_CFG_MODE] == u_track.next_mode_reg &&
                             (!live[0] || chan_set[0] != u_track.next_set_reg) &&
                             (!live[1] || chan_set[1] != u_track.next_set_reg) &&
                             (!u_track.next_mode_reg ||
                              STAMP_W'(time_now - u_track.next_stamp_reg) <= START_6)));
      assert (!(pend && !dec_start && !dec_drop) ||
              (u_sched.pend_set_reg == pend_set && u_sched.pend_stamp_reg == u_track.pend_stamp_reg &&
               u_sched.pend_cfg_reg[`MGW_CFG_MODE] == pend_mode));
      assert (!run_reg || u_sched.old_reg == (rtl_pend_age >= START_6 - STAMP_W'(1)));
      assert (!run_reg || u_sched.pend_hold_reg || u_sched.launch_reg || u_sched.drop_reg ||
              dec_start || dec_drop || u_sched.pend_stamp_reg == stamp_last_reg);

      // Count the candidate slots of a four-iteration frame from its last write
      assert (!(u_sched.pend_valid_reg && !pend_mode && !pend_next) ||
              ({2'b00, u_track.wait_reg} < {4'd1, since_edge} &&
               u_sched.pend_second_reg == ({2'b00, u_track.wait_reg} >= {4'd0, since_edge})));
      assert (!u_track.fresh_reg || (pend && u_track.wait_reg == '0));

      // Count the candidate slots of a six-iteration frame from t0 + START_6
      assert (!(u_sched.pend_valid_reg && pend_mode && !pend_next) ||
              (pend_age <= phase_late + STAMP_W'(16) &&
               u_sched.pend_second_reg == (pend_age > phase_late)));
      assert (!(pend && pend_mode && pend_age > START_6) ||
              STAMP_W'(u_track.wait_reg) + START_6 >= pend_age);
      assert (!(pend && pend_mode) || pend_age <= STAMP_W'(u_track.wait_reg) + START_6);

      // Keep the channel records in step with the model
      for (int chan = 0; chan < 2; chan++) begin
        assert (rtl_live[chan] == model_live[chan]);
        assert (!rtl_go[chan] || rtl_live[chan]);
        assert (rtl_late[chan] == (u_sched.launch_reg && start_chan == chan));
        assert (!(u_sched.launch_reg && start_chan == chan) ||
                (rtl_half[chan] == '0 && rtl_set[chan] == pend_set));
        assert (!(dec_start && chan_now == chan) ||
                (rtl_half[chan] == '0 && rtl_set[chan] == dec_start_set &&
                 rtl_mode[chan] == pend_mode));
        assert (!(live[chan] && age_next[chan] < hold[chan]) ||
                (rtl_half[chan] == age_next[chan][8:5] && rtl_set[chan] == chan_set[chan] &&
                 rtl_mode[chan] == chan_mode[chan]));
        assert (!live[chan] ||
                (age[chan][3:0] == phase && age[chan][4] == (time_now[4] ^ 1'(chan)) &&
                 age[chan] != '0 && age[chan] <= hold[chan]));
        assert (!run_reg || phase == 4'd0 || u_sched.due_ahead_reg[chan] ==
                (STAMP_W'(time_now + 2'd3 - rtl_stamp[chan]) >= launch_ahead[chan]));
        assert (!(pend && live[chan]) || (pend_mode == chan_mode[chan] && pend_set != chan_set[chan]));
        assert (!live[chan] || (held_reg[chan_set[chan]] && !decoded_reg[chan_set[chan]] &&
                                !reading_reg[chan_set[chan]] && st_busy[chan_set[chan]]));
      end
      assert (!(live[0] && live[1]) || (chan_mode[0] == chan_mode[1] && chan_set[0] != chan_set[1]));

      // Push the record two cycles ahead of the decode end, and the status in it
      assert (u_sched.done_valid_reg == (phase == 4'he && live[request_chan] &&
                                         age[request_chan] == hold[request_chan] - AGE_W'(2)));
      assert (u_sched.status_pipe_reg[0] == u_sched.done_valid_reg);
      assert (u_sched.status_pipe_reg[1] == (phase == 4'hf && live[start_chan] &&
                                             age_next[start_chan] == hold[start_chan]));
      assert (status_valid == |ending);
      assert (record_valid_reg[0] == u_sched.status_pipe_reg[1]);
      assert (record_valid_reg[1] == status_valid);
      assert (!record_valid_reg[0] || record_set_reg[0] == chan_set[start_chan]);
      assert (!record_valid_reg[1] || record_set_reg[1] == chan_set[chan_now]);
      assert (!u_sched.done_valid_reg ||
              (done_set == rtl_set[request_chan] && done_mode == rtl_mode[request_chan] &&
               done_stamp == rtl_stamp[request_chan]));

      // Request only for the channel of the slot two cycles later
      assert (phase == 4'he || rd_req_valid == model_go[request_chan]);
      assert (req_valid_pipe[1] == model_go[start_chan]);
      assert (!req_valid_pipe[1] || (req_chan_pipe[1] == start_chan &&
                                     req_set_pipe[1] == rtl_set[start_chan]));
      assert (rd_valid == model_go[time_now[4]]);
      assert (!rd_valid || (read_chan == time_now[4] && rd_tag[`MGW_TAG_SET] == rtl_set[read_chan]));

      // Write back only into a set its channel still holds
      for (int stage = 0; stage < WRITE_LAT; stage++) begin
        assert (!write_pipe_reg[stage] ||
                (live[write_chan_reg[stage]] &&
                 chan_set[write_chan_reg[stage]] == write_set_reg[stage] &&
                 age[write_chan_reg[stage]] + AGE_W'(WRITE_LAT) <=
                 hold[write_chan_reg[stage]] + AGE_W'(stage)));
      end

      // Keep pending, decoded and egress sets apart
      assert (!pend || (held_reg[pend_set] && !decoded_reg[pend_set]));
      assert (!dec_start || !reading_reg[dec_start_set]);
      for (int set = 0; set < SETS; set++) begin
        assert (!decoded_reg[set] || (held_reg[set] && st_busy[set]));
        assert (!reading_reg[set] || (st_busy[set] && !decoded_reg[set]));
      end
    end
  end

  // Staircase steps, proved on the sequencer alone with inputs of their own
  mgw_sched_stair_fv u_stair_fv (
      .clk        (clk),
      .rst_n      (rst_n),
      .sc_done    (sc_done),
      .sc_block   (sc_block),
      .sc_cfg     (sc_cfg),
      .chain_break(sc_break)
  );

endmodule

module mgw_sched_stair_fv (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sc_done,
    input logic [`MGW_SC_BLOCK_W-1:0] sc_block,
    input logic [     `MGW_CFG_W-1:0] sc_cfg,
    input logic                       chain_break
);

  localparam int TAG_W = `MGW_TAG_W;
  localparam int BLOCK_W = `MGW_SC_BLOCK_W;

  // Requests land their write-back 18 cycles later, and the first copy read follows the copy
  // command by 3 cycles, so a write requested 16 cycles before the command lands in time.
  localparam int WRITE_AFTER = `MGW_FB_REQ_LEAD + `MGW_FB_RD_LAT + `MGW_LANE_LAT + `MGW_FB_WR_LAT;
  localparam logic [5:0] COPY_CLEAR = 6'(WRITE_AFTER - 3 + 1);
  localparam logic [5:0] STEP_MIN = 6'(`MGW_SC_STEP);

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  logic read_valid;
  logic [TAG_W-1:0] read_tag;
  logic flush_end;
  logic copy_valid;
  logic [BLOCK_W-1:0] copy_block;

  mgw_sched_stair u_stair (
      .clk              (clk),
      .rst_n            (rst_n),
      .sc_done          (sc_done),
      .fill_rec_block   (sc_block),
      .fill_rec_seq     ('0),
      .fill_rec_stamp   ('0),
      .fill_rec_cfg     (sc_cfg),
      .chain_break      (chain_break),
      .flush_end        (flush_end),
      .read_valid       (read_valid),
      .read_tag         (read_tag),
      .count_valid      (1'b0),
      .count_first      (1'b0),
      .count_tag        ('0),
      .count_fails      ('0),
      .count_vetoes     ('0),
      .count_ones       ('0),
      .count_zeros      ('0),
      .count_ones_lo    ('0),
      .count_zeros_lo   ('0),
      .copy_valid       (copy_valid),
      .copy_block       (copy_block),
      .copy_seq         (),
      .copy_stamp       (),
      .copy_decodes     (),
      .copy_chain_start (),
      .copy_chain_end   (),
      .copy_status_valid(),
      .copy_fails       (),
      .copy_forced      (),
      .half_valid       (),
      .half_iter        (),
      .half_fails       (),
      .half_vetoes      (),
      .corr_valid       (),
      .corr_ones        (),
      .corr_zeros       ()
  );

  // Slot offsets of the pair order k-4, k-2, k, k-5
  function automatic logic [BLOCK_W-1:0] back(logic [1:0] slot);
    case (slot)
      2'd0: return 4'd4;
      2'd1: return 4'd2;
      2'd2: return 4'd0;
      default: return 4'd5;
    endcase
  endfunction

  function automatic logic [1:0] decode_less_one(logic [1:0] slot);
    case (slot)
      2'd0: return 2'd2;
      2'd1: return 2'd1;
      2'd2: return 2'd0;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic apart(logic [BLOCK_W-1:0] a, logic [BLOCK_W-1:0] b);
    return a != b && a != b + 4'd1 && b != a + 4'd1;
  endfunction

  // Follow ingress: chain, last block and the gap since the last block
  logic h_live;
  logic h_first;
  logic [BLOCK_W-1:0] h_last;
  logic [5:0] h_since;
  logic h_flush;
  logic [5:0] h_after;

  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      assume (!sc_done || !h_flush);
      assume (!sc_done || h_live || h_after >= STEP_MIN);
      assume (!sc_done || !h_live || (sc_block == h_last + 4'd1 && h_since >= STEP_MIN - 6'd1));
      assume (!sc_done || (sc_cfg[`MGW_CFG_ITERS] >= 3'd1 && sc_cfg[`MGW_CFG_ITERS] <= 3'd4));
      assume (!chain_break || (h_live && !sc_done));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_live  <= 1'b0;
      h_first <= 1'b0;
      h_last  <= '0;
      h_since <= 6'd63;
      h_flush <= 1'b0;
      h_after <= 6'd63;
    end else begin
      if (h_since != 6'd63) h_since <= h_since + 1'b1;
      if (h_after != 6'd63) h_after <= h_after + 1'b1;
      if (sc_done) begin
        h_live  <= 1'b1;
        h_first <= !h_live;
        h_last  <= sc_block;
        h_since <= '0;
      end
      if (chain_break) begin
        h_live  <= 1'b0;
        h_flush <= 1'b1;
      end
      if (flush_end) begin
        h_flush <= 1'b0;
        h_after <= '0;
      end
    end
  end

  // Follow the steps: the gap since the last two starts, the previous step and the slot before
  // the current one
  logic go;
  logic load_slot;
  logic run;
  logic [4:0] phase;
  logic [1:0] slot;
  logic [BLOCK_W-1:0] step;
  logic [5:0] since_go;
  logic [5:0] since_prev;
  logic [BLOCK_W-1:0] prev_step;
  logic before_run;
  logic [BLOCK_W-1:0] before_pair;

  assign go = u_stair.go;
  assign load_slot = u_stair.load_slot;
  assign run = u_stair.run_reg;
  assign phase = u_stair.phase_reg;
  assign slot = phase[4:3];
  assign step = u_stair.step_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_go   <= 6'd63;
      since_prev <= 6'd63;
      prev_step  <= '0;
      before_run <= 1'b0;
    end else begin
      if (since_go != 6'd63) since_go <= since_go + 1'b1;
      if (since_prev != 6'd63) since_prev <= since_prev + 1'b1;
      if (go) begin
        since_go   <= '0;
        since_prev <= (since_go == 6'd63) ? 6'd63 : since_go + 1'b1;
        prev_step  <= step;
      end
      if (load_slot) begin
        before_run  <= u_stair.slot_run_reg;
        before_pair <= u_stair.slot_pair_reg;
      end
    end
  end

  // Note the requests that write each block
  logic [BLOCK_W-1:0] read_pair;
  logic write_lo;
  logic write_hi;
  logic [3:0] read_half;
  logic [3:0] read_stripe;
  assign read_pair = read_tag[`MGW_TAG_PAIR];
  assign read_half = read_tag[`MGW_TAG_HALF];
  assign read_stripe = read_tag[`MGW_TAG_STRIPE];
  assign write_lo = read_valid && read_tag[`MGW_TAG_WE_LO];
  assign write_hi = read_valid && read_tag[`MGW_TAG_WE_HI];

  // Name the copy waits
  logic last_turn;
  logic last_valid;
  logic other_valid;
  logic [BLOCK_W-1:0] last_block;
  logic [BLOCK_W-1:0] other_block;
  logic [5:0] last_count;
  logic [5:0] other_count;

  always_comb begin
    last_turn   = !u_stair.copy_turn_reg;
    last_valid  = u_stair.wait_valid_reg[last_turn];
    other_valid = u_stair.wait_valid_reg[!last_turn];
    last_block  = u_stair.wait_block_reg[last_turn];
    other_block = u_stair.wait_block_reg[!last_turn];
    last_count  = u_stair.wait_count_reg[last_turn];
    other_count = u_stair.wait_count_reg[!last_turn];
  end

  function automatic logic hits(logic [BLOCK_W-1:0] block);
    return (write_lo && block == read_pair - 4'd1) || (write_hi && block == read_pair);
  endfunction

  always_ff @(posedge clk) begin
    if (started && rst_n) begin

      // Pair order: slot i of step k reads pair k - back[i] with decode number d[i]
      a_pair_order :
      assert (!read_valid || (read_pair == step - back(
          slot
      ) && read_half[1:0] == decode_less_one(
          slot
      ) && read_stripe == {1'b0, phase[2:0]} && read_tag[`MGW_TAG_STAIR]));

      // Three-slot rule: a slot that runs shares no block with either of the two slots before it
      a_three_slot :
      assert (!(load_slot && (u_stair.plan_run || u_stair.plan_force)) ||
              ((!u_stair.slot_run_reg || apart(
          u_stair.plan_pair, u_stair.slot_pair_reg
      )) && (!before_run || apart(
          u_stair.plan_pair, before_pair
      ))));

      // A slot of a chain or its flush plans on the records of its pair's blocks
      a_plan_record :
      assert (!(load_slot && (h_live || h_flush)) ||
              u_stair.pair_index == 3'(u_stair.plan_pair) + u_stair.offset_reg);

      // A copy is commanded only when no write to its block can still be on its way
      a_copy_final :
      assert (!((last_valid && last_count < COPY_CLEAR && hits(
          last_block
      )) || (other_valid && other_count < COPY_CLEAR && hits(
          other_block
      ))));
    end
  end

  // Lemmas that make the properties inductive
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Steps
      assert (!run || since_go == 6'(phase));
      assert (run || since_go >= STEP_MIN);
      assert (since_prev == 6'd63 || since_prev >= since_go + STEP_MIN);
      assert (u_stair.start_reg == (h_since == 6'd0));
      assert (!u_stair.start_reg || (u_stair.start_block_reg == h_last &&
                                      u_stair.start_first_reg == h_first));
      assert (!u_stair.start_reg || u_stair.start_first_reg || h_last == step + 4'd1);
      assert (!u_stair.start_reg || !run || phase == 5'd31);
      assert (!(u_stair.start_reg && u_stair.start_first_reg) ||
              (!run && !u_stair.slot_run_reg && !before_run));
      assert (!h_live || u_stair.start_reg || step == h_last);
      assert (!h_live || u_stair.start_reg ||
              h_since == ((since_go >= 6'd62) ? 6'd63 : since_go + 6'd1));

      // Chain, flush and neither
      assert (!(h_live && h_flush));
      assert (!u_stair.start_reg || h_live);
      assert (!(!h_live && !h_flush) ||
              (u_stair.chain_new_reg && !u_stair.chain_live_reg && !u_stair.flush_pend_reg &&
               !u_stair.slot_run_reg && (!before_run || (run && slot == 2'd0)) &&
               (!run || (u_stair.flush_reg == 3'd6 && phase >= 5'd2 &&
                         h_after + 6'd2 == 6'(phase)))));
      assert (!h_live || (!u_stair.chain_new_reg && u_stair.chain_live_reg &&
                          !u_stair.flush_pend_reg &&
                          (u_stair.start_reg || u_stair.flush_reg == 3'd0)));
      assert (!(h_live && !u_stair.start_reg) || ((u_stair.position_reg == 3'd0) == h_first));
      assert (!h_flush || (!u_stair.chain_new_reg && !u_stair.chain_live_reg &&
                           u_stair.flush_pend_reg == (u_stair.flush_reg != 3'd6) &&
                           (u_stair.flush_reg != 3'd6 || (run && phase <= 5'd1)) &&
                           step == h_last + 4'(u_stair.flush_reg) &&
                           (h_since == 6'd63 || h_since >= since_go + 6'd1)));
      assert (u_stair.flush_reg <= 3'd6);
      assert (flush_end == (run && phase == 5'd1 && u_stair.flush_reg == 3'd6));
      assert (!flush_end || h_flush);

      // Slots
      assert (!run || (u_stair.slot_pair_reg == step - back(
          slot
      ) && u_stair.slot_decode_reg == decode_less_one(
          slot
      )));
      assert (!run || slot == 2'd0 || before_pair == step - back(slot - 2'd1));
      assert (!(run && slot == 2'd0 && before_run) || (prev_step + 4'd1 == step &&
                                                       before_pair == prev_step - 4'd5));
      assert (!(!run && before_run) || before_pair == step);
      assert (!(!run && u_stair.slot_run_reg) || u_stair.slot_pair_reg == step - 4'd5);
      assert (!(run && u_stair.position_reg == 3'd0) || !u_stair.slot_run_reg);
      assert (!(run && u_stair.flush_reg == 3'd6) || !u_stair.slot_run_reg);

      // Records
      assert (!(h_live || h_flush) || u_stair.last_index_reg == 3'(h_last) + u_stair.offset_reg);
      assert (!(h_live || h_flush) || u_stair.start_reg ||
              u_stair.step_index_reg == 3'(step) + u_stair.offset_reg);
      assert (!u_stair.start_reg || (u_stair.go_index_reg == u_stair.last_index_reg &&
                                      u_stair.go_index_reg ==
                                      3'(u_stair.start_block_reg) + u_stair.offset_reg));
      assert (!(h_live || h_flush) || u_stair.start_reg ||
              u_stair.go_index_reg == u_stair.step_index_reg + 3'd1);
      assert (u_stair.go_pair_index_reg == u_stair.go_index_reg - 3'd4);
      assert (!(u_stair.start_reg && !u_stair.start_first_reg) ||
              u_stair.step_index_reg == 3'(step) + u_stair.offset_reg);

      // Copy waits
      assert (!last_valid || (last_block == step - 4'd6 && last_count == 6'd47 - since_go &&
                              since_go <= 6'd46 && u_stair.position_reg >= 3'd6));
      assert (!other_valid || (other_block == prev_step - 4'd6 &&
                               other_count == 6'd47 - since_prev && since_prev <= 6'd46));
      assert (!other_valid || prev_step + 4'd1 == step || u_stair.position_reg == 3'd0);
    end
  end

endmodule
