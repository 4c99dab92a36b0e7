// Scheduler start and channel checker

`include "mgw_defs.vh"

module mgw_sched_chan_chk #(
    parameter int WAIT_W = 6
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  dec_start,
    input logic [`MGW_SET_W-1:0]                 dec_start_set,
    input logic                                  dec_drop,
    input logic [`MGW_SET_W-1:0]                 dec_drop_set,
    input logic                                  rd_valid,
    input logic [`MGW_TAG_W-1:0]                 rd_tag,
    input logic                                  done_valid,
    input logic [`MGW_SET_W-1:0]                 done_set,
    input logic                                  chan_now,
    input logic                                  slot_start,
    input logic                                  pend,
    input logic [`MGW_SET_W-1:0]                 pend_set,
    input logic                                  pend_ready,
    input logic [    WAIT_W-1:0]                 wait_count,
    input logic [           1:0]                 live,
    input logic [           1:0][`MGW_SET_W-1:0] chan_set,
    input logic [           1:0]                 ending
);

  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(`MGW_WAIT_MAX);

  // Match each read to its channel frame
  logic read_chan;
  logic read_live;

  always_comb begin
    read_chan = rd_tag[`MGW_TAG_CHAN];
    read_live = (live[read_chan] && rd_tag[`MGW_TAG_SET] == chan_set[read_chan]) ||
        (dec_start && chan_now == read_chan && rd_tag[`MGW_TAG_SET] == dec_start_set);
  end

  // Start or drop the pending frame within the wait bound
  a_start_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(dec_start && dec_drop))
  else $error("frame started and dropped together");

  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && dec_start |-> pend && dec_start_set == pend_set && slot_start)
  else $error("start of a frame that is not pending");

  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && dec_drop |-> pend && dec_drop_set == pend_set)
  else $error("drop of a frame that is not pending");

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (dec_start || dec_drop) |-> pend_ready && slot_start)
  else $error("start or drop before the frame's decode-start window");

  a_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pend && wait_count >= WAIT_MAX |-> dec_start || dec_drop)
  else $error("frame waited past the wait bound");

  // Decode one frame a channel for its full run
  a_channel_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && dec_start |-> !live[chan_now] || ending[chan_now])
  else $error("start on a channel that holds a frame");

  a_channel_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_valid |-> ending[chan_now] && done_set == chan_set[chan_now])
  else $error("done without a frame at its decode end");

  a_channel_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && |ending |-> done_valid && ending[chan_now])
  else $error("frame reached its decode end without done");

  a_channel_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_valid |-> read_live)
  else $error("read of a set that its channel does not hold");

endmodule
