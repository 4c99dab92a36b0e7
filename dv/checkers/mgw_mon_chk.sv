// Monitor checker

`include "mgw_defs.vh"

module mgw_mon_chk #(
    parameter int AMOUNT_W = `MGW_CORR_W
) (
    input                                    clk,
    input                                    presetn,
    input                                    snapshot,
    input [`MGW_COUNTERS*`MGW_COUNTER_W-1:0] snap_counters,
    input                                    ev_half_valid,
    input [                 `MGW_ITER_W-1:0] ev_half_iter,
    input [                  `MGW_CNT_W-1:0] ev_half_fails,
    input [                  `MGW_CNT_W-1:0] ev_half_vetoes,
    input                                    ev_chain_break,
    input                                    ev_drop_egress,
    input [      `MGW_COUNTERS*AMOUNT_W-1:0] amount_next
);

  localparam COUNTERS = `MGW_COUNTERS;
  localparam COUNT_W = `MGW_COUNTER_W;
  localparam ITERATIONS = 6;

  // Counters of failed and vetoed codewords, by iteration index 0 to 5
  localparam int FAIL_COUNTER[ITERATIONS] = '{8, 9, 10, 11, 18, 19};
  localparam int VETO_COUNTER[ITERATIONS] = '{12, 13, 14, 15, 20, 21};
  localparam int CHAIN_BREAKS = 22;
  localparam int DROP_EGRESS = 23;

  // Staircase events reach counters 22 and 23 as single counts
  a_chain_break_routed :
  assert property (@(posedge clk) disable iff (!presetn)
      amount_next[CHAIN_BREAKS*AMOUNT_W+:AMOUNT_W] == AMOUNT_W'(ev_chain_break))
  else $error("chain break does not reach counter %0d", CHAIN_BREAKS);

  a_drop_egress_routed :
  assert property (@(posedge clk) disable iff (!presetn)
      amount_next[DROP_EGRESS*AMOUNT_W+:AMOUNT_W] == AMOUNT_W'(ev_drop_egress))
  else $error("egress drop does not reach counter %0d", DROP_EGRESS);

  // Snapshot registers move only for a snapshot or a reset
  a_snap_on_request :
  assert property (@(posedge clk) disable iff (!presetn) presetn && $past(
      presetn
  ) && $changed(
      snap_counters
  ) |-> $past(
      snapshot, 2
  ) || !$past(
      presetn
  ))
  else $error("snapshot registers changed without a request");

  // Counts never fall between resets
  genvar i;
  generate
    for (i = 0; i < COUNTERS; i = i + 1) begin : g_counter
      a_snap_rises :
      assert property (@(posedge clk) disable iff (!presetn) presetn && $past(
          presetn
      ) && $past(
          presetn
      ) |-> snap_counters[i*COUNT_W+:COUNT_W] >= $past(
          snap_counters[i*COUNT_W+:COUNT_W]
      ))
      else $error("snapshot of counter %0d fell", i);
    end
  endgenerate

  // Half-iteration reports name an iteration of the six-iteration mode at most
  a_half_iter_range :
  assert property (@(posedge clk) disable iff (!presetn)
      ev_half_valid |-> ev_half_iter < ITERATIONS)
  else $error("half-iteration report of iteration index %0d", ev_half_iter);

  // Each report reaches the fail and veto counters of its own iteration only
  genvar iter;
  generate
    for (iter = 0; iter < ITERATIONS; iter = iter + 1) begin : g_iter
      wire hit = ev_half_valid && ev_half_iter == iter;
      wire [AMOUNT_W-1:0] fail_amount = amount_next[FAIL_COUNTER[iter]*AMOUNT_W+:AMOUNT_W];
      wire [AMOUNT_W-1:0] veto_amount = amount_next[VETO_COUNTER[iter]*AMOUNT_W+:AMOUNT_W];

      a_fail_routed :
      assert property (@(posedge clk) disable iff (!presetn)
          fail_amount == (hit ? AMOUNT_W'(ev_half_fails) : '0))
      else $error("fails of iteration %0d reach counter %0d wrongly", iter + 1, FAIL_COUNTER[iter]);

      a_veto_routed :
      assert property (@(posedge clk) disable iff (!presetn)
          veto_amount == (hit ? AMOUNT_W'(ev_half_vetoes) : '0))
      else
        $error("vetoes of iteration %0d reach counter %0d wrongly", iter + 1, VETO_COUNTER[iter]);
    end
  endgenerate

endmodule

bind mgw_mon mgw_mon_chk #(
    .AMOUNT_W(AMOUNT_W)
) u_mon_chk (
    .clk           (clk),
    .presetn       (presetn),
    .snapshot      (snapshot),
    .snap_counters (snap_counters),
    .ev_half_valid (ev_half_valid),
    .ev_half_iter  (ev_half_iter),
    .ev_half_fails (ev_half_fails),
    .ev_half_vetoes(ev_half_vetoes),
    .ev_chain_break(ev_chain_break),
    .ev_drop_egress(ev_drop_egress),
    .amount_next   (amount_next)
);
