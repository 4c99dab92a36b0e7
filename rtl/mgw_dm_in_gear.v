// Demapper input gearbox

module mgw_dm_in_gear #(
    parameter integer QUARTER_W = 1024,
    parameter integer SLOTS     = 16,
    parameter integer WORDS     = 342,
    parameter integer KEY_WORD1 = 114,
    parameter integer KEY_WORD2 = 228
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   flush,
    input  wire                   in_valid,
    input  wire [4*QUARTER_W-1:0] in_data,
    input  wire                   advance,
    input  wire                   advance_next,
    output wire                   room_one_next,
    output wire                   room_two_next,
    output wire                   load_first,
    output wire                   head_first,
    output wire [3*QUARTER_W-1:0] word_data,
    output wire                   word_valid,
    output wire                   word_first,
    output wire                   word_last,
    output wire                   word_young
);

  localparam integer FILL_W = $clog2(SLOTS + 8);
  localparam integer INDEX_W = $clog2(WORDS);
  localparam integer LAST_WORD_N = WORDS - 1;
  localparam [INDEX_W-1:0] LAST_WORD = LAST_WORD_N[INDEX_W-1:0];
  localparam [INDEX_W-1:0] KEY1 = KEY_WORD1[INDEX_W-1:0];
  localparam [INDEX_W-1:0] KEY2 = KEY_WORD2[INDEX_W-1:0];
  localparam [FILL_W-1:0] BEAT_Q = 4;
  localparam [FILL_W-1:0] WORD_Q = 3;
  localparam [FILL_W-1:0] SHORT_Q = 1;
  localparam integer ROOM_ONE_N = SLOTS - 4;
  localparam integer ROOM_TWO_N = SLOTS - 8;
  localparam [FILL_W-1:0] ROOM_ONE = ROOM_ONE_N[FILL_W-1:0];
  localparam [FILL_W-1:0] ROOM_TWO = ROOM_TWO_N[FILL_W-1:0];

  reg [SLOTS*QUARTER_W-1:0] slot_reg;
  reg [SLOTS*QUARTER_W-1:0] slot_next;
  reg [FILL_W-1:0] fill_reg;
  reg [FILL_W-1:0] old_reg;
  reg [INDEX_W-1:0] index_reg;
  reg at_last_reg;
  reg take_reg;
  reg [FILL_W-1:0] base_go_reg;
  reg head_first_reg;
  reg [3*QUARTER_W-1:0] word_reg;
  reg valid_reg;
  reg first_reg;
  reg last_reg;
  reg young_reg;

  // Decide whether the word at the head moves to stage 0
  // The take is predicted at the previous edge from advance_next, so advance must be that value
  // registered, as the output stage drives it.
  wire at_last = at_last_reg;
  wire [FILL_W-1:0] need = at_last ? SHORT_Q : WORD_Q;
  wire take = take_reg;
  wire step = take && !flush;
  wire load = rst_n && step;
  wire [FILL_W-1:0] removed = step ? need : {FILL_W{1'b0}};
  wire load_old = load && (old_reg != {FILL_W{1'b0}});

  // Drop only the cut group at a flush
  // Quarters of earlier groups sit ahead of the current group's, and a group ends with a
  // whole word, so keeping the first old_reg quarters keeps every earlier group whole.
  wire [FILL_W-1:0] base = flush ? old_reg : fill_reg - removed;
  wire [FILL_W-1:0] fill_next = base + (in_valid ? BEAT_Q : {FILL_W{1'b0}});
  wire restart = flush && (old_reg == {FILL_W{1'b0}});
  wire [INDEX_W-1:0] index_next =
      restart ? {INDEX_W{1'b0}} : (step ? (at_last ? {INDEX_W{1'b0}} : index_reg + 1'b1) : index_reg);
  wire [FILL_W-1:0] old_next = start ? base : old_reg - (load_old ? need : {FILL_W{1'b0}});

  // Predict the next edge's take
  // Hold a frame's first word one edge when its last quarter arrives at this edge. This keeps
  // the frame latency the same for all three frames of a group, because a word that completes
  // right behind a two-word beat would otherwise start one edge late.
  // The table copies load on the first-word flag alone, so the flag also rises at edges that
  // load no word (a hold, a flush or a frame's waiting first word). A copy loaded then is
  // harmless, because stage 0 then takes no word.
  wire at_last_next = (index_next == LAST_WORD);
  wire [FILL_W-1:0] need_next = at_last_next ? SHORT_Q : WORD_Q;
  wire key_next = (index_next == {INDEX_W{1'b0}}) || (index_next == KEY1) || (index_next == KEY2);
  wire recent_next = in_valid && (fill_next < need_next + BEAT_Q);
  wire take_next = advance_next && (fill_next >= need_next) && !(key_next && recent_next);
  wire [FILL_W-1:0] left_next = fill_next - (take_next ? need_next : {FILL_W{1'b0}});
  wire head_first_next = (index_next == {INDEX_W{1'b0}}) && (fill_next >= WORD_Q);

  // Work out the room for each outcome of the beat and of advance_next
  // Both arrive late, in_valid from presetn through the table-ready flag and advance_next from
  // m_axis_llr_tready, so the room of each outcome is found ahead and they only select it.
  wire [FILL_W-1:0] fill_idle = base;
  wire [FILL_W-1:0] fill_beat = base + BEAT_Q;
  wire take_idle = (fill_idle >= need_next);
  wire take_beat = (fill_beat >= need_next) && !(key_next && (fill_beat < need_next + BEAT_Q));
  wire [FILL_W-1:0] left_idle = fill_idle - (take_idle ? need_next : {FILL_W{1'b0}});
  wire [FILL_W-1:0] left_beat = fill_beat - (take_beat ? need_next : {FILL_W{1'b0}});

  wire [3:0] room_one_outcome = {
    left_beat <= ROOM_ONE, fill_beat <= ROOM_ONE, left_idle <= ROOM_ONE, fill_idle <= ROOM_ONE
  };
  wire [3:0] room_two_outcome = {
    left_beat <= ROOM_TWO, fill_beat <= ROOM_TWO, left_idle <= ROOM_TWO, fill_idle <= ROOM_TWO
  };

  assign room_one_next = room_one_outcome[{in_valid, advance_next}];
  assign room_two_next = room_two_outcome[{in_valid, advance_next}];
  assign load_first = load && (index_reg == {INDEX_W{1'b0}});
  assign head_first = head_first_reg;
  assign word_data = word_reg;
  assign word_valid = valid_reg;
  assign word_first = first_reg;
  assign word_last = last_reg;
  assign word_young = young_reg;

  // Shift out the word and place the beat behind the fill whether or not it is taken
  // Slots past the fill hold nothing, so neither the beat's valid nor the take of a word reaches
  // the placement. A flush keeps the slots and places the beat at old_reg.
  wire [FILL_W-1:0] place = flush ? old_reg : base_go_reg;
  integer slot;
  integer part;
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_next[slot*QUARTER_W+:QUARTER_W] = slot_reg[slot*QUARTER_W+:QUARTER_W];
      if (step && !at_last && slot + 3 < SLOTS) begin
        slot_next[slot*QUARTER_W+:QUARTER_W] = slot_reg[(slot+3)*QUARTER_W+:QUARTER_W];
      end else if (step && at_last && slot + 1 < SLOTS) begin
        slot_next[slot*QUARTER_W+:QUARTER_W] = slot_reg[(slot+1)*QUARTER_W+:QUARTER_W];
      end
      for (part = 0; part < 4; part = part + 1) begin
        if ({{(32 - FILL_W) {1'b0}}, place} + part == slot) begin
          slot_next[slot*QUARTER_W+:QUARTER_W] = in_data[part*QUARTER_W+:QUARTER_W];
        end
      end
    end
  end

  // Update the buffer state
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
      old_reg <= {FILL_W{1'b0}};
      index_reg <= {INDEX_W{1'b0}};
      at_last_reg <= 1'b0;
      take_reg <= 1'b0;
      base_go_reg <= {FILL_W{1'b0}};
      head_first_reg <= 1'b0;
    end else begin
      fill_reg <= fill_next;
      old_reg <= old_next;
      index_reg <= index_next;
      at_last_reg <= at_last_next;
      take_reg <= take_next;
      base_go_reg <= left_next;
      head_first_reg <= head_first_next;
    end
  end

  always @(posedge clk) begin
    slot_reg <= slot_next;
  end

  // Load stage 0
  // A word loaded at a group start belongs to an earlier group, so it is never young.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      first_reg <= 1'b0;
      last_reg  <= 1'b0;
      young_reg <= 1'b0;
    end else if (advance) begin
      valid_reg <= load;
      first_reg <= load_first;
      last_reg  <= load && at_last;
      young_reg <= load && !load_old && !start;
    end else begin
      if (flush && young_reg) begin
        valid_reg <= 1'b0;
      end
      if (start) begin
        young_reg <= 1'b0;
      end
    end
  end

  // Load the word data on every take, because stage 0 is not valid after one that loads no word
  always @(posedge clk) begin
    if (take) begin
      word_reg <= at_last ? {{(2 * QUARTER_W) {1'b0}}, slot_reg[0+:QUARTER_W]}
                          : slot_reg[0+:3*QUARTER_W];
    end
  end

endmodule
