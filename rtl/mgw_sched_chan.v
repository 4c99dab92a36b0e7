// Scheduler channel

`include "mgw_defs.vh"

module mgw_sched_chan #(
    parameter HARD    = 0,
    parameter CHAN    = 0,
    parameter GROUPS  = 4,
    parameter GROUP_W = 11
) (
    input wire clk,
    input wire rst_n,

    input wire slot_edge,
    input wire record_edge,
    input wire start,
    input wire [`MGW_SET_W-1:0] start_set,
    // A start reads only the window, weight and threshold of half 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MGW_CFG_W-1:0] start_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`MGW_SEQ_W-1:0] late_seq,
    input wire [`MGW_STAMP_W-1:0] late_stamp,
    input wire [`MGW_CFG_W-1:0] late_cfg,
    output wire free,

    output wire read_valid,
    output reg [`MGW_TAG_W-1:0] read_tag,

    input wire flag_valid,
    input wire flag_first,
    input wire flag_last,
    input wire flag_ok,
    input wire flag_changed,

    input wire count_valid,
    input wire count_first,
    input wire [`MGW_CNT_W-1:0] count_fails,
    input wire [`MGW_CNT_W-1:0] count_vetoes,
    input wire [GROUPS*GROUP_W-1:0] count_ones,
    input wire [GROUPS*GROUP_W-1:0] count_zeros,
    output wire [`MGW_CNT_W-1:0] half_fails,
    output wire [`MGW_CNT_W-1:0] half_vetoes,

    output wire finish,
    output wire [`MGW_SET_W-1:0] done_set,
    output wire [`MGW_SEQ_W-1:0] done_seq,
    output wire [`MGW_STAMP_W-1:0] done_stamp,
    output wire [3:0] done_halves,
    output wire done_early,
    output wire done_mode,
    output wire [`MGW_CNT_W-1:0] done_fails,
    output wire [`MGW_CORR_W-1:0] corr_ones,
    output wire [`MGW_CORR_W-1:0] corr_zeros
);

  localparam integer SET_W = `MGW_SET_W;
  localparam integer SEQ_W = `MGW_SEQ_W;
  localparam integer STAMP_W = `MGW_STAMP_W;
  localparam integer CFG_W = `MGW_CFG_W;
  localparam integer CNT_W = `MGW_CNT_W;
  localparam integer CORR_W = `MGW_CORR_W;
  localparam integer WEIGHT_W = `MGW_WEIGHT_W;
  localparam integer TAG_W = `MGW_TAG_W;
  localparam integer HALF_W = `MGW_HALF_W;
  localparam integer ITER_W = `MGW_ITER_W;
  localparam integer HALVES_W = 4;
  localparam [HALF_W-1:0] FINAL_HALF_4 = 4'd7;
  localparam [HALF_W-1:0] FINAL_HALF_6 = 4'd11;

  // Frame record
  reg live_reg;
  reg live_next;
  reg go_reg;
  reg go_next;
  reg early_reg;
  reg early_next;
  reg [HALF_W-1:0] half_reg;
  reg [HALF_W-1:0] half_next;
  reg [HALVES_W-1:0] runs_reg;
  reg [HALVES_W-1:0] runs_next;
  reg [SET_W-1:0] set_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [STAMP_W-1:0] stamp_reg;
  // The scale of the configuration has no reader here.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CFG_W-1:0] cfg_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg late_reg;
  wire [SET_W-1:0] set_next;

  // Result state
  reg ok_reg;
  reg prev_ok_reg;
  reg changed_reg;
  reg stop_reg;
  reg [5:1] weight_ok_reg;
  reg [CNT_W-1:0] fails_reg;
  reg [CNT_W-1:0] vetoes_reg;
  reg [CORR_W-1:0] ones_reg;
  reg [CORR_W-1:0] zeros_reg;
  reg [CORR_W-1:0] ones_next;
  reg [CORR_W-1:0] zeros_next;

  // Decode the frame configuration
  wire [HALVES_W-1:0] last_half = {cfg_reg[`MGW_CFG_ITERS], 1'b0} - 1'b1;
  wire mode_6 = (cfg_reg[`MGW_CFG_MODE] == `MGW_MODE_6);
  wire [HALF_W-1:0] final_half = mode_6 ? FINAL_HALF_6 : FINAL_HALF_4;
  wire at_final = (half_reg == final_half);

  assign free   = !live_reg || at_final;

  // Announce the finish a cycle before the final slot edge, so that the record leaves two cycles
  // before the decode end
  assign finish = record_edge && live_reg && at_final;

  // Check that no later weight drops below the current one
  // Weight index j serves halves 2j-1 and 2j, and only iterations up to N count.
  wire [5:1] weight_ok_now;

  genvar current;
  genvar later;
  generate
    if (HARD) begin : g_hard_weights
      assign weight_ok_now = 5'b11111;
    end else begin : g_soft_weights
      wire [ITER_W-1:0] iters = cfg_reg[`MGW_CFG_ITERS];
      wire [6*WEIGHT_W-1:0] weights = {
        cfg_reg[`MGW_CFG_W6],
        cfg_reg[`MGW_CFG_W5],
        cfg_reg[`MGW_CFG_W4],
        cfg_reg[`MGW_CFG_W3],
        cfg_reg[`MGW_CFG_W2],
        cfg_reg[`MGW_CFG_W1]
      };

      // Compare each later weight with the current one
      for (current = 1; current <= 5; current = current + 1) begin : g_current
        wire [WEIGHT_W-1:0] weight_current = weights[(current-1)*WEIGHT_W+:WEIGHT_W];
        wire [ 6:current+1] later_ok;

        for (later = current + 1; later <= 6; later = later + 1) begin : g_later
          localparam integer LATER_N = later;
          localparam [ITER_W-1:0] LATER = LATER_N[ITER_W-1:0];
          wire [WEIGHT_W-1:0] weight_later = weights[(later-1)*WEIGHT_W+:WEIGHT_W];
          assign later_ok[later] = (iters < LATER) || (weight_later >= weight_current);
        end

        assign weight_ok_now[current] = &later_ok;
      end
    end
  endgenerate

  always @(posedge clk) begin
    weight_ok_reg <= weight_ok_now;
  end

  // Evaluate the early stop for the current half
  reg weight_ok;

  always @* begin
    case (half_reg)
      4'd1, 4'd2:  weight_ok = weight_ok_reg[1];
      4'd3, 4'd4:  weight_ok = weight_ok_reg[2];
      4'd5, 4'd6:  weight_ok = weight_ok_reg[3];
      4'd7, 4'd8:  weight_ok = weight_ok_reg[4];
      4'd9, 4'd10: weight_ok = weight_ok_reg[5];
      default:     weight_ok = 1'b0;
    endcase
  end

  // Decide as the flags of stripe 15 arrive, one cycle before the slot edge. The stop register
  // is high only in the edge cycle, because it follows that one flag.
  wire half_ok = ok_reg && flag_ok;
  wire half_changed = changed_reg || flag_changed;
  wire stop_now = flag_valid && flag_last && cfg_reg[`MGW_CFG_ES] && half_ok && prev_ok_reg &&
      !half_changed && weight_ok && (half_reg < last_half);

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_reg <= 1'b0;
    end else begin
      stop_reg <= stop_now;
    end
  end

  // Advance the frame at the channel's slot edge
  always @* begin
    live_next  = live_reg;
    go_next    = go_reg;
    early_next = early_reg;
    half_next  = half_reg;
    runs_next  = runs_reg;

    if (start) begin
      live_next  = 1'b1;
      go_next    = 1'b1;
      early_next = 1'b0;
      half_next  = {HALF_W{1'b0}};
      runs_next  = {{(HALVES_W - 1) {1'b0}}, 1'b1};
    end else if (slot_edge && live_reg) begin
      if (at_final) begin
        live_next = 1'b0;
        go_next   = 1'b0;
      end else begin
        half_next = half_reg + 1'b1;
        if (go_reg && stop_reg) begin
          early_next = 1'b1;
        end
        if (go_reg && !stop_reg && (half_reg != last_half)) begin
          runs_next = runs_reg + 1'b1;
        end else begin
          go_next = 1'b0;
        end
      end
    end
  end

  assign set_next = start ? start_set : set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg  <= 1'b0;
      go_reg    <= 1'b0;
      early_reg <= 1'b0;
      half_reg  <= {HALF_W{1'b0}};
      runs_reg  <= {HALVES_W{1'b0}};
    end else begin
      live_reg  <= live_next;
      go_reg    <= go_next;
      early_reg <= early_next;
      half_reg  <= half_next;
      runs_reg  <= runs_next;
    end
  end

  // Take the rest of the record a cycle after the start
  // Only the set and the first half's window, weight and threshold are read in the start cycle
  // and the next, so the start decision loads nothing else. The scheduler still holds the whole
  // record in the cycle after the start.
  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg <= 1'b0;
    end else begin
      late_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      set_reg                  <= start_set;
      cfg_reg[`MGW_CFG_WINDOW] <= start_cfg[`MGW_CFG_WINDOW];
      cfg_reg[`MGW_CFG_W1]     <= start_cfg[`MGW_CFG_W1];
      cfg_reg[`MGW_CFG_T1]     <= start_cfg[`MGW_CFG_T1];
    end
    if (late_reg) begin
      seq_reg   <= late_seq;
      stamp_reg <= late_stamp;
      cfg_reg   <= late_cfg;
    end
  end

  // Build the read tag for the next cycle
  // The column bit skips the start decision, because it sets the addresses of every bank. A
  // channel that may start at this edge reads a row stripe next, whether it starts or not.
  wire read_column = slot_edge ? (live_reg && !at_final && !half_reg[0]) : half_reg[0];

  assign read_valid = live_next && go_next;

  always @* begin
    read_tag                    = {TAG_W{1'b0}};
    read_tag[`MGW_TAG_SET]      = set_next;
    read_tag[`MGW_TAG_COL]      = read_column;
    read_tag[`MGW_TAG_CHAN]     = CHAN[0];
    read_tag[`MGW_TAG_HALF]     = half_next;
    read_tag[`MGW_TAG_WE_LO]    = 1'b1;
    read_tag[`MGW_TAG_WE_HI]    = 1'b1;
    read_tag[`MGW_TAG_FIRST_LO] = (half_next == {HALF_W{1'b0}});
    read_tag[`MGW_TAG_FIRST_HI] = (half_next == {HALF_W{1'b0}});
    read_tag[`MGW_TAG_VETO]     = (half_next[HALF_W-1:1] < cfg_reg[`MGW_CFG_WINDOW]);
    case (half_next)
      4'd0, 4'd1, 4'd2: read_tag[`MGW_TAG_WEIGHT] = cfg_reg[`MGW_CFG_W1];
      4'd3, 4'd4:       read_tag[`MGW_TAG_WEIGHT] = cfg_reg[`MGW_CFG_W2];
      4'd5, 4'd6:       read_tag[`MGW_TAG_WEIGHT] = cfg_reg[`MGW_CFG_W3];
      4'd7, 4'd8:       read_tag[`MGW_TAG_WEIGHT] = cfg_reg[`MGW_CFG_W4];
      4'd9, 4'd10:      read_tag[`MGW_TAG_WEIGHT] = cfg_reg[`MGW_CFG_W5];
      default:          read_tag[`MGW_TAG_WEIGHT] = cfg_reg[`MGW_CFG_W6];
    endcase
    case (half_next[HALF_W-1:1])
      3'd0:    read_tag[`MGW_TAG_THRESH] = cfg_reg[`MGW_CFG_T1];
      3'd1:    read_tag[`MGW_TAG_THRESH] = cfg_reg[`MGW_CFG_T2];
      3'd2:    read_tag[`MGW_TAG_THRESH] = cfg_reg[`MGW_CFG_T3];
      3'd3:    read_tag[`MGW_TAG_THRESH] = cfg_reg[`MGW_CFG_T4];
      3'd4:    read_tag[`MGW_TAG_THRESH] = cfg_reg[`MGW_CFG_T5];
      default: read_tag[`MGW_TAG_THRESH] = cfg_reg[`MGW_CFG_T6];
    endcase

    // A start reads half 0 of its own record
    if (start) begin
      read_tag[`MGW_TAG_VETO]   = (start_cfg[`MGW_CFG_WINDOW] != 3'd0);
      read_tag[`MGW_TAG_WEIGHT] = start_cfg[`MGW_CFG_W1];
      read_tag[`MGW_TAG_THRESH] = start_cfg[`MGW_CFG_T1];
    end
  end

  // Collect the success and change flags of a half
  always @(posedge clk) begin
    if (!rst_n) begin
      ok_reg      <= 1'b0;
      prev_ok_reg <= 1'b0;
      changed_reg <= 1'b0;
    end else if (flag_valid) begin
      if (flag_first) begin
        prev_ok_reg <= ok_reg;
        ok_reg      <= flag_ok;
        changed_reg <= flag_changed;
      end else begin
        ok_reg      <= ok_reg && flag_ok;
        changed_reg <= changed_reg || flag_changed;
      end
    end
  end

  // Accumulate the counts of a half
  // Skipped halves return no results, so at decode end these registers still hold the counts of
  // the last half run.
  assign half_fails  = (count_first ? {CNT_W{1'b0}} : fails_reg) + count_fails;
  assign half_vetoes = (count_first ? {CNT_W{1'b0}} : vetoes_reg) + count_vetoes;

  always @* begin : p_corr_sum
    integer group;
    ones_next  = count_first ? {CORR_W{1'b0}} : ones_reg;
    zeros_next = count_first ? {CORR_W{1'b0}} : zeros_reg;
    for (group = 0; group < GROUPS; group = group + 1) begin
      ones_next  = ones_next + {{(CORR_W - GROUP_W) {1'b0}}, count_ones[group*GROUP_W+:GROUP_W]};
      zeros_next = zeros_next + {{(CORR_W - GROUP_W) {1'b0}}, count_zeros[group*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    if (count_valid) begin
      fails_reg  <= half_fails;
      vetoes_reg <= half_vetoes;
      ones_reg   <= ones_next;
      zeros_reg  <= zeros_next;
    end
  end

  // Report the finished frame
  assign done_set    = set_reg;
  assign done_seq    = seq_reg;
  assign done_stamp  = stamp_reg;
  assign done_halves = runs_reg;
  assign done_early  = early_reg;
  assign done_mode   = cfg_reg[`MGW_CFG_MODE];
  assign done_fails  = fails_reg;
  assign corr_ones   = ones_reg;
  assign corr_zeros  = zeros_reg;

endmodule
