// Demapper input gearbox

module mgw_dm_in_gear #(
    parameter integer QUARTER_W = 1024,
    parameter integer SLOTS     = 12,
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
    output wire                   room_next,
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
  localparam integer SLOTS_ROOM_N = SLOTS - 4;
  localparam [FILL_W-1:0] SLOTS_ROOM = SLOTS_ROOM_N[FILL_W-1:0];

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
      restart ? {INDEX_W{1'b0}} : (load ? (at_last ? {INDEX_W{1'b0}} : index_reg + 1'b1) : index_reg);
  wire [FILL_W-1:0] old_next = start ? base : old_reg - (load_old ? need : {FILL_W{1'b0}});

  // Predict the next edge's take for each outcome of the beat
  // Every outcome is formed from registers, and the beat's handshake and flush only pick one of
  // the four at the end.
  // Hold a frame's first word one edge when its last quarter arrives at this edge. This keeps
  // the frame latency the same for all three frames of a group, because a word that completes
  // right behind a two-word beat would otherwise start one edge late.
  // The table copies load on the first-word flag alone, which keeps the input ports off their
  // load enables. The flag also rises at edges that load no word (a hold, a flush or a frame's
  // waiting first word), and a copy loaded then is harmless, because stage 0 then takes no word.
  localparam integer OUTCOMES = 4;
  wire [OUTCOMES-1:0] take_case;
  wire [OUTCOMES-1:0] at_last_case;
  wire [OUTCOMES-1:0] head_first_case;
  wire [OUTCOMES-1:0] room_case;
  wire [OUTCOMES*FILL_W-1:0] left_case;
  genvar outcome;
  generate
    for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin : g_outcome
      wire beat = (outcome % 2) == 1;
      wire cut = outcome >= 2;
      wire [FILL_W-1:0] base_then = cut ? old_reg : fill_reg - (take ? need : {FILL_W{1'b0}});
      wire [FILL_W-1:0] fill_then = base_then + (beat ? BEAT_Q : {FILL_W{1'b0}});
      wire restart_then = cut && (old_reg == {FILL_W{1'b0}});
      wire [INDEX_W-1:0] index_then = restart_then ? {INDEX_W{1'b0}} :
          ((take && !cut) ? (at_last ? {INDEX_W{1'b0}} : index_reg + 1'b1) : index_reg);
      wire at_last_then = (index_then == LAST_WORD);
      wire [FILL_W-1:0] need_then = at_last_then ? SHORT_Q : WORD_Q;
      wire key_then = (index_then == {INDEX_W{1'b0}}) || (index_then == KEY1) || (index_then == KEY2);
      wire recent_then = beat && (fill_then < need_then + BEAT_Q);
      wire take_then = advance_next && (fill_then >= need_then) && !(key_then && recent_then);
      wire [FILL_W-1:0] left_then = fill_then - (take_then ? need_then : {FILL_W{1'b0}});
      assign take_case[outcome] = take_then;
      assign at_last_case[outcome] = at_last_then;
      assign head_first_case[outcome] = (index_then == {INDEX_W{1'b0}}) && (fill_then >= WORD_Q);
      assign room_case[outcome] = (left_then <= SLOTS_ROOM);
      assign left_case[outcome*FILL_W+:FILL_W] = left_then;
    end
  endgenerate

  wire [1:0] outcome_pick = {flush, in_valid};
  wire take_next = take_case[outcome_pick];
  wire at_last_next = at_last_case[outcome_pick];
  wire head_first_next = head_first_case[outcome_pick];
  wire [FILL_W-1:0] base_go_next = left_case[outcome_pick*FILL_W+:FILL_W];

  assign room_next  = room_case[outcome_pick];
  assign load_first = load && (index_reg == {INDEX_W{1'b0}});
  assign head_first = head_first_reg;
  assign word_data  = word_reg;
  assign word_valid = valid_reg;
  assign word_first = first_reg;
  assign word_last  = last_reg;
  assign word_young = young_reg;

  // Place the offered beat behind the fill whether or not it is taken
  // Slots past the fill hold nothing, so neither the handshake nor the take of a word reaches the
  // placement. A flush keeps the slots and places the beat at old_reg, and both places come from
  // registers, so the flush is left as the last select of every slot bit.
  // Shift out the word and append the beat
  // Both outcomes are kept as nets of their own, so that synthesis does not fold the flush into
  // the placement.
  reg [SLOTS*QUARTER_W-1:0] slot_go_value;
  reg [SLOTS*QUARTER_W-1:0] slot_cut_value;
  (* keep *) wire [SLOTS*QUARTER_W-1:0] slot_go = slot_go_value;
  (* keep *) wire [SLOTS*QUARTER_W-1:0] slot_cut = slot_cut_value;
  integer slot;
  integer part;
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_go_value[slot*QUARTER_W+:QUARTER_W]  = slot_reg[slot*QUARTER_W+:QUARTER_W];
      slot_cut_value[slot*QUARTER_W+:QUARTER_W] = slot_reg[slot*QUARTER_W+:QUARTER_W];
      if (take && !at_last && slot + 3 < SLOTS) begin
        slot_go_value[slot*QUARTER_W+:QUARTER_W] = slot_reg[(slot+3)*QUARTER_W+:QUARTER_W];
      end else if (take && at_last && slot + 1 < SLOTS) begin
        slot_go_value[slot*QUARTER_W+:QUARTER_W] = slot_reg[(slot+1)*QUARTER_W+:QUARTER_W];
      end
      for (part = 0; part < 4; part = part + 1) begin
        if ({{(32 - FILL_W) {1'b0}}, base_go_reg} + part == slot) begin
          slot_go_value[slot*QUARTER_W+:QUARTER_W] = in_data[part*QUARTER_W+:QUARTER_W];
        end
        if ({{(32 - FILL_W) {1'b0}}, old_reg} + part == slot) begin
          slot_cut_value[slot*QUARTER_W+:QUARTER_W] = in_data[part*QUARTER_W+:QUARTER_W];
        end
      end
    end
  end

  always @* begin
    slot_next = flush ? slot_cut : slot_go;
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
      base_go_reg <= base_go_next;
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
