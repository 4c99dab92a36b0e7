// Staircase encoder path

`include "mgw_defs.vh"

module mgw_enc_stair (
    input                       clk,
    input                       rst_n,
    input                       s_valid,
    output                      s_ready,
    input  [`MGW_SC_INFO_W-1:0] s_data,
    input                       s_sof,
    input                       s_last,
    input                       restart,
    input                       leave,
    output                      m_valid,
    input                       m_ready,
    output [`MGW_ENC_OUT_W-1:0] m_data,
    output                      m_sof,
    output                      m_last,
    output [               1:0] ev_framing_err,
    output                      drained
);

  localparam integer N = `MGW_N;
  localparam integer ROWS = `MGW_SC_ROWS;
  localparam integer INFO = `MGW_SC_INFO;
  localparam integer INFO_W = `MGW_SC_INFO_W;
  localparam integer OUT_W = `MGW_ENC_OUT_W;
  localparam integer PER_BEAT = `MGW_SC_ROWS_BEAT;
  localparam integer SIDE = `MGW_SC_ROWS / `MGW_SC_TILES;
  localparam integer TILE_W = SIDE * SIDE;
  localparam integer TILES_W = `MGW_SC_TILES * TILE_W;
  localparam integer BEAT_W = 5;
  localparam [BEAT_W-1:0] FIRST_BEAT = {BEAT_W{1'b0}};
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};
  localparam [BEAT_W-1:0] ONE_BEAT = {{(BEAT_W - 1) {1'b0}}, 1'b1};
  localparam [BEAT_W-1:0] TAIL_BEAT = LAST_BEAT - 5'd3;

  // Track the input block
  reg ready_reg;
  reg in_frame_reg;
  reg in_frame_next;
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_next;

  // Hold one accepted beat
  reg hold_valid_reg;
  reg hold_valid_next;
  reg hold_keep_reg;
  reg hold_end_reg;
  reg hold_restart_reg;
  reg [BEAT_W-1:0] hold_beat_reg;
  reg [INFO_W-1:0] hold_data_reg;

  // Fill the zero rows of a cut block
  reg fill_valid_reg;
  reg fill_valid_next;
  reg [BEAT_W-1:0] fill_beat_reg;
  reg [BEAT_W-1:0] fill_beat_next;

  // Block of the latest beat to enter the pipeline
  reg slot_reg;
  reg first_reg;
  reg chained_reg;

  // Pipeline stages
  reg in_valid_reg;
  reg [BEAT_W-1:0] in_beat_reg;
  reg in_first_reg;
  reg in_slot_reg;
  reg [INFO_W-1:0] in_data_reg;
  reg load_valid_reg;
  reg [BEAT_W-1:0] load_beat_reg;
  reg load_slot_reg;
  reg [INFO_W-1:0] load_data_reg;
  reg [PER_BEAT*ROWS-1:0] load_columns_reg;
  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [OUT_W-1:0] out_data_reg;

  // Previous block's columns
  reg fetch_reg;
  reg [3:0] fetch_address_reg;
  reg kept_reg;
  reg [TILES_W-1:0] gather_reg;
  reg [TILE_W-1:0] tail_reg;
  wire [TILES_W-1:0] read_tiles;

  // Coded rows waiting for their tile row to be written
  reg [3*OUT_W-1:0] stage_reg;
  reg write_pending_reg;
  reg [2:0] write_row_reg;
  reg write_slot_reg;

  // Move the pipeline unless the output beat waits
  wire advance = !out_valid_reg || m_ready;

  // Classify the accepted beat
  // Discard a beat on the edge that samples the reset, so it counts no framing error
  wire accept = s_valid && ready_reg && rst_n;
  wire sof_beat = accept && s_sof;
  wire cut_beat = sof_beat && in_frame_reg;
  wire data_beat = accept && !s_sof && in_frame_reg;
  wire keep = (sof_beat && !leave) || data_beat;
  wire [BEAT_W-1:0] accept_beat = s_sof ? FIRST_BEAT : beat_reg;
  wire at_last = (accept_beat == LAST_BEAT);
  wire info_end = keep && (s_last || at_last);
  wire last_error = keep && (s_last != at_last);

  // Route the beat straight into the pipeline or into the hold
  wire direct = keep && !cut_beat && advance;
  wire to_hold = accept && (cut_beat || !advance);

  // Choose what enters the pipeline
  wire inject_fill = advance && fill_valid_reg;
  wire inject_hold = advance && hold_valid_reg && !fill_valid_reg;
  wire inject = inject_fill || (inject_hold && hold_keep_reg) || direct;
  wire [BEAT_W-1:0] inject_beat = fill_valid_reg ? fill_beat_reg :
      (hold_valid_reg ? hold_beat_reg : accept_beat);
  wire [INFO_W-1:0] inject_data = fill_valid_reg ? {INFO_W{1'b0}} :
      (hold_valid_reg ? hold_data_reg : s_data);
  wire inject_restart = hold_valid_reg ? hold_restart_reg : restart;
  wire inject_start = (inject_beat == FIRST_BEAT);
  wire inject_slot = inject_start ? !slot_reg : slot_reg;
  wire inject_first = inject_start ? (inject_restart || !chained_reg) : first_reg;

  // Predict the beat that enters next from the state alone
  // It is the fill, a held beat, the next beat of the open block or the start of a new block. Its
  // block restarts the chain when a held start of frame or the first block after reset says so;
  // the restart input is not looked at, so a block that restarts on it costs a read it never uses.
  wire [BEAT_W-1:0] next_beat = fill_valid_reg ? fill_beat_reg :
      (hold_valid_reg ? hold_beat_reg : (in_frame_reg ? beat_reg : FIRST_BEAT));
  wire next_kept = fill_valid_reg || !hold_valid_reg || hold_keep_reg;
  wire next_start = (next_beat == FIRST_BEAT);
  wire next_slot = next_start ? !slot_reg : slot_reg;
  wire next_first = next_start ? ((hold_valid_reg && !fill_valid_reg && hold_restart_reg) ||
      !chained_reg) : first_reg;
  wire need = next_kept && (next_beat[1:0] == 2'd0) && !next_first;
  wire [3:0] need_address = {!next_slot, next_beat[4:2]};

  // Fetch the tile column before its first beat can enter and keep it in the gather register
  // The macro controls come from registers, never from the ports. The tiles are taken in the cycle
  // after the read unless a beat in the pipeline still uses the tiles kept for the column before;
  // then the column is read again. A write waits at most the one cycle of a read, because no write
  // is pending while that beat stalls.
  wire busy = in_valid_reg && (in_beat_reg[1:0] != 2'd0);
  wire take = fetch_reg && !busy;
  wire have = (kept_reg || take) && (fetch_address_reg == need_address);
  wire fetch = need && !have;
  wire write = write_pending_reg && !fetch;

  assign s_ready = ready_reg;
  assign ev_framing_err = {1'b0, cut_beat} + {1'b0, last_error};

  // Compute the next block, hold and fill state
  always @* begin
    in_frame_next = in_frame_reg;
    beat_next = beat_reg;
    hold_valid_next = hold_valid_reg;
    fill_valid_next = fill_valid_reg;
    fill_beat_next = fill_beat_reg;

    if (keep) begin
      in_frame_next = !info_end;
      beat_next = accept_beat + ONE_BEAT;
    end
    if (sof_beat && leave) begin
      in_frame_next = 1'b0;
    end

    if (inject_hold) begin
      hold_valid_next = 1'b0;
    end
    if (to_hold) begin
      hold_valid_next = 1'b1;
    end

    if (inject_fill) begin
      fill_valid_next = (fill_beat_reg != LAST_BEAT);
      fill_beat_next  = fill_beat_reg + ONE_BEAT;
    end
    if (inject_hold && hold_keep_reg && hold_end_reg && hold_beat_reg != LAST_BEAT) begin
      fill_valid_next = 1'b1;
      fill_beat_next  = hold_beat_reg + ONE_BEAT;
    end
    if (direct && info_end && !at_last) begin
      fill_valid_next = 1'b1;
      fill_beat_next  = accept_beat + ONE_BEAT;
    end
    // Finish the cut block first, from its next beat
    if (cut_beat) begin
      fill_valid_next = 1'b1;
      fill_beat_next  = beat_reg;
    end
  end

  // Update the control state
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      in_frame_reg <= 1'b0;
      beat_reg <= FIRST_BEAT;
      hold_valid_reg <= 1'b0;
      hold_keep_reg <= 1'b0;
      hold_end_reg <= 1'b0;
      hold_restart_reg <= 1'b0;
      hold_beat_reg <= FIRST_BEAT;
      fill_valid_reg <= 1'b0;
      fill_beat_reg <= FIRST_BEAT;
    end else begin
      ready_reg <= !hold_valid_next && !fill_valid_next;
      in_frame_reg <= in_frame_next;
      beat_reg <= beat_next;
      hold_valid_reg <= hold_valid_next;
      fill_valid_reg <= fill_valid_next;
      fill_beat_reg <= fill_beat_next;
      if (to_hold) begin
        hold_keep_reg <= keep;
        hold_end_reg <= info_end;
        hold_restart_reg <= restart;
        hold_beat_reg <= accept_beat;
      end
    end
  end

  always @(posedge clk) begin
    if (to_hold) begin
      hold_data_reg <= s_data;
    end
  end

  // Follow the block entering the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg <= 1'b0;
      first_reg <= 1'b1;
      chained_reg <= 1'b0;
    end else if (inject) begin
      slot_reg <= inject_slot;
      first_reg <= inject_first;
      chained_reg <= 1'b1;
    end
  end

  // Advance the stage flags
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      in_beat_reg    <= FIRST_BEAT;
      in_first_reg   <= 1'b0;
      in_slot_reg    <= 1'b0;
      load_valid_reg <= 1'b0;
      load_beat_reg  <= FIRST_BEAT;
      load_slot_reg  <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_first_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
    end else if (advance) begin
      in_valid_reg   <= inject;
      in_beat_reg    <= inject_beat;
      in_first_reg   <= inject_first;
      in_slot_reg    <= inject_slot;
      load_valid_reg <= in_valid_reg;
      load_beat_reg  <= in_beat_reg;
      load_slot_reg  <= in_slot_reg;
      out_valid_reg  <= load_valid_reg;
      out_first_reg  <= load_valid_reg && (load_beat_reg == FIRST_BEAT);
      out_last_reg   <= load_valid_reg && (load_beat_reg == LAST_BEAT);
    end
  end

  // Take the information rows
  always @(posedge clk) begin
    if (advance && inject) begin
      in_data_reg <= inject_data;
    end
  end

  // Keep the first sixteen columns of the last tile row
  // Tile (7, 0) of a block is needed by the next block's first beat, one cycle after the block's
  // last beat, which is too early for the store. Its columns are information bits, so they are
  // taken here as they pass.
  integer tail_row;
  always @(posedge clk) begin
    if (advance && in_valid_reg && in_beat_reg >= TAIL_BEAT) begin
      for (tail_row = 0; tail_row < PER_BEAT; tail_row = tail_row + 1) begin
        tail_reg[(PER_BEAT*in_beat_reg[1:0]+tail_row)*SIDE+:SIDE] <= in_data_reg[tail_row*INFO+:SIDE];
      end
    end
  end

  // Read and write the block store
  mgw_enc_store u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .read       (fetch),
      .read_slot  (need_address[3]),
      .read_column(need_address[2:0]),
      .write      (write),
      .write_slot (write_slot_reg),
      .write_row  (write_row_reg),
      .write_data ({out_data_reg, stage_reg}),
      .read_tiles (read_tiles)
  );

  // Follow the fetched tile column
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg <= 1'b0;
      kept_reg  <= 1'b0;
    end else begin
      fetch_reg <= fetch;
      kept_reg  <= need && have;
    end
  end

  // Hold the fetch address without a reset
  // It is read only with the fetch or kept flag.
  always @(posedge clk) begin
    if (fetch) begin
      fetch_address_reg <= need_address;
    end
  end

  // Take the tiles in the cycle after their read and keep them until the column's last beat
  // Tile (7, 0) comes from the tail register, which the block's last beat has completed by the
  // time the next block's first column is taken.
  wire tail_needed = (fetch_address_reg[2:0] == 3'd0);
  wire [TILES_W-1:0] fresh_tiles = {
    tail_needed ? tail_reg : read_tiles[TILES_W-TILE_W+:TILE_W], read_tiles[0+:TILES_W-TILE_W]
  };
  wire [TILES_W-1:0] tiles = take ? fresh_tiles : gather_reg;

  always @(posedge clk) begin
    if (take) begin
      gather_reg <= fresh_tiles;
    end
  end

  // Pick the four columns of the beat, transposed, or zeros for a chain's first block
  reg [PER_BEAT*ROWS-1:0] columns;
  integer row;
  integer lane;
  always @* begin
    for (lane = 0; lane < PER_BEAT; lane = lane + 1) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        columns[lane*ROWS+row] = !in_first_reg &&
            tiles[(row/SIDE)*TILE_W+(row%SIDE)*SIDE+PER_BEAT*in_beat_reg[1:0]+lane];
      end
    end
  end

  always @(posedge clk) begin
    if (advance && in_valid_reg) begin
      load_data_reg    <= in_data_reg;
      load_columns_reg <= columns;
    end
  end

  // Encode four rows from the previous block's columns and their information bits
  wire [PER_BEAT*ROWS-1:0] coded;

  genvar code_row;
  generate
    for (code_row = 0; code_row < PER_BEAT; code_row = code_row + 1) begin : g_row
      wire [N-1:0] code;

      // The previous block's column takes the row code's first 128 positions.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [N-1:0] full_code = code;
      /* verilator lint_on UNUSEDSIGNAL */

      mgw_enc_row u_row (
          .info({load_data_reg[code_row*INFO+:INFO], load_columns_reg[code_row*ROWS+:ROWS]}),
          .code(code)
      );

      assign coded[code_row*ROWS+:ROWS] = full_code[N-1:ROWS];
    end
  endgenerate

  // Register the coded beat and stage it for its tile row
  always @(posedge clk) begin
    if (advance && load_valid_reg) begin
      out_data_reg <= coded;
      if (load_beat_reg[1:0] != 2'd3) begin
        stage_reg[load_beat_reg[1:0]*OUT_W+:OUT_W] <= coded;
      end
    end
  end

  // Write a tile row once its fourth beat is registered
  // A read in that cycle goes first and the write follows in the next cycle. Neither the output
  // register nor the stage can change before then, because the beat that read is still two
  // stages away.
  wire write_take = advance && load_valid_reg && load_beat_reg[1:0] == 2'd3;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending_reg <= 1'b0;
    end else begin
      if (write) begin
        write_pending_reg <= 1'b0;
      end
      if (write_take) begin
        write_pending_reg <= 1'b1;
      end
    end
  end

  // Hold the write's tile row and slot without a reset
  // They are read only while the pending flag is set.
  always @(posedge clk) begin
    if (write_take) begin
      write_row_reg  <= load_beat_reg[4:2];
      write_slot_reg <= load_slot_reg;
    end
  end

  assign m_valid = out_valid_reg;
  assign m_data = out_data_reg;
  assign m_sof = out_first_reg;
  assign m_last = out_last_reg;

  // Report the path empty once its last beat is taken
  // A held beat that is discarded does not count. During a mode change it can only be the start of
  // frame that changed the mode, which the other path has taken, and it leaves the hold as the
  // output moves.
  assign drained = !(hold_valid_reg && hold_keep_reg) && !fill_valid_reg && !in_valid_reg &&
      !load_valid_reg && (!out_valid_reg || m_ready);

endmodule
