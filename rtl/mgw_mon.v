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
    input  [                             1:0] ev_half_iter,
    input  [                  `MGW_CNT_W-1:0] ev_half_fails,
    input  [                  `MGW_CNT_W-1:0] ev_half_vetoes,
    input                                     ev_corr_valid,
    input  [                 `MGW_CORR_W-1:0] ev_corr_ones,
    input  [                 `MGW_CORR_W-1:0] ev_corr_zeros,
    input                                     ev_enc_frame,
    input  [                             1:0] ev_enc_framing_err,
    input                                     snapshot,
    output [`MGW_COUNTERS*`MGW_COUNTER_W-1:0] snap_counters,
    output                                    sat_event
);

  localparam COUNTERS = `MGW_COUNTERS;
  localparam COUNT_W = `MGW_COUNTER_W;
  localparam HALF_W = COUNT_W / 2;
  localparam AMOUNT_W = `MGW_CORR_W;
  localparam ITERATIONS = 4;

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

  reg  [COUNTERS*AMOUNT_W-1:0] amount_reg;
  reg  [COUNTERS*AMOUNT_W-1:0] amount_next;
  reg                          snap_take_reg;
  reg                          sat_event_reg;
  wire [         COUNTERS-1:0] first_sat;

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
    if (ev_corr_valid) begin
      amount_next[CNT_CORR_ONES*AMOUNT_W+:AMOUNT_W]  = ev_corr_ones;
      amount_next[CNT_CORR_ZEROS*AMOUNT_W+:AMOUNT_W] = ev_corr_zeros;
    end
    for (iter = 0; iter < ITERATIONS; iter = iter + 1) begin
      if (ev_half_valid && ev_half_iter == iter[1:0]) begin
        amount_next[(CNT_FAIL_ITER+iter)*AMOUNT_W+:`MGW_CNT_W] = ev_half_fails;
        amount_next[(CNT_VETO_ITER+iter)*AMOUNT_W+:`MGW_CNT_W] = ev_half_vetoes;
      end
    end
  end

  // Register increments and the snapshot request. The request is delayed with the
  // increments, so a snapshot leaves out an event of its own cycle and keeps the one before.
  always @(posedge clk) begin
    if (!presetn) begin
      amount_reg <= {COUNTERS * AMOUNT_W{1'b0}};
      snap_take_reg <= 1'b0;
    end else begin
      amount_reg <= amount_next;
      snap_take_reg <= snapshot;
    end
  end

  // Split-carry saturating counters
  genvar i;
  generate
    for (i = 0; i < COUNTERS; i = i + 1) begin : g_counter
      reg  [ HALF_W-1:0] low_reg;
      reg                carry_reg;
      reg  [ HALF_W-1:0] high_reg;
      reg                sat_reg;
      reg  [COUNT_W-1:0] snap_reg;
      wire [   HALF_W:0] low_sum;
      wire [ HALF_W-1:0] high_sum;
      wire               high_full;
      wire               low_full;
      wire               at_max;
      wire               saturated;
      wire [COUNT_W-1:0] value;

      // Add the increment to the low half
      assign low_sum = {1'b0, low_reg} + {{(HALF_W + 1 - AMOUNT_W) {1'b0}}, amount_reg[i*AMOUNT_W+:AMOUNT_W]};

      // Apply last cycle's carry to the high half
      assign high_sum = high_reg + {{(HALF_W - 1) {1'b0}}, carry_reg};

      // Detect a count of 2^48-1 or more, with the carry still pending. A pending carry
      // with the low half full cannot occur, because an increment is far below 2^24.
      assign high_full = &high_reg;
      assign low_full = &low_reg;
      assign at_max = high_full && (carry_reg || low_full);
      assign saturated = sat_reg || at_max;

      assign value = saturated ? {COUNT_W{1'b1}} : {high_sum, low_reg};
      assign first_sat[i] = at_max && !sat_reg;
      assign snap_counters[i*COUNT_W+:COUNT_W] = snap_reg;

      // Count until saturated
      always @(posedge clk) begin
        if (!presetn) begin
          low_reg   <= {HALF_W{1'b0}};
          carry_reg <= 1'b0;
          high_reg  <= {HALF_W{1'b0}};
          sat_reg   <= 1'b0;
        end else if (!sat_reg) begin
          low_reg   <= low_sum[HALF_W-1:0];
          carry_reg <= low_sum[HALF_W];
          high_reg  <= high_sum;
          sat_reg   <= saturated;
        end
      end

      // Capture the snapshot
      always @(posedge clk) begin
        if (!presetn) begin
          snap_reg <= {COUNT_W{1'b0}};
        end else if (snap_take_reg) begin
          snap_reg <= value;
        end
      end
    end
  endgenerate

  // Flag the first saturation of any counter
  always @(posedge clk) begin
    if (!presetn) begin
      sat_event_reg <= 1'b0;
    end else begin
      sat_event_reg <= |first_sat;
    end
  end

  assign sat_event = sat_event_reg;

endmodule
