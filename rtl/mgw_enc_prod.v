// Product-code encoder path

`include "mgw_defs.vh"

module mgw_enc_prod (
    input                       clk,
    input                       rst_n,
    input                       s_axis_enc_tvalid,
    output                      s_axis_enc_tready,
    input  [ `MGW_ENC_IN_W-1:0] s_axis_enc_tdata,
    input  [               0:0] s_axis_enc_tuser,
    input                       s_axis_enc_tlast,
    input                       leave,
    output                      m_axis_enc_tvalid,
    input                       m_axis_enc_tready,
    output [`MGW_ENC_OUT_W-1:0] m_axis_enc_tdata,
    output [               0:0] m_axis_enc_tuser,
    output                      m_axis_enc_tlast,
    output                      ev_enc_frame,
    output [               1:0] ev_enc_framing_err,
    output                      drained
);

  localparam integer N = `MGW_N;
  localparam integer K = `MGW_K;
  localparam integer IN_W = `MGW_ENC_IN_W;
  localparam integer OUT_W = `MGW_ENC_OUT_W;
  localparam integer BEAT_W = 7;
  localparam integer LAST_INFO_N = `MGW_ENC_BEATS_IN - 1;
  localparam integer LAST_BEAT_N = `MGW_ENC_BEATS_OUT - 1;
  localparam [BEAT_W-1:0] FIRST_BEAT = {BEAT_W{1'b0}};
  localparam [BEAT_W-1:0] LAST_INFO = LAST_INFO_N[BEAT_W-1:0];
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_N[BEAT_W-1:0];
  localparam [BEAT_W-1:0] ONE_BEAT = {{(BEAT_W - 1) {1'b0}}, 1'b1};
  localparam integer GROUPS = 16;
  localparam integer GROUP_W = N / GROUPS;

  // Track the input frame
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
  reg [BEAT_W-1:0] hold_beat_reg;
  reg [IN_W-1:0] hold_data_reg;

  // Fill zero rows and parity rows
  reg fill_valid_reg;
  reg fill_valid_next;
  reg [BEAT_W-1:0] fill_beat_reg;
  reg [BEAT_W-1:0] fill_beat_next;

  // Pipeline stages
  reg load_valid_reg;
  reg [BEAT_W-1:0] load_beat_reg;
  reg [IN_W-1:0] load_data_reg;
  reg code_valid_reg;
  reg [BEAT_W-1:0] code_beat_reg;
  reg [OUT_W-1:0] code_data_reg;
  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [OUT_W-1:0] out_data_reg;

  // Keep the coded rows apart from the load enable, which comes late from the output ready
  (* keep *) wire [N-1:0] code_even;
  (* keep *) wire [N-1:0] code_odd;
  wire [N-1:0] parity_even;
  wire [N-1:0] parity_odd;

  // Move the pipeline unless the output beat waits
  wire advance = !out_valid_reg || m_axis_enc_tready;

  // Classify the accepted beat
  // Discard a beat on the edge that samples the reset, so it counts no framing error
  wire accept = s_axis_enc_tvalid && ready_reg && rst_n;
  wire sof_beat = accept && s_axis_enc_tuser[0];
  wire cut_beat = sof_beat && in_frame_reg;
  wire data_beat = accept && !s_axis_enc_tuser[0] && in_frame_reg;
  wire keep = (sof_beat && !leave) || data_beat;
  wire [BEAT_W-1:0] accept_beat = s_axis_enc_tuser[0] ? FIRST_BEAT : beat_reg;
  wire at_last_info = (accept_beat == LAST_INFO);
  wire info_end = keep && (s_axis_enc_tlast || at_last_info);
  wire last_error = keep && (s_axis_enc_tlast != at_last_info);

  // Route the beat straight into the pipeline or into the hold
  // A beat accepted while the output waits is held even when it is discarded, so that
  // s_axis_enc_tready follows one rule under backpressure.
  wire direct = keep && !cut_beat && advance;
  wire to_hold = accept && (cut_beat || !advance);

  // Choose what enters the pipeline
  wire inject_fill = advance && fill_valid_reg;
  wire inject_hold = advance && hold_valid_reg && !fill_valid_reg;
  wire inject = inject_fill || (inject_hold && hold_keep_reg) || direct;
  wire [BEAT_W-1:0] inject_beat = fill_valid_reg ? fill_beat_reg :
      (hold_valid_reg ? hold_beat_reg : accept_beat);
  wire [IN_W-1:0] inject_data = fill_valid_reg ? {IN_W{1'b0}} :
      (hold_valid_reg ? hold_data_reg : s_axis_enc_tdata);

  assign s_axis_enc_tready  = ready_reg;
  assign ev_enc_framing_err = {1'b0, cut_beat} + {1'b0, last_error};

  // Compute the next frame, hold and fill state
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
    if (inject_hold && hold_keep_reg && hold_end_reg) begin
      fill_valid_next = 1'b1;
      fill_beat_next  = hold_beat_reg + ONE_BEAT;
    end
    if (direct && info_end) begin
      fill_valid_next = 1'b1;
      fill_beat_next  = accept_beat + ONE_BEAT;
    end
    // Finish the cut frame first, from its next beat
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
        hold_end_reg  <= info_end;
        hold_beat_reg <= accept_beat;
      end
    end
  end

  always @(posedge clk) begin
    if (to_hold) begin
      hold_data_reg <= s_axis_enc_tdata;
    end
  end

  // Advance the stage flags
  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
      load_beat_reg  <= FIRST_BEAT;
      code_valid_reg <= 1'b0;
      code_beat_reg  <= FIRST_BEAT;
      out_valid_reg  <= 1'b0;
      out_first_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
    end else if (advance) begin
      load_valid_reg <= inject;
      load_beat_reg  <= inject_beat;
      code_valid_reg <= load_valid_reg;
      code_beat_reg  <= load_beat_reg;
      out_valid_reg  <= code_valid_reg;
      out_first_reg  <= code_valid_reg && (code_beat_reg == FIRST_BEAT);
      out_last_reg   <= code_valid_reg && (code_beat_reg == LAST_BEAT);
    end
  end

  // Load the information rows
  always @(posedge clk) begin
    if (advance && inject) begin
      load_data_reg <= inject_data;
    end
  end

  // Encode both rows
  mgw_enc_row u_row_even (
      .info(load_data_reg[K-1:0]),
      .code(code_even)
  );

  mgw_enc_row u_row_odd (
      .info(load_data_reg[2*K-1:K]),
      .code(code_odd)
  );

  // Decode the coded beat
  wire code_first = (code_beat_reg == FIRST_BEAT);
  wire code_single = (code_beat_reg == LAST_INFO);
  wire code_shift = (code_beat_reg > LAST_INFO);
  wire code_closing = (code_beat_reg == LAST_BEAT);

  // Move the coded rows, column states and output beat by groups of columns
  // Each group takes its load enables from its own copies of the stage flags, because one
  // enable would carry the output ready to every column state. Synthesis must not merge the
  // copies. They load the next value of the flags they copy, so that they agree with them from
  // the first cycle after any state, which the framing proof relies on.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer EVEN = group * GROUP_W;
      localparam integer ODD = N + group * GROUP_W;

      (* keep *)reg load_valid_copy_reg;
      (* keep *)reg code_valid_copy_reg;
      (* keep *)reg out_valid_copy_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          load_valid_copy_reg <= 1'b0;
          code_valid_copy_reg <= 1'b0;
          out_valid_copy_reg  <= 1'b0;
        end else begin
          load_valid_copy_reg <= advance ? inject : load_valid_reg;
          code_valid_copy_reg <= advance ? load_valid_reg : code_valid_reg;
          out_valid_copy_reg  <= advance ? code_valid_reg : out_valid_reg;
        end
      end

      wire group_advance = !out_valid_copy_reg || m_axis_enc_tready;
      wire group_load = group_advance && load_valid_copy_reg;
      wire group_take = group_advance && code_valid_copy_reg;

      // Register the coded rows
      always @(posedge clk) begin
        if (group_load) begin
          code_data_reg[EVEN+:GROUP_W] <= code_even[EVEN+:GROUP_W];
          code_data_reg[ODD+:GROUP_W]  <= code_odd[EVEN+:GROUP_W];
        end
      end

      // Update the column states
      mgw_enc_col #(
          .COLUMNS(GROUP_W)
      ) u_col (
          .clk        (clk),
          .enable     (group_take),
          .first      (code_first),
          .single     (code_single),
          .shift      (code_shift),
          .closing    (code_closing),
          .row_even   (code_data_reg[EVEN+:GROUP_W]),
          .row_odd    (code_data_reg[ODD+:GROUP_W]),
          .parity_even(parity_even[EVEN+:GROUP_W]),
          .parity_odd (parity_odd[EVEN+:GROUP_W])
      );

      // Form the output beat
      // The rows are kept apart from the load enable, which comes late from the output ready.
      (* keep *)
      wire [GROUP_W-1:0] out_even = code_shift ? parity_even[EVEN+:GROUP_W] :
          code_data_reg[EVEN+:GROUP_W];
      (* keep *)
      wire [GROUP_W-1:0] out_odd = (code_shift || code_single) ? parity_odd[EVEN+:GROUP_W] :
          code_data_reg[ODD+:GROUP_W];

      always @(posedge clk) begin
        if (group_take) begin
          out_data_reg[EVEN+:GROUP_W] <= out_even;
          out_data_reg[ODD+:GROUP_W]  <= out_odd;
        end
      end
    end
  endgenerate

  assign m_axis_enc_tvalid = out_valid_reg;
  assign m_axis_enc_tdata = out_data_reg;
  assign m_axis_enc_tuser = out_first_reg;
  assign m_axis_enc_tlast = out_last_reg;
  assign ev_enc_frame = out_valid_reg && m_axis_enc_tready && out_last_reg;

  // Report the path empty once its last beat is taken
  // A held beat that is discarded does not count. During a mode change it can only be the start of
  // frame that changed the mode, which the other path has taken, and it leaves the hold as the
  // output moves.
  assign drained = !(hold_valid_reg && hold_keep_reg) && !fill_valid_reg && !load_valid_reg &&
      !code_valid_reg && (!out_valid_reg || m_axis_enc_tready);

endmodule
