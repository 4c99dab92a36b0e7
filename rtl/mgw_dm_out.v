// Demapper LLR output

`include "mgw_dm_defs.vh"

module mgw_dm_out #(
    parameter HARD = 0
) (
    input  wire                              clk,
    input  wire                              rst_n,
    output wire                              advance,
    input  wire                              word_valid,
    input  wire                              word_first,
    input  wire                              word_last,
    input  wire [ `MGW_DM_RES_W(HARD)-1:0]   results,
    input  wire                              flow_flush,
    output wire                              flow_advance_next,
    output wire                              m_axis_llr_tvalid,
    input  wire                              m_axis_llr_tready,
    output wire [512*(HARD ? 1 : 6)-1:0]     m_axis_llr_tdata,
    output wire [                   0:0]     m_axis_llr_tuser,
    output wire                              m_axis_llr_tlast,
    output wire                              take_valid,
    output wire                              take_last
);

  localparam integer LAT = `MGW_DM_SYM_LAT(HARD);
  localparam integer LLR_W = HARD ? 1 : `MGW_DM_LLR_W;
  localparam integer CHUNK_W = 64 * LLR_W;
  localparam integer BEAT_IDX_W = 7;
  localparam integer LAST_BEAT_N = `MGW_DM_FRAME_BEATS - 1;
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = LAST_BEAT_N[BEAT_IDX_W-1:0];

  // Keep four beats, so that advance never falls at the line rate
  localparam integer SLOTS = 32;

  reg advance_reg;
  reg [LAT:1] valid_tag;
  reg [LAT:1] first_tag;
  reg [LAT:1] last_tag;
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg tuser_reg;
  reg tlast_reg;

  wire room_full_next;
  wire room_short_next;
  wire emit;

  // Take the word leaving the symbol units
  wire [LAT:0] valid_line = {valid_tag, word_valid};
  // The first tag leaving the units is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LAT:0] first_line = {first_tag, word_first};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LAT:0] last_line = {last_tag, word_last};
  wire take = advance_reg && valid_tag[LAT] && !flow_flush;

  // Decide the next advance from the word that will then leave
  wire leave_valid_next = !flow_flush && (advance_reg ? valid_line[LAT-1] : valid_tag[LAT]);
  wire leave_last_next = advance_reg ? last_line[LAT-1] : last_tag[LAT];
  wire advance_next = !leave_valid_next || (leave_last_next ? room_short_next : room_full_next);

  assign advance = advance_reg;
  assign flow_advance_next = advance_next;
  assign take_valid = take;
  assign take_last = last_tag[LAT];
  assign m_axis_llr_tuser = tuser_reg;
  assign m_axis_llr_tlast = tlast_reg;

  // Delay the tags with the symbol units
  always @(posedge clk) begin
    if (!rst_n) begin
      advance_reg <= 1'b1;
      valid_tag <= {LAT{1'b0}};
      first_tag <= {LAT{1'b0}};
      last_tag <= {LAT{1'b0}};
    end else begin
      advance_reg <= advance_next;
      if (flow_flush) begin
        valid_tag <= {LAT{1'b0}};
      end else if (advance_reg) begin
        valid_tag <= valid_line[LAT-1:0];
      end
      if (advance_reg) begin
        first_tag <= first_line[LAT-1:0];
        last_tag <= last_line[LAT-1:0];
      end
    end
  end

  // Regroup the words into beats
  mgw_dm_out_gear #(
      .CHUNK_W(CHUNK_W),
      .SLOTS  (SLOTS)
  ) u_gear (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flow_flush),
      .wr_en          (take),
      .wr_short       (last_tag[LAT]),
      .wr_data        (results[0+:9*CHUNK_W]),
      .room_full_next (room_full_next),
      .room_short_next(room_short_next),
      .emit           (emit),
      .out_valid      (m_axis_llr_tvalid),
      .out_ready      (m_axis_llr_tready),
      .out_data       (m_axis_llr_tdata)
  );

  // Mark the frame edges
  always @(posedge clk) begin
    if (!rst_n || flow_flush) begin
      beat_reg <= {BEAT_IDX_W{1'b0}};
    end else if (emit) begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tuser_reg <= 1'b0;
      tlast_reg <= 1'b0;
    end else if (emit) begin
      tuser_reg <= (beat_reg == {BEAT_IDX_W{1'b0}});
      tlast_reg <= (beat_reg == LAST_BEAT);
    end
  end

endmodule
