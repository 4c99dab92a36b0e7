// Staircase block egress

`include "mgw_defs.vh"

module mgw_eg_stair (
    input                            clk,
    input                            rst_n,
    input  [       `MGW_STAMP_W-1:0] time_now,
    input                            copy_valid,
    input  [    `MGW_SC_BLOCK_W-1:0] copy_block,
    input  [         `MGW_SEQ_W-1:0] copy_seq,
    input  [       `MGW_STAMP_W-1:0] copy_stamp,
    input  [                    3:0] copy_decodes,
    input                            copy_chain_start,
    input                            copy_chain_end,
    input                            copy_status_valid,
    input  [         `MGW_CNT_W-1:0] copy_fails,
    input                            copy_forced,
    output                           rd_valid,
    output [         `MGW_SET_W-1:0] rd_set,
    output [                    3:0] rd_stripe,
    output                           rd_half,
    output                           rd_returns,
    input  [`MGW_STRIPES*`MGW_N-1:0] rd_rows,
    input                            out_free,
    input                            out_done,
    output                           active,
    output                           load,
    output [        `MGW_INFO_W-1:0] load_data,
    output [  `MGW_INFO_TUSER_W-1:0] load_user,
    output                           load_last,
    output                           load_uncorrectable,
    output                           drop
);

  localparam integer N = `MGW_N;
  localparam integer TILE = `MGW_TILE;
  localparam integer TILES = `MGW_SC_TILES;
  localparam integer INFO = `MGW_SC_INFO;
  localparam integer ROWS_BEAT = `MGW_SC_ROWS_BEAT;
  localparam integer HALF_W = TILES * TILE;
  localparam integer TILE_W = TILE * TILE;
  localparam integer STORE_W = TILES * TILE_W;
  localparam integer STORE_DEPTH = `MGW_SC_STORE_SLOTS * TILES;
  localparam integer BUFFER_W = TILE * INFO;
  localparam integer BEAT_INFO_W = ROWS_BEAT * INFO;
  localparam integer SLOTS = `MGW_SC_STORE_SLOTS;
  localparam integer SLOT_W = 3;
  localparam integer ROW_W = 3;
  localparam integer PHASE_W = 5;
  localparam integer BEAT_W = 5;
  localparam integer WAIT_W = 3;

  // Copy phases, counted from copy_valid in C_j - 3
  localparam integer COPY_LEAD = 3;
  localparam integer READ_FIRST = COPY_LEAD - `MGW_FB_REQ_LEAD;
  localparam integer RETURN_FIRST = READ_FIRST + `MGW_EG_RD_LAT;
  localparam integer ROTATE_FIRST = RETURN_FIRST + 1;
  localparam integer TILE_FIRST = RETURN_FIRST + 2;
  localparam integer SPAN = `MGW_SC_COPY_SPACE * (TILES - 1);
  localparam integer READ_LAST = READ_FIRST + SPAN;
  localparam integer RETURN_LAST = RETURN_FIRST + SPAN;
  localparam integer TILE_LAST = TILE_FIRST + SPAN;
  localparam integer LAST_PHASE = TILE_LAST + 3;
  localparam [PHASE_W-1:0] DECIDE = COPY_LEAD[PHASE_W-1:0];
  localparam [PHASE_W-1:0] READ_START = READ_FIRST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] READ_END = READ_LAST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] RETURN_START = RETURN_FIRST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] RETURN_END = RETURN_LAST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] TILE_START = TILE_FIRST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] TILE_END = TILE_LAST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] FINISH = LAST_PHASE[PHASE_W-1:0];
  localparam [ROW_W-1:0] READ_PAIR = READ_FIRST[ROW_W:1];
  localparam [ROW_W-1:0] ROTATE_PAIR = ROTATE_FIRST[ROW_W:1];
  localparam [ROW_W-1:0] TILE_PAIR = TILE_FIRST[ROW_W:1];

  localparam integer LAUNCH_N = `MGW_SC_LAUNCH;
  localparam integer LAST_BEAT_N = `MGW_SC_BEATS - 1;
  localparam integer FREE_BEAT_N = `MGW_SC_SLOT_FREE_BEAT;
  localparam integer WAIT_N = `MGW_EG_OUT_LAT - 2;
  localparam [`MGW_STAMP_W-1:0] LAUNCH = LAUNCH_N[`MGW_STAMP_W-1:0];
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_N[BEAT_W-1:0];
  localparam [BEAT_W-1:0] FREE_BEAT = FREE_BEAT_N[BEAT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_START = WAIT_N[WAIT_W-1:0];

  // Hold the block being copied
  reg copying_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [`MGW_SC_BLOCK_W-1:0] block_reg;
  reg [`MGW_SEQ_W-1:0] seq_reg;
  reg [`MGW_STAMP_W-1:0] stamp_reg;
  reg [3:0] decodes_reg;
  reg chain_start_reg;
  reg chain_end_reg;
  reg [`MGW_CNT_W-1:0] fails_reg;
  reg forced_reg;
  reg keep_reg;
  reg row_bad_reg;
  reg [STORE_W-1:0] tile_reg;

  // Track the store slots and the blocks waiting for their launch
  reg [SLOTS-1:0] held_reg;
  reg [SLOTS-1:0] waiting_reg;
  reg [SLOTS-1:0] due_reg;
  reg [SLOT_W-1:0] order_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] head_reg;
  reg [SLOT_W-1:0] tail_reg;

  // Keep the record of every block in the store
  reg [`MGW_SEQ_W-1:0] record_seq_reg[0:SLOTS-1];
  reg [`MGW_STAMP_W-1:0] record_target_reg[0:SLOTS-1];
  reg [3:0] record_decodes_reg[0:SLOTS-1];
  reg [SLOTS-1:0] record_start_reg;
  reg [SLOTS-1:0] record_end_reg;
  reg [`MGW_CNT_W-1:0] record_fails_reg[0:SLOTS-1];
  reg [SLOTS-1:0] record_uncorrectable_reg;

  // Hold the block being sent
  reg busy_reg;
  reg sending_reg;
  reg fetching_reg;
  reg [SLOT_W-1:0] send_slot_reg;
  reg next_reg;
  reg [SLOT_W-1:0] next_slot_reg;
  reg [SLOT_W-1:0] fetch_slot_reg;
  reg [ROW_W-1:0] fetch_row_reg;
  reg fetched_reg;
  reg fetched_buffer_reg;
  reg [1:0] buffer_busy_reg;
  reg [1:0] buffer_full_reg;
  reg [BUFFER_W-1:0] buffer_reg[0:1];
  reg [WAIT_W-1:0] wait_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg release_reg;
  reg [`MGW_STATUS_W-1:0] status_reg;

  // Decode the copy phase
  wire [SLOT_W-1:0] slot = block_reg[2:0];
  wire odd_phase = phase_reg[0];
  wire copy_read = copying_reg && odd_phase && phase_reg >= READ_START && phase_reg <= READ_END;
  wire copy_return = copying_reg && odd_phase && phase_reg >= RETURN_START &&
      phase_reg <= RETURN_END;
  wire tile_valid = copying_reg && odd_phase && phase_reg >= TILE_START && phase_reg <= TILE_END;
  wire [ROW_W-1:0] read_row = phase_reg[ROW_W:1] - READ_PAIR;
  wire [ROW_W-1:0] rotate_amount = phase_reg[ROW_W:1] - ROTATE_PAIR;
  wire [ROW_W-1:0] tile_row = phase_reg[ROW_W:1] - TILE_PAIR;
  wire decide = copying_reg && (phase_reg == DECIDE);
  wire finish = copying_reg && (phase_reg == FINISH);

  // Keep the block unless its slot still holds a block not yet sent to beat 28
  wire kept = decide && !held_reg[slot];
  wire [`MGW_STAMP_W-1:0] target = stamp_reg + LAUNCH;
  wire [`MGW_STAMP_W-1:0] time_next = time_now + 1'b1;
  wire [`MGW_STAMP_W-1:0] age_next = time_next - stamp_reg;

  // Launch the oldest block from its due time, once the block before it has fetched its rows
  wire [SLOT_W-1:0] head_slot = order_reg[head_reg];
  wire launch = (waiting_reg != {SLOTS{1'b0}}) && due_reg[head_slot] && !fetching_reg && !next_reg;

  // Share the store port, giving the copy writes their fixed cycles
  wire store_write = tile_valid && keep_reg;
  wire store_read = fetching_reg && !buffer_busy_reg[fetch_row_reg[0]] && !store_write;
  wire [ROW_W+SLOT_W-1:0] store_addr = store_write ? {slot, tile_row} :
      {fetch_slot_reg, fetch_row_reg};
  wire [STORE_W-1:0] store_rdata;
  wire check_valid;
  wire check_bad;

  // Select the next beat
  wire beat_buffer = beat_reg[2];
  wire last_beat = (beat_reg == LAST_BEAT);
  wire [BUFFER_W-1:0] beat_rows = buffer_reg[beat_buffer];
  wire [BEAT_INFO_W-1:0] beat_info = beat_rows[beat_reg[1:0]*BEAT_INFO_W+:BEAT_INFO_W];
  wire [`MGW_STATUS_W-1:0] record_status = {
    record_end_reg[send_slot_reg],
    record_uncorrectable_reg[send_slot_reg],
    record_fails_reg[send_slot_reg],
    record_start_reg[send_slot_reg],
    record_decodes_reg[send_slot_reg],
    record_seq_reg[send_slot_reg]
  };

  // Hold only a first beat to its launch time, because a block launched behind another starts
  // its wait while the other is still sending.
  assign load = sending_reg && (beat_reg != {BEAT_W{1'b0}} || wait_reg == {WAIT_W{1'b0}}) &&
      buffer_full_reg[beat_buffer] && out_free;
  wire handover = load && last_beat;
  wire behind = sending_reg && !handover;

  // Follow the copy
  always @(posedge clk) begin
    if (!rst_n) begin
      copying_reg <= 1'b0;
      phase_reg   <= {PHASE_W{1'b0}};
    end else if (copy_valid) begin
      copying_reg <= 1'b1;
      phase_reg   <= {{(PHASE_W - 1) {1'b0}}, 1'b1};
    end else if (copying_reg) begin
      phase_reg <= phase_reg + 1'b1;
      if (finish) begin
        copying_reg <= 1'b0;
      end
    end
  end

  // Take the copy command and the status that follows it
  always @(posedge clk) begin
    if (copy_valid) begin
      block_reg <= copy_block;
      seq_reg <= copy_seq;
      stamp_reg <= copy_stamp;
      decodes_reg <= copy_decodes;
      chain_start_reg <= copy_chain_start;
      chain_end_reg <= copy_chain_end;
      row_bad_reg <= 1'b0;
    end
    if (copy_status_valid) begin
      fails_reg  <= copy_fails;
      forced_reg <= copy_forced;
    end
    if (decide) begin
      keep_reg <= !held_reg[slot];
    end
    if (check_valid && check_bad && !chain_start_reg) begin
      row_bad_reg <= 1'b1;
    end
  end

  // Turn each returned tile row into tile order
  // The register loads in every cycle, so that no enable spans its 2,048 bits.
  wire [STORE_W-1:0] tile_next;

  genvar a;
  genvar c;
  generate
    for (a = 0; a < TILE; a = a + 1) begin : g_tile_row
      wire [  HALF_W-1:0] half = rd_rows[a*N+block_reg[0]*HALF_W+:HALF_W];
      wire [2*HALF_W-1:0] twice = {half, half};
      wire [  HALF_W-1:0] turned = twice[rotate_amount*TILE+:HALF_W];

      for (c = 0; c < TILES; c = c + 1) begin : g_tile
        assign tile_next[c*TILE_W+a*TILE+:TILE] = turned[c*TILE+:TILE];
      end
    end
  endgenerate

  always @(posedge clk) begin
    tile_reg <= tile_next;
  end

  // Check the rows of pair j
  mgw_eg_stair_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .tile_valid(tile_valid),
      .tile_row  (tile_row),
      .bank      (block_reg[0]),
      .tile      (tile_reg),
      .bad_valid (check_valid),
      .bad       (check_bad)
  );

  // Store eight blocks, tile (s, c) of block j in macro c at word 8 (j mod 8) + s
  mgw_ram_sp #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W)
  ) u_store (
      .clk  (clk),
      .en   (store_write || store_read),
      .we   (store_write),
      .addr (store_addr),
      .wdata(tile_reg),
      .rdata(store_rdata)
  );

  // Record a kept block, and complete its status at the end of the copy
  always @(posedge clk) begin
    if (kept) begin
      record_seq_reg[slot] <= seq_reg;
      record_target_reg[slot] <= target;
      record_decodes_reg[slot] <= decodes_reg;
      record_start_reg[slot] <= chain_start_reg;
      record_end_reg[slot] <= chain_end_reg;
    end
    if (finish && keep_reg) begin
      record_fails_reg[slot] <= fails_reg;
      record_uncorrectable_reg[slot] <= (fails_reg != {`MGW_CNT_W{1'b0}}) || forced_reg ||
          row_bad_reg;
    end
  end

  // Mark waiting blocks due from the cycle of their launch
  wire [SLOTS-1:0] due_next;

  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_due
      assign due_next[i] = due_reg[i] || (time_next == record_target_reg[i]);
    end
  endgenerate

  // Queue kept blocks in order and free a slot once its beat 28 has been valid
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {SLOTS{1'b0}};
      waiting_reg <= {SLOTS{1'b0}};
      due_reg <= {SLOTS{1'b0}};
      head_reg <= {SLOT_W{1'b0}};
      tail_reg <= {SLOT_W{1'b0}};
    end else begin
      due_reg <= due_next & waiting_reg;
      if (release_reg) begin
        held_reg[send_slot_reg] <= 1'b0;
      end
      if (launch) begin
        waiting_reg[head_slot] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
      // A block kept after its launch time is due at once, so that a late copy cannot stall the
      // blocks behind it.
      if (kept) begin
        held_reg[slot] <= 1'b1;
        waiting_reg[slot] <= 1'b1;
        due_reg[slot] <= (age_next >= LAUNCH);
        tail_reg <= tail_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (kept) begin
      order_reg[tail_reg] <= slot;
    end
  end

  // Send the block
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      sending_reg <= 1'b0;
      next_reg <= 1'b0;
      fetching_reg <= 1'b0;
      fetch_row_reg <= {ROW_W{1'b0}};
      fetched_reg <= 1'b0;
      buffer_busy_reg <= 2'b00;
      buffer_full_reg <= 2'b00;
      wait_reg <= {WAIT_W{1'b0}};
      beat_reg <= {BEAT_W{1'b0}};
      release_reg <= 1'b0;
    end else begin

      // Start fetching the block at its launch, and send it behind the block in progress
      if (launch) begin
        busy_reg <= 1'b1;
        fetching_reg <= 1'b1;
        fetch_row_reg <= {ROW_W{1'b0}};
        wait_reg <= WAIT_START;
      end else if (wait_reg != {WAIT_W{1'b0}}) begin
        wait_reg <= wait_reg - 1'b1;
      end
      if (launch && !behind) begin
        sending_reg <= 1'b1;
        beat_reg <= {BEAT_W{1'b0}};
      end

      // Fetch each tile row into a free buffer
      fetched_reg <= store_read;
      if (store_read) begin
        fetch_row_reg <= fetch_row_reg + 1'b1;
        buffer_busy_reg[fetch_row_reg[0]] <= 1'b1;
        if (fetch_row_reg == {ROW_W{1'b1}}) begin
          fetching_reg <= 1'b0;
        end
      end
      if (fetched_reg) begin
        buffer_full_reg[fetched_buffer_reg] <= 1'b1;
      end

      // Advance the beats and free each buffer after its last beat
      release_reg <= load && (beat_reg == FREE_BEAT);
      if (load) begin
        beat_reg <= beat_reg + 1'b1;
        if (beat_reg[1:0] == 2'b11) begin
          buffer_busy_reg[beat_buffer] <= 1'b0;
          buffer_full_reg[beat_buffer] <= 1'b0;
        end
        if (last_beat) begin
          sending_reg <= next_reg || launch;
        end
      end

      if (launch && behind) begin
        next_reg <= 1'b1;
      end else if (handover) begin
        next_reg <= 1'b0;
      end

      // End the last block when its last beat is taken
      if (out_done && busy_reg && !sending_reg && !launch) begin
        busy_reg <= 1'b0;
      end

    end
  end

  always @(posedge clk) begin
    if (launch) begin
      fetch_slot_reg <= head_slot;
    end
    if (launch && !behind) begin
      send_slot_reg <= head_slot;
    end
    if (launch && behind) begin
      next_slot_reg <= head_slot;
    end
    if (handover && next_reg) begin
      send_slot_reg <= next_slot_reg;
    end
  end

  // Take the status before the slot is freed
  // A block kept into the slot from the cycle after beat 28 is valid overwrites the record,
  // while beats 29 to 31 of this block can still wait on the output.
  always @(posedge clk) begin
    if (load && (beat_reg == FREE_BEAT)) begin
      status_reg <= record_status;
    end
  end

  // Keep the information columns of a fetched tile row
  wire [BUFFER_W-1:0] fetched_rows;

  genvar col;
  generate
    for (a = 0; a < TILE; a = a + 1) begin : g_fetch_row
      for (col = 0; col < INFO; col = col + 1) begin : g_column
        assign fetched_rows[a*INFO+col] = store_rdata[(col/TILE)*TILE_W+a*TILE+(col%TILE)];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (store_read) begin
      fetched_buffer_reg <= fetch_row_reg[0];
    end
    if (fetched_reg) begin
      buffer_reg[fetched_buffer_reg] <= fetched_rows;
    end
  end

  assign rd_valid = copy_read;
  assign rd_set = block_reg[2:1];
  assign rd_stripe = {block_reg[3], read_row};
  assign rd_half = block_reg[0];
  assign rd_returns = copy_return;
  assign active = busy_reg;
  assign load_data = {{(`MGW_INFO_W - BEAT_INFO_W) {1'b0}}, beat_info};
  assign load_user = {
    last_beat ? status_reg : {`MGW_STATUS_W{1'b0}}, 1'b1, beat_reg == {BEAT_W{1'b0}}
  };
  assign load_last = last_beat;
  assign load_uncorrectable = last_beat && status_reg[`MGW_STS_UNCORR];
  assign drop = decide && held_reg[slot];

endmodule
