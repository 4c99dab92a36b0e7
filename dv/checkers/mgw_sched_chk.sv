// Slot scheduler checker

`include "mgw_defs.vh"

module mgw_sched_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`MGW_STAMP_W-1:0] time_now,
    input logic                    fill_done,
    input logic [  `MGW_SET_W-1:0] fill_rec_set,
    input logic [`MGW_STAMP_W-1:0] fill_rec_stamp,
    input logic [  `MGW_CFG_W-1:0] fill_rec_cfg,
    input logic [   `MGW_SETS-1:0] st_busy,
    input logic                    dec_start,
    input logic [  `MGW_SET_W-1:0] dec_start_set,
    input logic                    dec_drop,
    input logic [  `MGW_SET_W-1:0] dec_drop_set,
    input logic                    eg_drain,
    input logic [  `MGW_SET_W-1:0] eg_drain_set,
    input logic                    rd_req_valid,
    input logic [  `MGW_TAG_W-1:0] rd_req_tag,
    input logic                    res_early_valid,
    input logic                    flag_valid,
    input logic                    flag_chan,
    input logic                    flag_first,
    input logic                    flag_last,
    input logic                    res_valid,
    input logic [  `MGW_TAG_W-1:0] res_tag,
    input logic                    done_valid,
    input logic [  `MGW_SET_W-1:0] done_set,
    input logic [`MGW_STAMP_W-1:0] done_stamp,
    input logic                    done_due,
    input logic                    done_mode,
    input logic                    status_valid,
    input logic [             3:0] status_halves,
    input logic                    status_early
);

  localparam int STAMP_W = `MGW_STAMP_W;
  localparam int SET_W = `MGW_SET_W;
  localparam int CFG_W = `MGW_CFG_W;
  localparam int HALF_W = `MGW_HALF_W;
  localparam logic [STAMP_W-1:0] START_6 = STAMP_W'(`MGW_START_6);
  localparam int RETURN_LAT = `MGW_FB_RD_LAT + `MGW_LANE_LAT;
  localparam int WRITE_LAT = RETURN_LAT + `MGW_FB_WR_LAT;
  localparam int HALF_CYCLES = 2 * `MGW_SLOT;
  localparam int AGE_W = 9;
  localparam int WAIT_W = 6;
  localparam int REQ_LEAD = `MGW_FB_REQ_LEAD;
  localparam int RECORD_LEAD = 2;

  // Follow each request to the cycle of its RAM read
  logic [REQ_LEAD:1] req_valid_pipe;
  logic [`MGW_TAG_W-1:0] req_tag_pipe[1:REQ_LEAD];
  logic rd_valid;
  logic [`MGW_TAG_W-1:0] rd_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_pipe <= '0;
    end else begin
      req_valid_pipe[1] <= rd_req_valid;
      for (int stage = 2; stage <= REQ_LEAD; stage++)
      req_valid_pipe[stage] <= req_valid_pipe[stage-1];
    end
    req_tag_pipe[1] <= rd_req_tag;
    for (int stage = 2; stage <= REQ_LEAD; stage++) req_tag_pipe[stage] <= req_tag_pipe[stage-1];
  end

  assign rd_valid = req_valid_pipe[REQ_LEAD];
  assign rd_tag   = req_tag_pipe[REQ_LEAD];

  // Staircase reads and results have a checker of their own
  logic rd_frame;
  logic res_frame;
  assign rd_frame  = rd_valid && !rd_tag[`MGW_TAG_STAIR];
  assign res_frame = res_valid && !res_tag[`MGW_TAG_STAIR];

  // Follow each record to the decode end
  logic [RECORD_LEAD:1] record_valid_pipe;
  logic [SET_W-1:0] record_set_pipe[1:RECORD_LEAD];
  logic record_valid;
  logic [SET_W-1:0] record_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_pipe <= '0;
    end else begin
      record_valid_pipe[1] <= done_valid;
      for (int stage = 2; stage <= RECORD_LEAD; stage++)
      record_valid_pipe[stage] <= record_valid_pipe[stage-1];
    end
    record_set_pipe[1] <= done_set;
    for (int stage = 2; stage <= RECORD_LEAD; stage++)
    record_set_pipe[stage] <= record_set_pipe[stage-1];
  end

  assign record_valid = record_valid_pipe[RECORD_LEAD];
  assign record_set   = record_set_pipe[RECORD_LEAD];

  // Follow the pending frame and each channel with one model for both checkers
  logic slot_start;
  logic chan_now;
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
      .fill_rec_mode (fill_rec_cfg[`MGW_CFG_MODE]),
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

  // Check starts, drops and channels on the same model
  mgw_sched_chan_chk #(
      .WAIT_W(WAIT_W)
  ) u_chan_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_start    (dec_start),
      .dec_start_set(dec_start_set),
      .dec_drop     (dec_drop),
      .dec_drop_set (dec_drop_set),
      .rd_valid     (rd_frame),
      .rd_tag       (rd_tag),
      .done_valid   (record_valid),
      .done_set     (record_set),
      .chan_now     (chan_now),
      .slot_start   (slot_start),
      .pend         (pend),
      .pend_set     (pend_set),
      .pend_ready   (pend_ready),
      .wait_count   (wait_count),
      .live         (live),
      .chan_set     (chan_set),
      .ending       (ending)
  );

  // Count the candidate slots of the pending frame
  logic [1:0] cands_reg;
  logic [1:0] cands_now;
  assign cands_now = cands_reg + {1'b0, slot_start && pend_ready};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cands_reg <= 2'd0;
    end else if (fill_done && (!pend || dec_start || dec_drop)) begin
      cands_reg <= 2'd0;
    end else if (dec_start || dec_drop) begin
      cands_reg <= 2'd0;
    end else if (pend && !dec_start && !dec_drop && cands_now != 2'd3) begin
      cands_reg <= cands_now;
    end
  end

  // Keep the set busy flags of the previous cycle
  logic [`MGW_SETS-1:0] st_busy_last_reg;

  always_ff @(posedge clk) begin
    st_busy_last_reg <= st_busy;
  end

  // Keep the configuration of the pending frame and of each channel frame
  logic [CFG_W-1:0] pend_cfg_reg;
  logic [CFG_W-1:0] chan_cfg_reg [2];

  logic [CFG_W-1:0] next_cfg_reg;

  always_ff @(posedge clk) begin
    if (fill_done && pend && !dec_start && !dec_drop) next_cfg_reg <= fill_rec_cfg;
    else if (fill_done) pend_cfg_reg <= fill_rec_cfg;
    else if ((dec_start || dec_drop) && pend_next) pend_cfg_reg <= next_cfg_reg;
    for (int chan = 0; chan < 2; chan++) begin
      if (dec_start && chan_now == chan) chan_cfg_reg[chan] <= pend_cfg_reg;
    end
  end

  // Take the channel frames as they stand in this cycle and follow their reads
  logic [1:0] active_now;
  logic [STAMP_W-1:0] age_now[2];
  logic [SET_W-1:0] set_now[2];
  logic [CFG_W-1:0] cfg_now[2];
  logic [1:0] read_seen_reg;
  logic [HALF_W-1:0] read_half_reg[2];
  logic [STAMP_W-1:0] read_time_reg[2];

  always_comb begin
    for (int chan = 0; chan < 2; chan++) begin
      if (dec_start && chan_now == chan) begin
        active_now[chan] = 1'b1;
        age_now[chan]    = '0;
        set_now[chan]    = dec_start_set;
        cfg_now[chan]    = pend_cfg_reg;
      end else begin
        active_now[chan] = live[chan];
        age_now[chan]    = STAMP_W'(age[chan]);
        set_now[chan]    = chan_set[chan];
        cfg_now[chan]    = chan_cfg_reg[chan];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen_reg <= 2'b00;
    end else begin
      for (int chan = 0; chan < 2; chan++) begin
        if (dec_start && chan_now == chan) read_seen_reg[chan] <= 1'b0;
      end
      if (rd_frame) begin
        read_seen_reg[rd_tag[`MGW_TAG_CHAN]] <= 1'b1;
        read_half_reg[rd_tag[`MGW_TAG_CHAN]] <= rd_tag[`MGW_TAG_HALF];
        read_time_reg[rd_tag[`MGW_TAG_CHAN]] <= time_now;
      end
    end
  end

  // Name the fields of a read
  logic rd_chan;
  logic [HALF_W-1:0] rd_half;
  logic [3:0] rd_stripe;
  logic [STAMP_W-1:0] since_read;
  assign rd_chan    = rd_tag[`MGW_TAG_CHAN];
  assign rd_half    = rd_tag[`MGW_TAG_HALF];
  assign rd_stripe  = rd_tag[`MGW_TAG_STRIPE];
  assign since_read = time_now - read_time_reg[rd_chan];

  // Work out the fields a read of half h carries
  // Half h uses weight w_j with j = floor((h-1)/2) + 1, and threshold and window test of
  // iteration k = floor(h/2) + 1. Half 0 has no weight, so its field is not checked.
  logic [CFG_W-1:0] rd_cfg;
  logic [3:0] rd_final;
  logic [`MGW_WEIGHT_W-1:0] rd_weight;
  logic [`MGW_THRESH_W-1:0] rd_thresh;
  logic rd_veto;

  always_comb begin
    rd_cfg   = cfg_now[rd_chan];
    rd_final = rd_cfg[`MGW_CFG_MODE] ? 4'd11 : 4'd7;
    unique case ((int'(rd_half) + 1) / 2)
      0, 1: rd_weight = rd_cfg[`MGW_CFG_W1];
      2: rd_weight = rd_cfg[`MGW_CFG_W2];
      3: rd_weight = rd_cfg[`MGW_CFG_W3];
      4: rd_weight = rd_cfg[`MGW_CFG_W4];
      5: rd_weight = rd_cfg[`MGW_CFG_W5];
      default: rd_weight = rd_cfg[`MGW_CFG_W6];
    endcase
    unique case (int'(rd_half) / 2 + 1)
      1: rd_thresh = rd_cfg[`MGW_CFG_T1];
      2: rd_thresh = rd_cfg[`MGW_CFG_T2];
      3: rd_thresh = rd_cfg[`MGW_CFG_T3];
      4: rd_thresh = rd_cfg[`MGW_CFG_T4];
      5: rd_thresh = rd_cfg[`MGW_CFG_T5];
      default: rd_thresh = rd_cfg[`MGW_CFG_T6];
    endcase
    rd_veto = (int'(rd_half) / 2 + 1 <= int'(rd_cfg[`MGW_CFG_WINDOW]));
  end

  // Reads
  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_frame |-> rd_chan == chan_now && rd_stripe == time_now[3:0])
  else $error("read outside its channel slot or stripe cycle");

  a_read_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_frame |-> active_now[rd_chan] && rd_tag[`MGW_TAG_SET] == set_now[rd_chan] &&
      age_now[rd_chan] == STAMP_W'(HALF_CYCLES * rd_half + rd_stripe))
  else $error("read not at its frame slot");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_frame && read_seen_reg[rd_chan] && rd_half != read_half_reg[rd_chan] && !dec_start |->
      rd_half == read_half_reg[rd_chan] + 4'd1 && since_read > STAMP_W'(WRITE_LAT))
  else $error("half read before the previous half was written back");

  a_read_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_frame |-> rd_half <= rd_final && rd_tag[`MGW_TAG_COL] == rd_half[0] &&
      rd_tag[`MGW_TAG_FIRST_HI] == (rd_half == '0) && rd_tag[`MGW_TAG_THRESH] == rd_thresh &&
      rd_tag[`MGW_TAG_VETO] == rd_veto && (rd_half == '0 || rd_tag[`MGW_TAG_WEIGHT] == rd_weight))
  else $error("read tag fields disagree with the frame configuration and half");

  // The scheduler names each registered flag from its counter, so it must match the tag
  a_flag_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && res_frame |-> flag_valid && flag_chan == res_tag[`MGW_TAG_CHAN] &&
      flag_first == (res_tag[`MGW_TAG_STRIPE] == 4'd0) &&
      flag_last == (res_tag[`MGW_TAG_STRIPE] == 4'd15))
  else $error("registered lane flags named with another channel or stripe than their tag");

  a_early_flags :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> res_valid == $past(
      res_early_valid
  ))
  else $error("lane flags not one cycle ahead of the results");

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && res_valid |-> $past(
      rd_valid, RETURN_LAT
  ) && res_tag == $past(
      rd_tag, RETURN_LAT
  ))
  else $error("result without a matching read");

  // Start and drop
  // The next frame may fill in the cycle before the pending frame starts or drops, after the
  // scheduler's decision, but not earlier
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done && pend && !dec_start && !dec_drop |-> !pend_next ##1 (dec_start || dec_drop))
  else $error("second frame while one is pending and undecided");

  // Inputs that ingress and the register file guarantee
  a_config :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done && fill_rec_cfg[`MGW_CFG_MODE] == `MGW_MODE_4 |->
      fill_rec_cfg[`MGW_CFG_ITERS] inside {[3'd1 : 3'd4]} && fill_rec_cfg[`MGW_CFG_WINDOW] <= 3'd4)
  else $error("four-iteration frame configuration out of range");

  a_config_6 :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done && fill_rec_cfg[`MGW_CFG_MODE] == `MGW_MODE_6 |->
      fill_rec_cfg[`MGW_CFG_ITERS] inside {[3'd1 : 3'd6]} && fill_rec_cfg[`MGW_CFG_WINDOW] <= 3'd6)
  else $error("six-iteration frame configuration out of range");

  a_fill_by_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done && fill_rec_cfg[`MGW_CFG_MODE] == `MGW_MODE_6 |->
      STAMP_W'(time_now - fill_rec_stamp) <= START_6 - STAMP_W'(1))
  else
    $error("six-iteration frame's fill_done after t0 + START_6 - 1, a cycle before its last write");

  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && fill_done |-> fill_rec_stamp == $past(
      fill_rec_stamp
  ))
  else $error("frame stamp changed in the cycle before fill_done");

  a_one_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done |-> (!live[0] || chan_mode[0] == fill_rec_cfg[`MGW_CFG_MODE]) &&
      (!live[1] || chan_mode[1] == fill_rec_cfg[`MGW_CFG_MODE]) &&
      (!pend || pend_mode == fill_rec_cfg[`MGW_CFG_MODE]))
  else $error("frame of another mode while a frame waits or decodes");

  a_start_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dec_start |-> pend && slot_start && cands_now inside {2'd1, 2'd2} &&
      dec_start_set == pend_set)
  else $error("start outside a candidate slot");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dec_start |-> (!live[chan_now] || ending[chan_now]) && !st_busy_last_reg[dec_start_set])
  else $error("start on a busy channel or set");

  // The scheduler sees the allocator's busy flags a cycle early, with the drain of that cycle
  a_drain_seen :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eg_drain |=> !st_busy[$past(
      eg_drain_set
  )])
  else $error("set still busy after its drain");

  a_drop_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dec_drop |-> pend && slot_start && cands_now == 2'd2 && dec_drop_set == pend_set)
  else $error("drop outside the second candidate slot");

  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(dec_start && dec_drop))
  else $error("start and drop together");

  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && pend && slot_start && cands_now inside {2'd1, 2'd2} &&
      (!live[chan_now] || ending[chan_now]) && !st_busy_last_reg[pend_set] |-> dec_start)
  else $error("frame not started at a candidate slot with a free channel and set");

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done && fill_rec_cfg[`MGW_CFG_MODE] == `MGW_MODE_4 |->
      ##[2:`MGW_WAIT_MAX + 1] (dec_start || dec_drop))
  else $error("frame neither started nor dropped in time");

  a_start_window_6 :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && pend && pend_mode && (dec_start || dec_drop) |->
      pend_age > START_6 && pend_age <= START_6 + STAMP_W'(`MGW_WAIT_MAX))
  else $error("six-iteration frame started or dropped outside its window");

  // Decode end, with the record two cycles ahead of it and the status in it
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && record_valid |-> ending[chan_now] && record_set == chan_set[chan_now])
  else $error("record without a frame at its decode end two cycles later");

  a_done_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_valid |-> done_mode == chan_mode[!chan_now])
  else $error("done_mode differs from the mode of the finishing frame");

  a_done_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_valid |-> done_due == (STAMP_W'(time_now + RECORD_LEAD - done_stamp) >=
      (done_mode ? STAMP_W'(`MGW_LAUNCH_6) : STAMP_W'(`MGW_LAUNCH))))
  else $error("done_due disagrees with the age of the frame at its decode end and its mode");

  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && record_valid && live[!chan_now] |-> age[!chan_now] < age[chan_now])
  else $error("frame finished ahead of one that started before it");

  a_done_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ending[chan_now] |-> record_valid && status_valid)
  else $error("frame reached its decode end without its record and status");

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> status_valid == record_valid)
  else $error("status not in the decode end of its record");

  // Count the halves read by the finishing frame
  logic [3:0] halves_read;
  logic [3:0] halves_all;
  assign halves_read = read_seen_reg[chan_now] ? read_half_reg[chan_now] + 4'd1 : 4'd0;
  assign halves_all  = {chan_cfg_reg[chan_now][`MGW_CFG_ITERS], 1'b0};

  a_status_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && status_valid |-> status_halves == halves_read &&
      status_early == (status_halves != halves_all))
  else $error("status halves or early flag disagree with the halves read");

endmodule

bind mgw_sched mgw_sched_chk u_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .time_now       (time_now),
    .fill_done      (frame_done),
    .fill_rec_set   (fill_rec_set),
    .fill_rec_stamp (fill_rec_stamp),
    .fill_rec_cfg   (fill_rec_cfg),
    .st_busy        (st_busy),
    .dec_start      (dec_start),
    .dec_start_set  (dec_start_set),
    .dec_drop       (dec_drop),
    .dec_drop_set   (dec_drop_set),
    .eg_drain       (eg_drain),
    .eg_drain_set   (eg_drain_set),
    .rd_req_valid   (rd_req_valid),
    .rd_req_tag     (rd_req_tag),
    .res_early_valid(res_early_valid),
    .flag_valid     (flag_valid_reg),
    .flag_chan      (flag_chan_reg),
    .flag_first     (flag_first_reg),
    .flag_last      (flag_last_reg),
    .res_valid      (res_valid),
    .res_tag        (res_tag),
    .done_valid     (done_valid),
    .done_set       (done_set),
    .done_stamp     (done_stamp),
    .done_due       (done_due),
    .done_mode      (done_mode),
    .status_valid   (status_valid),
    .status_halves  (status_halves),
    .status_early   (status_early)
);

// Staircase step checker
// The step times come from sc_done and chain_break alone, as the contract between ingress and
// the scheduler gives them, and the reads, copies and flush end are held to them.
module mgw_sched_stair_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sc_done,
    input logic [`MGW_SC_BLOCK_W-1:0] fill_rec_block,
    input logic                       chain_break,
    input logic                       flush_end,
    input logic                       rd_req_valid,
    input logic [     `MGW_TAG_W-1:0] rd_req_tag,
    input logic                       copy_valid,
    input logic [`MGW_SC_BLOCK_W-1:0] copy_block,
    input logic                       copy_status_valid
);

  localparam int TAG_W = `MGW_TAG_W;
  localparam int REQ_LEAD = `MGW_FB_REQ_LEAD;
  localparam int WRITE_LAT = `MGW_FB_RD_LAT + `MGW_LANE_LAT + `MGW_FB_WR_LAT;
  localparam int BLOCKS = 16;
  localparam int SLOT = `MGW_SC_SLOT;
  localparam int STEP = `MGW_SC_STEP;
  localparam int NEAR = 4 * SLOT - 1;
  localparam int COPY_NOTICE = 3;
  localparam int STATUS_LAG = 7;
  localparam int FLUSH_STEPS = `MGW_SC_FLUSH_STEPS;

  // Slot and step offset of decode d, from the slot order k-4, k-2, k, k-5
  localparam int DECODE_SLOT[4] = '{2, 1, 0, 3};
  localparam int DECODE_STEP[4] = '{0, 2, 4, 5};

  typedef logic [31:0] cycle_t;

  // Follow each request to the cycle of its RAM read
  logic [REQ_LEAD:1] req_valid_pipe;
  logic [TAG_W-1:0] req_tag_pipe[1:REQ_LEAD];
  logic rd_valid;
  logic [TAG_W-1:0] rd_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_pipe <= '0;
    end else begin
      req_valid_pipe[1] <= rd_req_valid && rd_req_tag[`MGW_TAG_STAIR];
      for (int stage = 2; stage <= REQ_LEAD; stage++)
      req_valid_pipe[stage] <= req_valid_pipe[stage-1];
    end
    req_tag_pipe[1] <= rd_req_tag;
    for (int stage = 2; stage <= REQ_LEAD; stage++) req_tag_pipe[stage] <= req_tag_pipe[stage-1];
  end

  assign rd_valid = req_valid_pipe[REQ_LEAD];
  assign rd_tag   = req_tag_pipe[REQ_LEAD];

  // Name the fields of a read
  logic [3:0] rd_pair;
  logic [3:0] rd_prev;
  logic [3:0] rd_half;
  logic [3:0] rd_stripe4;
  logic [1:0] rd_decode;
  logic [2:0] rd_stripe;
  logic [6:0] rd_slot_id;
  logic [3:0] rd_step;
  cycle_t rd_due;

  always_comb begin
    rd_pair    = rd_tag[`MGW_TAG_PAIR];
    rd_prev    = rd_pair - 4'd1;
    rd_half    = rd_tag[`MGW_TAG_HALF];
    rd_stripe4 = rd_tag[`MGW_TAG_STRIPE];
    rd_decode  = rd_half[1:0];
    rd_stripe  = rd_stripe4[2:0];
    rd_slot_id = {rd_tag[`MGW_TAG_FORCE], rd_decode, rd_pair};
    rd_step    = rd_pair + 4'(DECODE_STEP[rd_decode]);
  end

  // Chain and step times
  cycle_t cycle;
  logic chain_live;
  logic [3:0] last_block;
  logic [2:0] span;
  cycle_t last_done;
  logic flush_pend;
  cycle_t flush_last;
  cycle_t step_time[BLOCKS];
  logic [BLOCKS-1:0] step_live;

  // Copies still to come, with their cycle C_j - 3
  // They are kept apart from the step times, because a short chain after a flush plans its own
  // flush steps under the same step numbers before the last copies of the flush have left.
  typedef struct packed {
    cycle_t time_due;
    logic [3:0] block;
  } copy_due_t;
  copy_due_t copy_due[$];

  // Block writes, with the slot that wrote each block last
  cycle_t write_time[BLOCKS];
  logic [6:0] writer[BLOCKS];
  logic [BLOCKS-1:0] written;

  // Reads of the last NEAR - 1 cycles, which cover every slot that starts less than three slots
  // before the current one
  logic [NEAR-1:1] near_valid;
  logic [3:0] near_pair[1:NEAR-1];
  logic [2:0] near_stripe[1:NEAR-1];
  logic [6:0] near_slot_id[1:NEAR-1];

  // Copies
  logic copy_missing;
  logic copy_wrong;
  logic copy_early;

  always_comb begin
    copy_missing = 1'b0;
    copy_wrong   = copy_valid;
    foreach (copy_due[index]) begin
      if (copy_due[index].time_due == cycle) begin
        if (copy_valid && copy_block == copy_due[index].block) copy_wrong = 1'b0;
        else copy_missing = 1'b1;
      end
    end
    copy_early = copy_valid && written[copy_block] &&
        !(write_time[copy_block] < cycle + COPY_NOTICE);
  end

  // Reads
  logic read_late;
  logic read_shared;
  logic read_early;
  logic read_first;
  logic read_force;

  always_comb begin
    read_late = rd_valid && !(step_live[rd_step] &&
                              cycle == step_time[rd_step] + SLOT * DECODE_SLOT[rd_decode] + rd_stripe);
    // Slot 3 of a step reads pair k-5 from 17 cycles after slot 0 has read pair k-4, which is
    // safe because the stripes of slot 0 are written back by then, so the rule is taken on the
    // slot starts.
    read_shared = 1'b0;
    for (int age = 1; age < NEAR; age++) begin
      if (rd_valid && near_valid[age] && age + near_stripe[age] - rd_stripe < 3 * SLOT) begin
        if (near_pair[age] == rd_pair) begin
          if (near_slot_id[age] != rd_slot_id || age >= SLOT) read_shared = 1'b1;
        end else if (near_pair[age] == rd_pair + 4'd1 || near_pair[age] == rd_prev) begin
          read_shared = 1'b1;
        end
      end
    end
    read_early = rd_valid &&
        ((written[rd_prev] && writer[rd_prev] != rd_slot_id && !(cycle > write_time[rd_prev])) ||
         (written[rd_pair] && writer[rd_pair] != rd_slot_id && !(cycle > write_time[rd_pair])));
    // The forced slot's B_p is no block of the chain, so its store may hold an old block's
    // decisions and must not be read.
    read_first = rd_valid && rd_stripe == 3'd0 &&
        (rd_tag[`MGW_TAG_FIRST_LO] != !written[rd_prev] ||
         rd_tag[`MGW_TAG_FIRST_HI] != (rd_tag[`MGW_TAG_FORCE] || !written[rd_pair]));
    read_force = rd_valid && rd_tag[`MGW_TAG_FORCE] &&
        (rd_tag[`MGW_TAG_WE_HI] || rd_decode != 2'd0 || !rd_tag[`MGW_TAG_FIRST_LO]);
  end

  // Follow the chain, the steps and the writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle      <= '0;
      chain_live <= 1'b0;
      span       <= '0;
      flush_pend <= 1'b0;
      step_live  <= '0;
      written    <= '0;
      near_valid <= '0;
      copy_due.delete();
    end else begin
      cycle <= cycle + 1;
      for (int index = copy_due.size() - 1; index >= 0; index--) begin
        if (copy_due[index].time_due <= cycle) copy_due.delete(index);
      end

      // Record each read and its write-back
      near_valid[1]   <= rd_valid;
      near_pair[1]    <= rd_pair;
      near_stripe[1]  <= rd_stripe;
      near_slot_id[1] <= rd_slot_id;
      for (int age = 2; age < NEAR; age++) begin
        near_valid[age]   <= near_valid[age-1];
        near_pair[age]    <= near_pair[age-1];
        near_stripe[age]  <= near_stripe[age-1];
        near_slot_id[age] <= near_slot_id[age-1];
      end
      if (rd_valid && rd_tag[`MGW_TAG_WE_LO]) begin
        written[rd_prev]    <= 1'b1;
        writer[rd_prev]     <= rd_slot_id;
        write_time[rd_prev] <= cycle + WRITE_LAT;
      end
      if (rd_valid && rd_tag[`MGW_TAG_WE_HI]) begin
        written[rd_pair]    <= 1'b1;
        writer[rd_pair]     <= rd_slot_id;
        write_time[rd_pair] <= cycle + WRITE_LAT;
      end

      // Step k of a completed block starts at t_last + 5
      if (sc_done) begin
        automatic logic [2:0] span_new = !chain_live ? 3'd0 : (span == 3'd7) ? span : span + 3'd1;
        chain_live                <= 1'b1;
        last_block                <= fill_rec_block;
        last_done                 <= cycle;
        span                      <= span_new;
        step_time[fill_rec_block] <= cycle + 4;
        step_live[fill_rec_block] <= 1'b1;
        if (span_new >= 3'd6)
          copy_due.push_back('{cycle + 4 + `MGW_SC_COPY_OFS - COPY_NOTICE, fill_rec_block - 4'd6});
        written[fill_rec_block] <= 1'b0;
      end

      // A break runs steps e+1 .. e+6 from max(T_e + 32, X + 5), one every 32 cycles
      if (chain_break && chain_live) begin
        automatic cycle_t first = step_time[last_block] + STEP;
        if (cycle + 4 > first) first = cycle + 4;
        for (int m = 1; m <= FLUSH_STEPS; m++) begin
          step_time[4'(last_block+m)] <= first + STEP * (m - 1);
          step_live[4'(last_block+m)] <= 1'b1;
          if (32'(span) + m >= 6)
            copy_due.push_back('{first + STEP * (m - 1) + `MGW_SC_COPY_OFS - COPY_NOTICE,
                               4'(last_block + m - 6)});
        end
        flush_last <= first + STEP * (FLUSH_STEPS - 1);
        flush_pend <= 1'b1;
        chain_live <= 1'b0;
      end
      if (flush_pend && cycle + 1 == flush_last) flush_pend <= 1'b0;
    end
  end

  // Steps
  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sc_done && chain_live |-> cycle - last_done >= STEP && cycle - last_done <= STEP + 16 &&
      fill_rec_block == last_block + 4'd1)
  else $error("staircase blocks of one chain completed outside 32 to 48 cycles or out of order");

  a_quiet_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && flush_pend |-> !sc_done)
  else $error("staircase block completed during a flush");

  a_break_chain :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && chain_break |-> chain_live && !sc_done)
  else $error("chain break without a chain or in the cycle of a block's sc_done");

  a_flush_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> flush_end == (flush_pend && cycle + 1 == flush_last))
  else $error("flush_end not in the cycle before the last flush step");

  // Reads
  a_read_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !read_late)
  else $error("staircase read outside its slot of step T_k = t_last + 5 or of the flush");

  a_read_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !read_shared)
  else $error("reads from pairs that share a block in slots less than 24 cycles apart");

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !read_early)
  else $error("pair read before the write-back of the decode that last wrote one of its blocks");

  a_read_first :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !read_first)
  else $error("first-decode flag differs from whether the half's block has been written");

  a_read_force :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !read_force)
  else $error("forced slot that writes B_p, reads state or is not a first decode");

  // Copies
  a_copy_time :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !copy_wrong && !copy_missing)
  else $error("egress copy of B_j not commanded exactly in C_j - 3, C_j = T_{j+6} + 48");

  a_copy_final :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !copy_early)
  else $error("egress copy of B_j before its last write-back");

  a_copy_status :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cycle >= STATUS_LAG |->
    copy_status_valid == $past(
      copy_valid, STATUS_LAG
  ))
  else $error("copy status not 7 cycles after its command");

endmodule

bind mgw_sched mgw_sched_stair_chk u_sched_stair_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sc_done          (sc_done),
    .fill_rec_block   (fill_rec_block),
    .chain_break      (chain_break),
    .flush_end        (flush_end),
    .rd_req_valid     (rd_req_valid),
    .rd_req_tag       (rd_req_tag),
    .copy_valid       (copy_valid),
    .copy_block       (copy_block),
    .copy_status_valid(copy_status_valid)
);

// Staircase block record checker
// A record is held from its block's sc_done to that block's copy status. Every access must find
// the record held by the block it names, and a completed block must find its record free. The
// finish writes take the running chain's offset, so a new chain's first block must complete
// with no slot of the old chain still to return.
module mgw_sched_record_chk #(
    parameter int ENTRIES     = 8,
    parameter int INDEX_W     = 3,
    parameter int STATUS_PIPE = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sc_done,
    input logic [`MGW_SC_BLOCK_W-1:0] fill_rec_block,
    input logic [        INDEX_W-1:0] fill_index,
    input logic                       chain_new,
    input logic                       break_now,
    input logic [        INDEX_W-1:0] last_index,
    input logic                       load_slot,
    input logic                       plan_run,
    input logic                       plan_force,
    input logic [`MGW_SC_BLOCK_W-1:0] plan_pair,
    input logic [        INDEX_W-1:0] pair_index,
    input logic                       read_valid,
    input logic [     `MGW_TAG_W-1:0] read_tag,
    input logic                       count_valid,
    input logic [     `MGW_TAG_W-1:0] count_tag,
    input logic                       finish,
    input logic                       finish_force,
    input logic                       finish_we_lo,
    input logic                       finish_we_hi,
    input logic [        INDEX_W-1:0] finish_index,
    input logic [        INDEX_W-1:0] finish_prev_index,
    input logic [                1:0] wait_fire,
    input logic [`MGW_SC_BLOCK_W-1:0] fire_block,
    input logic [        INDEX_W-1:0] fire_index,
    input logic [    STATUS_PIPE-1:0] status_pipe,
    input logic [`MGW_SC_BLOCK_W-1:0] copy_block,
    input logic [        INDEX_W-1:0] copy_index,
    input logic [        INDEX_W-1:0] next_index,
    input logic [        ENTRIES-1:0] record_end
);

  localparam int BLOCK_W = `MGW_SC_BLOCK_W;
  localparam logic [3:0] LAST_STRIPE = 4'(`MGW_SC_TILES - 1);

  // Follow the owner of every record
  logic [ENTRIES-1:0] held;
  logic [BLOCK_W-1:0] owner[ENTRIES];
  logic [BLOCK_W-1:0] last_block;
  logic [BLOCK_W-1:0] finish_block;
  logic status_read;
  logic [4:0] in_flight;
  logic slot_start;
  logic slot_end;

  assign status_read = status_pipe[STATUS_PIPE-1];
  assign slot_start = read_valid && read_tag[`MGW_TAG_STRIPE] == 4'd0;
  assign slot_end = count_valid && count_tag[`MGW_TAG_STRIPE] == LAST_STRIPE;

  // Compare every access with the owner of its record
  logic [INDEX_W-1:0] prev_index;
  logic plan_ok;
  logic force_ok;
  logic finish_ok;
  logic end_ok;
  logic copy_ok;
  logic status_ok;

  assign prev_index = pair_index - 1'b1;

  always_comb begin
    plan_ok = held[pair_index] && owner[pair_index] == plan_pair && held[prev_index] &&
        owner[prev_index] == plan_pair - 4'd1;
    force_ok = held[prev_index] && owner[prev_index] == plan_pair - 4'd1;
    finish_ok = ((finish_force && !finish_we_hi) ||
                 (held[finish_index] && owner[finish_index] == finish_block)) &&
        (!finish_we_lo ||
         (held[finish_prev_index] && owner[finish_prev_index] == finish_block - 4'd1));
    end_ok = held[last_index] && owner[last_index] == last_block;
    copy_ok = held[fire_index] && owner[fire_index] == fire_block;
    status_ok = held[copy_index] && owner[copy_index] == copy_block &&
        (record_end[copy_index] || (held[next_index] && owner[next_index] == copy_block + 4'd1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held      <= '0;
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 5'(slot_start) - 5'(slot_end && in_flight != 5'd0);
      if (status_read) held[copy_index] <= 1'b0;
      if (sc_done) begin
        held[fill_index]  <= 1'b1;
        owner[fill_index] <= fill_rec_block;
        last_block        <= fill_rec_block;
      end
    end
    if (slot_end) finish_block <= count_tag[`MGW_TAG_PAIR];
  end

  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sc_done |-> !held[fill_index] || (status_read && copy_index == fill_index))
  else $error("staircase block record reloaded before its block's copy status was read");

  a_record_plan :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load_slot && plan_run |-> plan_ok)
  else $error("slot plan counts a decode in a record that its pair's blocks do not hold");

  a_record_force :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && load_slot && plan_force |-> force_ok)
  else $error("forced slot marks a record that the chain's only block does not hold");

  a_record_finish :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && finish |-> finish_ok)
  else $error("pair decode results written to a record that the pair's blocks do not hold");

  a_record_end :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && break_now |-> end_ok)
  else $error("chain end marked in a record that the chain's last block does not hold");

  a_record_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (|wait_fire) |-> copy_ok)
  else $error("copy command reads a record that its block does not hold");

  a_record_status :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && status_read |-> status_ok)
  else $error("copy status reads a record that its block or the next block does not hold");

  a_record_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sc_done && chain_new |-> in_flight == 5'd0)
  else $error("chain's first block completed while a slot of the last chain was still to return");

endmodule

bind mgw_sched_stair mgw_sched_record_chk #(
    .ENTRIES    (ENTRIES),
    .INDEX_W    (INDEX_W),
    .STATUS_PIPE(STATUS_PIPE)
) u_record_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sc_done          (sc_done),
    .fill_rec_block   (fill_rec_block),
    .fill_index       (fill_index),
    .chain_new        (chain_new_reg),
    .break_now        (break_now),
    .last_index       (last_index_reg),
    .load_slot        (load_slot),
    .plan_run         (plan_run),
    .plan_force       (plan_force),
    .plan_pair        (plan_pair),
    .pair_index       (pair_index),
    .read_valid       (read_valid),
    .read_tag         (read_tag),
    .count_valid      (count_valid),
    .count_tag        (count_tag),
    .finish           (finish_reg),
    .finish_force     (finish_force_reg),
    .finish_we_lo     (finish_we_lo_reg),
    .finish_we_hi     (finish_we_hi_reg),
    .finish_index     (finish_index),
    .finish_prev_index(finish_prev_index),
    .wait_fire        (wait_fire),
    .fire_block       (fire_block),
    .fire_index       (fire_index),
    .status_pipe      (status_pipe_reg),
    .copy_block       (copy_block_reg),
    .copy_index       (copy_index),
    .next_index       (next_index),
    .record_end       (ring_end)
);
