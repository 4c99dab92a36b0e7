// Scheduler start and channel checker

`include "mgw_defs.vh"

module mgw_sched_chan_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`MGW_STAMP_W-1:0] time_now,
    input logic                    fill_done,
    input logic [  `MGW_SET_W-1:0] fill_rec_set,
    input logic                    dec_start,
    input logic [  `MGW_SET_W-1:0] dec_start_set,
    input logic                    dec_drop,
    input logic [  `MGW_SET_W-1:0] dec_drop_set,
    input logic                    rd_valid,
    input logic [  `MGW_TAG_W-1:0] rd_tag,
    input logic                    done_valid,
    input logic [  `MGW_SET_W-1:0] done_set
);

  localparam int SET_W = `MGW_SET_W;
  localparam int AGE_W = 9;
  localparam int WAIT_W = 6;
  localparam logic [AGE_W-1:0] DECODE = AGE_W'(`MGW_DECODE_CYCLES);
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(`MGW_WAIT_MAX);

  // Follow the pending frame and each channel
  logic pend_reg;
  logic [SET_W-1:0] pend_set_reg;
  logic [WAIT_W-1:0] wait_reg;
  logic [1:0] live_reg;
  logic [AGE_W-1:0] age_reg[2];
  logic [SET_W-1:0] chan_set_reg[2];

  logic chan_now;
  logic slot_start;
  logic [1:0] ending;
  logic read_chan;
  logic read_live;

  always_comb begin
    chan_now = time_now[4];
    slot_start = (time_now[3:0] == 4'd0);
    for (int chan = 0; chan < 2; chan++) begin
      ending[chan] = live_reg[chan] && (age_reg[chan] == DECODE);
    end
    read_chan = rd_tag[`MGW_TAG_CHAN];
    read_live = (live_reg[read_chan] && rd_tag[`MGW_TAG_SET] == chan_set_reg[read_chan]) ||
        (dec_start && chan_now == read_chan && rd_tag[`MGW_TAG_SET] == dec_start_set);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 1'b0;
      wait_reg <= '0;
      live_reg <= 2'b00;
    end else begin
      if (fill_done) begin
        pend_reg <= 1'b1;
        pend_set_reg <= fill_rec_set;
        wait_reg <= WAIT_W'(1);
      end else if (dec_start || dec_drop) begin
        pend_reg <= 1'b0;
      end else if (pend_reg && wait_reg != '1) begin
        wait_reg <= wait_reg + 1'b1;
      end
      for (int chan = 0; chan < 2; chan++) begin
        if (dec_start && chan_now == chan) begin
          live_reg[chan] <= 1'b1;
          age_reg[chan] <= AGE_W'(1);
          chan_set_reg[chan] <= dec_start_set;
        end else if (ending[chan]) begin
          live_reg[chan] <= 1'b0;
        end else if (live_reg[chan]) begin
          age_reg[chan] <= age_reg[chan] + 1'b1;
        end
      end
    end
  end

  // Start or drop the pending frame within the wait bound
  a_start_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_start && dec_drop))
  else $error("frame started and dropped together");

  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_start |-> pend_reg && dec_start_set == pend_set_reg && slot_start)
  else $error("start of a frame that is not pending");

  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_drop |-> pend_reg && dec_drop_set == pend_set_reg)
  else $error("drop of a frame that is not pending");

  a_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_reg && wait_reg >= WAIT_MAX |-> dec_start || dec_drop)
  else $error("frame waited past the wait bound");

  // Decode one frame a channel for its full run
  a_channel_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_start |-> !live_reg[chan_now] || ending[chan_now])
  else $error("start on a channel that holds a frame");

  a_channel_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> ending[chan_now] && done_set == chan_set_reg[chan_now])
  else $error("done without a frame at its decode end");

  a_channel_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ending |-> done_valid && ending[chan_now])
  else $error("frame reached its decode end without done");

  a_channel_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> read_live)
  else $error("read of a set that its channel does not hold");

endmodule

bind mgw_sched mgw_sched_chan_chk u_sched_chan_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .time_now     (time_now),
    .fill_done    (fill_done),
    .fill_rec_set (fill_rec_set),
    .dec_start    (dec_start),
    .dec_start_set(dec_start_set),
    .dec_drop     (dec_drop),
    .dec_drop_set (dec_drop_set),
    .rd_valid     (rd_valid),
    .rd_tag       (rd_tag),
    .done_valid   (done_valid),
    .done_set     (done_set)
);
