// Demapper symbol input

`include "mgw_dm_defs.vh"

module mgw_dm_in (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_axis_sym_tvalid,
    output wire                      s_axis_sym_tready,
    input  wire [`MGW_DM_BEAT_W-1:0] s_axis_sym_tdata,
    input  wire [               0:0] s_axis_sym_tuser,
    input  wire                      table_ready,
    output wire                      group_start,
    output wire                      group_resync,
    output wire                      group_discard,
    input  wire                      advance,
    output wire [`MGW_DM_WORD_W-1:0] word_data,
    output wire                      word_valid,
    output wire                      word_first,
    output wire                      word_last,
    output wire                      word_head_first,
    output wire                      word_young,
    output wire                      flow_start,
    output wire                      flow_flush,
    input  wire                      flow_advance_next
);

  localparam integer BEAT_W = `MGW_DM_BEAT_W;
  localparam integer QUARTER_W = `MGW_DM_LAST_SYMS * `MGW_DM_SYM_W;
  localparam integer POS_W = `MGW_DM_BEAT_IDX_W;

  // Keep four beats, so that a beat can be taken in every line-rate cycle with one more on its way
  localparam integer SLOTS = 16;

  reg port_ready_reg;
  reg head_offered_reg;
  reg head_ready_reg;
  reg head_mark_reg;
  reg [BEAT_W-1:0] head_data_reg;

  reg synced_reg;
  reg demap_reg;
  reg [POS_W-1:0] pos_reg;

  wire room_one_next;
  wire room_two_next;

  // The first-word load is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire load_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the port
  // Every beat taken at the port enters the gearbox from the head register in the next cycle, so
  // the ready promises room for it and for the beat that may already be in the head. It looks
  // two beats ahead while it is high and one beat ahead after a cycle in which it was low.
  wire head_valid = head_offered_reg && head_ready_reg;

  assign s_axis_sym_tready = port_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_ready_reg   <= 1'b0;
      head_offered_reg <= 1'b0;
      head_ready_reg   <= 1'b0;
    end else begin
      port_ready_reg   <= port_ready_reg ? room_two_next : room_one_next;
      head_offered_reg <= s_axis_sym_tvalid;
      head_ready_reg   <= port_ready_reg;
    end
  end

  always @(posedge clk) begin
    head_mark_reg <= s_axis_sym_tuser[0];
    head_data_reg <= s_axis_sym_tdata;
  end

  // Classify the head beat
  // The events need no reset term, because a beat taken at the edge that samples the reset never
  // reaches the head, and one taken earlier belongs to the stream before the reset.
  wire offer = head_valid;
  wire marked = head_mark_reg;
  wire at_start = (pos_reg == {POS_W{1'b0}});
  wire opens = offer && (synced_reg ? (at_start || marked) : marked);
  wire cuts = offer && synced_reg && marked && !at_start;
  wire keep = offer && (opens ? table_ready : (synced_reg && demap_reg));

  assign group_start = opens;
  assign group_resync = cuts;
  assign group_discard = opens && !table_ready;
  assign flow_start = opens;
  assign flow_flush = cuts;

  // Follow the group position
  always @(posedge clk) begin
    if (!rst_n) begin
      synced_reg <= 1'b0;
      demap_reg <= 1'b0;
      pos_reg <= {POS_W{1'b0}};
    end else begin
      if (opens) begin
        synced_reg <= 1'b1;
        demap_reg <= table_ready;
        pos_reg <= {{(POS_W - 1) {1'b0}}, 1'b1};
      end else if (offer && synced_reg) begin
        pos_reg <= pos_reg + 1'b1;
      end
    end
  end

  // Cut the kept beats into words
  // Words 114 and 228 complete the first LLR beats of frames 1 and 2.
  mgw_dm_in_gear #(
      .QUARTER_W(QUARTER_W),
      .SLOTS    (SLOTS),
      .WORDS    (`MGW_DM_WORDS_GROUP),
      .KEY_WORD1(114),
      .KEY_WORD2(228)
  ) u_gear (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (opens),
      .flush        (cuts),
      .in_valid     (keep),
      .in_data      (head_data_reg),
      .advance      (advance),
      .advance_next (flow_advance_next),
      .room_one_next(room_one_next),
      .room_two_next(room_two_next),
      .load_first   (load_first),
      .head_first   (word_head_first),
      .word_data    (word_data),
      .word_valid   (word_valid),
      .word_first   (word_first),
      .word_last    (word_last),
      .word_young   (word_young)
  );

endmodule
