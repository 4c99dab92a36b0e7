// Saturating counter bank with snapshot

module mgw_sat_counters #(
    parameter COUNTERS = 4,
    parameter COUNT_W  = 48,
    parameter AMOUNT_W = 8
) (
    input                          clk,
    input                          rst_n,
    input  [COUNTERS*AMOUNT_W-1:0] amount,
    input                          snapshot,
    output [ COUNTERS*COUNT_W-1:0] snap_counters,
    output                         sat_event
);

  localparam HALF_W = COUNT_W / 2;

  reg  [COUNTERS*AMOUNT_W-1:0] amount_reg;
  reg                          snap_take_reg;
  reg                          sat_event_reg;
  wire [         COUNTERS-1:0] first_sat;

  // Register increments and the snapshot request
  // The request is delayed with the increments, so a snapshot leaves out an event of its own
  // cycle and keeps the one before.
  always @(posedge clk) begin
    if (!rst_n) begin
      amount_reg    <= {COUNTERS * AMOUNT_W{1'b0}};
      snap_take_reg <= 1'b0;
    end else begin
      amount_reg    <= amount;
      snap_take_reg <= snapshot;
    end
  end

  // Split-carry counters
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

      // Detect the maximum count with the carry still pending
      // A pending carry with the low half full cannot occur, because an increment is far below
      // half the counter width.
      assign high_full = &high_reg;
      assign low_full = &low_reg;
      assign at_max = high_full && (carry_reg || low_full);
      assign saturated = sat_reg || at_max;

      assign value = saturated ? {COUNT_W{1'b1}} : {high_sum, low_reg};
      assign first_sat[i] = at_max && !sat_reg;
      assign snap_counters[i*COUNT_W+:COUNT_W] = snap_reg;

      // Count until saturated
      always @(posedge clk) begin
        if (!rst_n) begin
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
        if (!rst_n) begin
          snap_reg <= {COUNT_W{1'b0}};
        end else if (snap_take_reg) begin
          snap_reg <= value;
        end
      end
    end
  endgenerate

  // Flag the first saturation of any counter
  always @(posedge clk) begin
    if (!rst_n) begin
      sat_event_reg <= 1'b0;
    end else begin
      sat_event_reg <= |first_sat;
    end
  end

  assign sat_event = sat_event_reg;

endmodule
