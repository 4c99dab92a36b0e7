// Event counters
`include "mgw_defs.vh"

module mgw_mon (
    input                                     clk,
    input                                     presetn,
    input                                     ev_frame_in,
    input                                     ev_drop_sof,
    input                                     ev_drop_decode,
    input  [                             1:0] ev_framing_err,
    input                                     ev_frame_out,
    input                                     ev_uncorrectable,
    input                                     ev_half_valid,
    input  [                 `MGW_ITER_W-1:0] ev_half_iter,
    input  [                  `MGW_CNT_W-1:0] ev_half_fails,
    input  [                  `MGW_CNT_W-1:0] ev_half_vetoes,
    input                                     ev_corr_valid,
    input  [                 `MGW_CORR_W-1:0] ev_corr_ones,
    input  [                 `MGW_CORR_W-1:0] ev_corr_zeros,
    input                                     ev_enc_frame,
    input  [                             1:0] ev_enc_framing_err,
    input                                     ev_chain_break,
    input                                     ev_drop_egress,
    input                                     snapshot,
    output [`MGW_COUNTERS*`MGW_COUNTER_W-1:0] snap_counters,
    output                                    sat_event
);

  localparam COUNTERS = `MGW_COUNTERS;
  localparam COUNT_W = `MGW_COUNTER_W;
  localparam AMOUNT_W = `MGW_CORR_W;
  localparam ITERATIONS = `MGW_ITERS_MAX_6;
  localparam ITER_W = `MGW_ITER_W;

  // Counter indexes
  localparam CNT_FRAMES_IN = 0;
  localparam CNT_DROP_SOF = 1;
  localparam CNT_DROP_DECODE = 2;
  localparam CNT_FRAMING_ERR = 3;
  localparam CNT_FRAMES_OUT = 4;
  localparam CNT_UNCORRECTABLE = 5;
  localparam CNT_CORR_ONES = 6;
  localparam CNT_CORR_ZEROS = 7;
  localparam CNT_FAIL_ITER = 8;
  localparam CNT_VETO_ITER = 12;
  localparam CNT_ENC_FRAMES = 16;
  localparam CNT_ENC_FRAMING_ERR = 17;
  localparam CNT_FAIL_ITER5 = 18;
  localparam CNT_VETO_ITER5 = 20;
  localparam CNT_CHAIN_BREAKS = 22;
  localparam CNT_DROP_EGRESS = 23;
  localparam ITERS_LOW = 4;

  reg [COUNTERS*AMOUNT_W-1:0] amount_next;

  // Place iterations 5 and 6 after the encoder counters
  function integer iter_index;
    input integer base_low;
    input integer base_high;
    input integer iter;
    begin
      if (iter < ITERS_LOW) iter_index = base_low + iter;
      else iter_index = base_high + iter - ITERS_LOW;
    end
  endfunction

  // Route events to counter increments
  always @(*) begin : route_events
    integer iter;
    amount_next = {COUNTERS * AMOUNT_W{1'b0}};
    amount_next[CNT_FRAMES_IN*AMOUNT_W] = ev_frame_in;
    amount_next[CNT_DROP_SOF*AMOUNT_W] = ev_drop_sof;
    amount_next[CNT_DROP_DECODE*AMOUNT_W] = ev_drop_decode;
    amount_next[CNT_FRAMING_ERR*AMOUNT_W+:2] = ev_framing_err;
    amount_next[CNT_FRAMES_OUT*AMOUNT_W] = ev_frame_out;
    amount_next[CNT_UNCORRECTABLE*AMOUNT_W] = ev_uncorrectable;
    amount_next[CNT_ENC_FRAMES*AMOUNT_W] = ev_enc_frame;
    amount_next[CNT_ENC_FRAMING_ERR*AMOUNT_W+:2] = ev_enc_framing_err;
    amount_next[CNT_CHAIN_BREAKS*AMOUNT_W] = ev_chain_break;
    amount_next[CNT_DROP_EGRESS*AMOUNT_W] = ev_drop_egress;
    if (ev_corr_valid) begin
      amount_next[CNT_CORR_ONES*AMOUNT_W+:AMOUNT_W]  = ev_corr_ones;
      amount_next[CNT_CORR_ZEROS*AMOUNT_W+:AMOUNT_W] = ev_corr_zeros;
    end
    for (iter = 0; iter < ITERATIONS; iter = iter + 1) begin
      if (ev_half_valid && ev_half_iter == iter[ITER_W-1:0]) begin
        amount_next[iter_index(CNT_FAIL_ITER, CNT_FAIL_ITER5, iter)*AMOUNT_W+:`MGW_CNT_W] =
            ev_half_fails;
        amount_next[iter_index(CNT_VETO_ITER, CNT_VETO_ITER5, iter)*AMOUNT_W+:`MGW_CNT_W] =
            ev_half_vetoes;
      end
    end
  end

  // Count, saturate and snapshot
  mgw_sat_counters #(
      .COUNTERS(COUNTERS),
      .COUNT_W (COUNT_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_counters (
      .clk          (clk),
      .rst_n        (presetn),
      .amount       (amount_next),
      .snapshot     (snapshot),
      .snap_counters(snap_counters),
      .sat_event    (sat_event)
  );

endmodule
