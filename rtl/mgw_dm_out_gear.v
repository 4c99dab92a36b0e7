// Demapper output gearbox

module mgw_dm_out_gear #(
    parameter integer CHUNK_W = 384,
    parameter integer SLOTS   = 32
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 start,
    input  wire                 flush,
    input  wire                 wr_en,
    input  wire                 wr_short,
    input  wire                 wr_young,
    input  wire [9*CHUNK_W-1:0] wr_data,
    output wire                 room_full_next,
    output wire                 room_short_next,
    output wire                 emit,
    output wire                 emit_young,
    output wire                 out_valid,
    input  wire                 out_ready,
    output wire [8*CHUNK_W-1:0] out_data
);

  localparam integer FILL_W = $clog2(SLOTS + 10);
  localparam [FILL_W-1:0] BEAT_C = 8;
  localparam [FILL_W-1:0] WORD_C = 9;
  localparam [FILL_W-1:0] SHORT_C = 3;
  localparam integer FULL_ROOM_N = SLOTS - 9;
  localparam integer SHORT_ROOM_N = SLOTS - 3;
  localparam [FILL_W-1:0] FULL_ROOM = FULL_ROOM_N[FILL_W-1:0];
  localparam [FILL_W-1:0] SHORT_ROOM = SHORT_ROOM_N[FILL_W-1:0];

  reg [SLOTS*CHUNK_W-1:0] slot_reg;
  reg [SLOTS*CHUNK_W-1:0] slot_next;
  reg [FILL_W-1:0] fill_reg;
  reg [FILL_W-1:0] old_reg;
  reg out_valid_reg;
  reg [8*CHUNK_W-1:0] out_data_reg;

  // Move a whole beat to the output register when it is free
  // Every group ends with a whole beat, so the first old_reg chunks are whole beats of
  // earlier groups. At a flush only those may leave, and the rest is dropped.
  wire write = wr_en && !(flush && wr_young);
  wire [FILL_W-1:0] written = write ? (wr_short ? SHORT_C : WORD_C) : {FILL_W{1'b0}};
  wire head_old = (old_reg != {FILL_W{1'b0}});
  (* keep *) wire shift = (fill_reg >= BEAT_C) && (!out_valid_reg || out_ready);
  assign emit = shift && (head_old || !flush);
  assign emit_young = emit && !head_old;
  wire [FILL_W-1:0] removed = emit ? BEAT_C : {FILL_W{1'b0}};
  wire [FILL_W-1:0] fill_next = (flush ? old_reg : fill_reg) - removed + written;
  wire [FILL_W-1:0] old_next = start ? fill_next
      : old_reg - (head_old ? removed : {FILL_W{1'b0}}) + (wr_young ? {FILL_W{1'b0}} : written);

  // Place the word's chunks behind the fill whether or not a word is taken
  // Slots past the fill hold nothing, so this keeps the take, the flush and the word's size
  // off the placement of every slot. A shift at a flush that keeps no beat drops the cut
  // group's beat, and the fill then ends at old_reg.
  wire [FILL_W-1:0] base_move = fill_reg - BEAT_C;

  assign room_full_next = (fill_next <= FULL_ROOM);
  assign room_short_next = (fill_next <= SHORT_ROOM);
  assign out_valid = out_valid_reg;
  assign out_data = out_data_reg;

  // Shift out the beat and append the word
  // The shift and both outcomes are kept as nets of their own, so that synthesis leaves the shift
  // as the select of the last multiplexer of every slot bit instead of folding it into the
  // placement.
  reg [SLOTS*CHUNK_W-1:0] slot_stay_value;
  reg [SLOTS*CHUNK_W-1:0] slot_move_value;
  (* keep *) wire [SLOTS*CHUNK_W-1:0] slot_stay = slot_stay_value;
  (* keep *) wire [SLOTS*CHUNK_W-1:0] slot_move = slot_move_value;
  integer slot;
  integer part;
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_stay_value[slot*CHUNK_W+:CHUNK_W] = slot_reg[slot*CHUNK_W+:CHUNK_W];
      slot_move_value[slot*CHUNK_W+:CHUNK_W] = slot_reg[slot*CHUNK_W+:CHUNK_W];
      if (slot + 8 < SLOTS) begin
        slot_move_value[slot*CHUNK_W+:CHUNK_W] = slot_reg[(slot+8)*CHUNK_W+:CHUNK_W];
      end
      for (part = 0; part < 9; part = part + 1) begin
        if ({{(32 - FILL_W) {1'b0}}, fill_reg} + part == slot) begin
          slot_stay_value[slot*CHUNK_W+:CHUNK_W] = wr_data[part*CHUNK_W+:CHUNK_W];
        end
        if ({{(32 - FILL_W) {1'b0}}, base_move} + part == slot) begin
          slot_move_value[slot*CHUNK_W+:CHUNK_W] = wr_data[part*CHUNK_W+:CHUNK_W];
        end
      end
    end
  end

  always @* begin
    slot_next = shift ? slot_move : slot_stay;
  end

  // Update the buffer state
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
      old_reg  <= {FILL_W{1'b0}};
    end else begin
      fill_reg <= fill_next;
      old_reg  <= old_next;
    end
  end

  always @(posedge clk) begin
    slot_reg <= slot_next;
  end

  // Drive the output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (emit) begin
      out_valid_reg <= 1'b1;
    end else if (out_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      out_data_reg <= slot_reg[0+:8*CHUNK_W];
    end
  end

endmodule
