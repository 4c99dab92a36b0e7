// Slot scheduler checker

`include "mgw_defs.vh"

module mgw_sched_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`MGW_STAMP_W-1:0] time_now,
    input logic                    fill_done,
    input logic [  `MGW_SET_W-1:0] fill_rec_set,
    input logic [  `MGW_CFG_W-1:0] fill_rec_cfg,
    input logic [   `MGW_SETS-1:0] st_busy,
    input logic                    dec_start,
    input logic [  `MGW_SET_W-1:0] dec_start_set,
    input logic                    dec_drop,
    input logic [  `MGW_SET_W-1:0] dec_drop_set,
    input logic                    rd_next_valid,
    input logic [  `MGW_TAG_W-1:0] rd_next_tag,
    input logic                    rd_valid,
    input logic [  `MGW_TAG_W-1:0] rd_tag,
    input logic                    res_valid,
    input logic [  `MGW_TAG_W-1:0] res_tag,
    input logic                    done_valid,
    input logic [  `MGW_SET_W-1:0] done_set,
    input logic [`MGW_STAMP_W-1:0] done_stamp,
    input logic                    done_due
);

  localparam int STAMP_W = `MGW_STAMP_W;
  localparam int SET_W = `MGW_SET_W;
  localparam int RETURN_LAT = `MGW_FB_RD_LAT + `MGW_LANE_LAT;
  localparam int WRITE_LAT = RETURN_LAT + `MGW_FB_WR_LAT;
  localparam int HALF_CYCLES = 2 * `MGW_SLOT;
  localparam int AGE_W = 9;
  localparam int WAIT_W = 6;

  // Follow the pending frame and each channel with one model for both checkers
  logic slot_start;
  logic chan_now;
  logic pend;
  logic [SET_W-1:0] pend_set;
  logic [WAIT_W-1:0] wait_count;
  logic [1:0] live;
  logic [1:0][AGE_W-1:0] age;
  logic [1:0][SET_W-1:0] chan_set;
  logic [1:0] ending;

  mgw_sched_track #(
      .AGE_W (AGE_W),
      .WAIT_W(WAIT_W)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_now     (time_now),
      .fill_done    (fill_done),
      .fill_rec_set (fill_rec_set),
      .dec_start    (dec_start),
      .dec_start_set(dec_start_set),
      .dec_drop     (dec_drop),
      .chan_now     (chan_now),
      .slot_start   (slot_start),
      .pend         (pend),
      .pend_set     (pend_set),
      .wait_count   (wait_count),
      .live         (live),
      .age          (age),
      .chan_set     (chan_set),
      .ending       (ending)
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
      .rd_valid     (rd_valid),
      .rd_tag       (rd_tag),
      .done_valid   (done_valid),
      .done_set     (done_set),
      .chan_now     (chan_now),
      .slot_start   (slot_start),
      .pend         (pend),
      .pend_set     (pend_set),
      .wait_count   (wait_count),
      .live         (live),
      .chan_set     (chan_set),
      .ending       (ending)
  );

  // Count the candidate slots of the pending frame
  logic [1:0] cands_reg;
  logic [1:0] cands_now;
  assign cands_now = cands_reg + {1'b0, slot_start};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cands_reg <= 2'd0;
    end else if (fill_done) begin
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

  // Take the channel frames as they stand in this cycle and follow their reads
  logic [1:0] active_now;
  logic [STAMP_W-1:0] age_now[2];
  logic [SET_W-1:0] set_now[2];
  logic [1:0] read_seen_reg;
  logic [2:0] read_half_reg[2];
  logic [STAMP_W-1:0] read_time_reg[2];

  always_comb begin
    for (int chan = 0; chan < 2; chan++) begin
      if (dec_start && chan_now == chan) begin
        active_now[chan] = 1'b1;
        age_now[chan]    = '0;
        set_now[chan]    = dec_start_set;
      end else begin
        active_now[chan] = live[chan];
        age_now[chan]    = STAMP_W'(age[chan]);
        set_now[chan]    = chan_set[chan];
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
      if (rd_valid) begin
        read_seen_reg[rd_tag[`MGW_TAG_CHAN]] <= 1'b1;
        read_half_reg[rd_tag[`MGW_TAG_CHAN]] <= rd_tag[`MGW_TAG_HALF];
        read_time_reg[rd_tag[`MGW_TAG_CHAN]] <= time_now;
      end
    end
  end

  // Name the fields of a read
  logic rd_chan;
  logic [2:0] rd_half;
  logic [3:0] rd_stripe;
  logic [STAMP_W-1:0] since_read;
  assign rd_chan    = rd_tag[`MGW_TAG_CHAN];
  assign rd_half    = rd_tag[`MGW_TAG_HALF];
  assign rd_stripe  = rd_tag[`MGW_TAG_STRIPE];
  assign since_read = time_now - read_time_reg[rd_chan];

  // Reads
  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_valid |-> rd_chan == chan_now && rd_stripe == time_now[3:0])
  else $error("read outside its channel slot or stripe cycle");

  a_read_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_valid |-> active_now[rd_chan] && rd_tag[`MGW_TAG_SET] == set_now[rd_chan] &&
      age_now[rd_chan] == STAMP_W'(HALF_CYCLES * rd_half + rd_stripe))
  else $error("read not at its frame slot");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rd_valid && read_seen_reg[rd_chan] && rd_half != read_half_reg[rd_chan] && !dec_start |->
      rd_half == read_half_reg[rd_chan] + 3'd1 && since_read > STAMP_W'(WRITE_LAT))
  else $error("half read before the previous half was written back");

  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> rd_valid == ($past(
      rd_next_valid
  ) && $past(
      rst_n
  )) && (!rd_valid || rd_tag == $past(
      rd_next_tag
  )))
  else $error("read differs from the request given a cycle ahead");

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && res_valid |-> $past(
      rd_valid, RETURN_LAT
  ) && res_tag == $past(
      rd_tag, RETURN_LAT
  ))
  else $error("result without a matching read");

  // Start and drop
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done |-> !pend || dec_start || dec_drop)
  else $error("second frame while one is pending");

  a_config :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done |-> fill_rec_cfg[`MGW_CFG_ITERS] inside {[3'd1 : 3'd4]} &&
      fill_rec_cfg[`MGW_CFG_WINDOW] <= 3'd4)
  else $error("frame configuration out of range");

  a_start_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dec_start |-> pend && slot_start && cands_now inside {2'd1, 2'd2} &&
      dec_start_set == pend_set)
  else $error("start outside a candidate slot");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dec_start |-> (!live[chan_now] || ending[chan_now]) && !st_busy_last_reg[dec_start_set])
  else $error("start on a busy channel or set");

  a_drop_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dec_drop |-> pend && slot_start && cands_now == 2'd2 && dec_drop_set == pend_set)
  else $error("drop outside the second candidate slot");

  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(dec_start && dec_drop))
  else $error("start and drop together");

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_done |-> ##[1:`MGW_WAIT_MAX] (dec_start || dec_drop))
  else $error("frame neither started nor dropped in time");

  // Decode end
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_valid |-> ending[chan_now] && done_set == chan_set[chan_now])
  else $error("done without a frame at its decode end");

  a_done_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done_valid |-> done_due == (STAMP_W'(time_now - done_stamp) >= STAMP_W'(`MGW_LAUNCH)))
  else $error("done_due disagrees with the age of the frame");

  a_done_due :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ending[chan_now] |-> done_valid)
  else $error("frame reached its decode end without done");

endmodule

bind mgw_sched mgw_sched_chk u_sched_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .time_now     (time_now),
    .fill_done    (fill_done),
    .fill_rec_set (fill_rec_set),
    .fill_rec_cfg (fill_rec_cfg),
    .st_busy      (st_busy),
    .dec_start    (dec_start),
    .dec_start_set(dec_start_set),
    .dec_drop     (dec_drop),
    .dec_drop_set (dec_drop_set),
    .rd_next_valid(rd_next_valid),
    .rd_next_tag  (rd_next_tag),
    .rd_valid     (rd_valid),
    .rd_tag       (rd_tag),
    .res_valid    (res_valid),
    .res_tag      (res_tag),
    .done_valid   (done_valid),
    .done_set     (done_set),
    .done_stamp   (done_stamp),
    .done_due     (done_due)
);
