// Demapper LLR output

`include "mgw_dm_defs.vh"

module mgw_dm_out #(
    parameter HARD = 0
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    output wire                                  advance,
    input  wire                                  word_valid,
    input  wire                                  word_first,
    input  wire                                  word_last,
    input  wire                                  word_young,
    input  wire [       `MGW_DM_RES_W(HARD)-1:0] results,
    input  wire [`MGW_DM_UNITS*`MGW_DM_BITS-1:0] sats,
    input  wire                                  flow_start,
    input  wire                                  flow_flush,
    output wire                                  flow_advance_next,
    input  wire                                  act_stair,
    output wire                                  m_axis_llr_tvalid,
    input  wire                                  m_axis_llr_tready,
    output wire [        512*(HARD ? 1 : 6)-1:0] m_axis_llr_tdata,
    output wire [                           0:0] m_axis_llr_tuser,
    output wire                                  m_axis_llr_tlast,
    output wire [       `MGW_DM_SAT_COUNT_W-1:0] sat_count
);

  localparam integer LAT = `MGW_DM_SYM_LAT(HARD);
  localparam integer LLR_W = HARD ? 1 : `MGW_DM_LLR_W;
  localparam integer CHUNK_W = 64 * LLR_W;
  localparam integer BEAT_IDX_W = 7;
  localparam integer LAST_BEAT_N = `MGW_DM_FRAME_BEATS - 1;
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = LAST_BEAT_N[BEAT_IDX_W-1:0];
  localparam integer BLOCK_IDX_W = 5;
  localparam integer LAST_BLOCK_BEAT_N = `MGW_DM_BLOCK_BEATS - 1;
  localparam [BLOCK_IDX_W-1:0] LAST_BLOCK_BEAT = LAST_BLOCK_BEAT_N[BLOCK_IDX_W-1:0];
  localparam integer SAT_W = `MGW_DM_UNITS * `MGW_DM_BITS;
  localparam integer SHORT_SAT_W = `MGW_DM_LAST_SYMS * `MGW_DM_BITS;
  localparam integer COUNT_W = `MGW_DM_SAT_COUNT_W;

  // Keep four beats, so that advance never falls at the line rate
  localparam integer SLOTS = 32;

  reg advance_reg;
  reg [LAT:1] valid_tag;
  // The first tag leaving the units is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LAT:1] first_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LAT:1] last_tag;
  reg [LAT:1] young_tag;
  reg [LAT:1] valid_next;
  reg [LAT:1] first_next;
  reg [LAT:1] last_next;
  reg [LAT:1] young_next;
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg cut_out_reg;
  reg started_reg;
  reg next_stair_reg;
  reg stair_reg;
  reg tuser_reg;
  reg tlast_reg;
  reg [SAT_W-1:0] sat_bits_reg;
  reg [COUNT_W-1:0] sat_count_reg;

  wire room_full_next;
  wire room_short_next;
  wire emit;
  wire emit_young;
  wire [COUNT_W-1:0] sat_sum;

  // Take the word leaving the symbol units unless a flush drops it
  wire [LAT-1:0] valid_line = {valid_tag[LAT-1:1], word_valid};
  wire [LAT-1:0] first_line = {first_tag[LAT-1:1], word_first};
  wire [LAT-1:0] last_line = {last_tag[LAT-1:1], word_last};
  wire [LAT-1:0] young_line = {young_tag[LAT-1:1], word_young};
  wire take = advance_reg && valid_tag[LAT] && !(flow_flush && young_tag[LAT]);

  // Shift the tags with the units, drop the cut group's words and age them at a group start
  always @* begin
    if (advance_reg) begin
      valid_next = valid_line;
      first_next = first_line;
      last_next  = last_line;
      young_next = young_line;
    end else begin
      valid_next = valid_tag;
      first_next = first_tag;
      last_next  = last_tag;
      young_next = young_tag;
    end
    if (flow_flush) begin
      valid_next = valid_next & ~young_next;
    end
    if (flow_start) begin
      young_next = {LAT{1'b0}};
    end
  end

  // Decide the next advance from the word that will then leave
  wire advance_next = !valid_next[LAT] || (last_next[LAT] ? room_short_next : room_full_next);

  assign advance = advance_reg;
  assign flow_advance_next = advance_next;
  assign m_axis_llr_tuser = tuser_reg;
  assign m_axis_llr_tlast = tlast_reg;
  assign sat_count = sat_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      advance_reg <= 1'b1;
      valid_tag <= {LAT{1'b0}};
      first_tag <= {LAT{1'b0}};
      last_tag <= {LAT{1'b0}};
      young_tag <= {LAT{1'b0}};
    end else begin
      advance_reg <= advance_next;
      valid_tag <= valid_next;
      first_tag <= first_next;
      last_tag <= last_next;
      young_tag <= young_next;
    end
  end

  // Regroup the words into beats
  mgw_dm_out_gear #(
      .CHUNK_W(CHUNK_W),
      .SLOTS  (SLOTS)
  ) u_gear (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (flow_start),
      .flush          (flow_flush),
      .wr_en          (take),
      .wr_short       (last_tag[LAT]),
      .wr_young       (young_tag[LAT]),
      .wr_data        (results[0+:9*CHUNK_W]),
      .room_full_next (room_full_next),
      .room_short_next(room_short_next),
      .emit           (emit),
      .emit_young     (emit_young),
      .out_valid      (m_axis_llr_tvalid),
      .out_ready      (m_axis_llr_tready),
      .out_data       (m_axis_llr_tdata)
  );

  // Mark the frame edges
  // Restart the frame count at a flush only when the cut group has sent a beat, because
  // beats of the group before it may still be on their way.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {BEAT_IDX_W{1'b0}};
      cut_out_reg <= 1'b0;
    end else begin
      if (flow_flush && cut_out_reg) begin
        beat_reg <= {BEAT_IDX_W{1'b0}};
      end else if (emit) begin
        beat_reg <= beat_reg + 1'b1;
      end
      if (flow_start) begin
        cut_out_reg <= 1'b0;
      end else if (emit_young) begin
        cut_out_reg <= 1'b1;
      end
    end
  end

  // Take each group's framing as its table is applied, and use it from the group's first beat
  // The applied field changes at the edge that ends the group start, so it is read one cycle
  // later. Frames of either framing start at multiples of 128 beats, and a group's frames 1 and 2
  // start long after the group's first beat, so the group's own framing is still waiting there.
  wire frame_start = (beat_reg == {BEAT_IDX_W{1'b0}});
  wire beat_stair = frame_start ? next_stair_reg : stair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      next_stair_reg <= 1'b0;
      stair_reg <= 1'b0;
    end else begin
      started_reg <= flow_start;
      if (started_reg) begin
        next_stair_reg <= act_stair;
      end
      if (emit) begin
        stair_reg <= beat_stair;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tuser_reg <= 1'b0;
      tlast_reg <= 1'b0;
    end else if (emit) begin
      tuser_reg <= beat_stair ? (beat_reg[BLOCK_IDX_W-1:0] == {BLOCK_IDX_W{1'b0}}) : frame_start;
      tlast_reg <= beat_stair ? (beat_reg[BLOCK_IDX_W-1:0] == LAST_BLOCK_BEAT) :
          (beat_reg == LAST_BEAT);
    end
  end

  // Count saturated LLRs of the real symbols of each word taken
  // Register the masked flags and the sum, to keep the 576-input count off the output path.
  always @(posedge clk) begin
    if (!rst_n || !take) begin
      sat_bits_reg <= {SAT_W{1'b0}};
    end else if (last_tag[LAT]) begin
      sat_bits_reg <= {{(SAT_W - SHORT_SAT_W) {1'b0}}, sats[0+:SHORT_SAT_W]};
    end else begin
      sat_bits_reg <= sats;
    end
  end

  mgw_popcount #(
      .WIDTH(SAT_W),
      .OUT_W(COUNT_W)
  ) u_sat_sum (
      .in_bits  (sat_bits_reg),
      .out_count(sat_sum)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_count_reg <= {COUNT_W{1'b0}};
    end else begin
      sat_count_reg <= sat_sum;
    end
  end

endmodule
