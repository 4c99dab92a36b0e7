// Allocator ordering proof harness

`include "mgw_defs.vh"

module mgw_alloc_fv (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fill_start,
    input logic                  fill_abort,
    input logic                  dec_start,
    input logic [`MGW_SET_W-1:0] dec_start_set,
    input logic                  dec_drop,
    input logic [`MGW_SET_W-1:0] dec_drop_set,
    input logic                  eg_launch,
    input logic [`MGW_SET_W-1:0] eg_launch_set,
    input logic                  eg_drain,
    input logic [`MGW_SET_W-1:0] eg_drain_set
);

  localparam int SETS = `MGW_SETS;

  logic [`MGW_SET_W-1:0] fill_set;
  logic fill_free;
  logic [SETS-1:0] st_busy;

  logic started = 1'b0;
  logic [`MGW_SET_W-1:0] ring_count;
  logic [SETS-1:0] held;
  logic [SETS-1:0] busy;
  logic [`MGW_SET_W-1:0] last_set;

  mgw_alloc u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_start   (fill_start),
      .fill_abort   (fill_abort),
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

  always_comb begin
    last_set = fill_set - 1'b1;
    if (!started) assume (!rst_n);
  end

  // Keep events to the protocol
  always_comb begin
    if (started && rst_n) begin
      assume (!fill_start || fill_abort || fill_free);
      assume (!fill_abort || held[last_set]);
      assume (!dec_start || (held[dec_start_set] && !busy[dec_start_set]));
      assume (!dec_drop || held[dec_drop_set]);
      assume (!eg_launch || (held[eg_launch_set] && busy[eg_launch_set]));
      assume (!eg_drain || busy[eg_drain_set]);
    end
  end

  // Count frames handed out, less aborted fills, and follow each set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_count <= '0;
      held <= '0;
      busy <= '0;
    end else begin
      logic [`MGW_SET_W-1:0] count;
      logic [SETS-1:0] next_held;
      logic [SETS-1:0] next_busy;
      count = ring_count;
      next_held = held;
      next_busy = busy;
      if (dec_drop) next_held[dec_drop_set] = 1'b0;
      if (eg_launch) next_held[eg_launch_set] = 1'b0;
      if (fill_abort) begin
        count = count - 1'b1;
        next_held[count] = 1'b0;
      end
      if (fill_start) begin
        next_held[count] = 1'b1;
        count = count + 1'b1;
      end
      if (eg_drain) next_busy[eg_drain_set] = 1'b0;
      if (dec_start) next_busy[dec_start_set] = 1'b1;
      ring_count <= count;
      held <= next_held;
      busy <= next_busy;
    end
  end

  // Sets go out in ring order, a held set is never offered, and the busy flags follow events
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (fill_set == ring_count);
      assert (fill_free == !held[fill_set]);
      assert (st_busy == busy);
    end
  end

endmodule
