// Monitor checker

module mgw_mon_chk (
    input                                    clk,
    input                                    presetn,
    input                                    snapshot,
    input [`MGW_COUNTERS*`MGW_COUNTER_W-1:0] snap_counters
);

  localparam COUNTERS = `MGW_COUNTERS;
  localparam COUNT_W = `MGW_COUNTER_W;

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

endmodule

bind mgw_mon mgw_mon_chk u_mon_chk (
    .clk          (clk),
    .presetn      (presetn),
    .snapshot     (snapshot),
    .snap_counters(snap_counters)
);
