// Bit marking and attempt choice

`include "mgw_defs.vh"

module mgw_sabm #(
    parameter HARD = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                              in_valid,
    input wire                              in_first_lo,
    input wire                              in_first_hi,
    input wire                              in_force,
    input wire [         `MGW_WEIGHT_W-1:0] in_weight,
    input wire [         `MGW_THRESH_W-1:0] in_thresh,
    input wire                              in_veto_en,
    input wire [`MGW_N*`MGW_CH_W(HARD)-1:0] in_ch,
    input wire [`MGW_N*`MGW_ST_W(HARD)-1:0] in_st,

    output wire                  y_valid,
    output wire [    `MGW_N-1:0] y,
    output wire [`MGW_POS_W-1:0] lr_pos,

    input wire                  bdd_valid,
    input wire                  a_ok,
    input wire                  a_flip0_en,
    input wire [`MGW_POS_W-1:0] a_flip0_pos,
    input wire                  a_flip1_en,
    input wire [`MGW_POS_W-1:0] a_flip1_pos,
    input wire                  b_ok,
    input wire                  b_flip0_en,
    input wire [`MGW_POS_W-1:0] b_flip0_pos,
    input wire                  b_flip1_en,
    input wire [`MGW_POS_W-1:0] b_flip1_pos,

    output wire out_early_valid,
    output wire out_early_ok,
    output wire out_early_changed,

    output wire                              out_valid,
    output wire [`MGW_N*`MGW_ST_W(HARD)-1:0] out_st,
    output wire                              out_ok,
    output wire                              out_changed,
    output wire                              out_vetoed,
    output wire [            `MGW_CNT_W-1:0] out_ones,
    output wire [            `MGW_CNT_W-1:0] out_zeros,
    output wire [            `MGW_CNT_W-2:0] out_ones_lo,
    output wire [            `MGW_CNT_W-2:0] out_zeros_lo
);

  localparam integer N = `MGW_N;
  localparam integer CH_W = `MGW_CH_W(HARD);
  localparam integer ST_W = `MGW_ST_W(HARD);
  localparam integer POS_W = `MGW_POS_W;
  localparam integer CNT_W = `MGW_CNT_W;
  localparam integer HALF_N = N / 2;
  localparam integer HALF_CNT_W = CNT_W - 1;
  localparam integer MAG_W = 6;
  localparam integer LR_STAGE = 3;
  localparam integer LAST_PASS_STAGE = 8;

  // Bundle carried from stage 1 to the choice: channel signs, hard inputs, forced failure,
  // then (soft) input-change flag and veto enable
  localparam integer BUNDLE_SIGN = 0;
  localparam integer BUNDLE_Y = N;
  localparam integer BUNDLE_FORCE = 2 * N;
  localparam integer BUNDLE_CHANGED = 2 * N + 1;
  localparam integer BUNDLE_VETO = 2 * N + 2;
  localparam integer BUNDLE_W = (HARD != 0) ? 2 * N + 1 : 2 * N + 3;
  localparam integer MARK_STAGE = 2;
  localparam integer CHANGE_GROUPS = 16;
  localparam integer CHANGE_GROUP_W = N / CHANGE_GROUPS;

  // Stage valids, free clock
  reg [LAST_PASS_STAGE-1:1] stage_valid_reg;
  reg                       choice_valid_reg;
  reg                       out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg  <= {(LAST_PASS_STAGE - 1) {1'b0}};
      choice_valid_reg <= 1'b0;
      out_valid_reg    <= 1'b0;
    end else begin
      stage_valid_reg  <= {stage_valid_reg[LAST_PASS_STAGE-2:1], in_valid};
      choice_valid_reg <= bdd_valid;
      out_valid_reg    <= choice_valid_reg;
    end
  end

  // Gate stage 1
  wire first_clk;

  mgw_clock_gate u_first_gate (
      .clk    (clk),
      .en     (in_valid),
      .test_en(1'b0),
      .gclk   (first_clk)
  );

  wire [N-1:0] y_next;
  wire [N-1:0] sign_next;
  reg [N-1:0] y_reg;
  reg [N-1:0] sign_reg;
  reg force_reg;

  // Spread the first-decode flag over the two halves of the codeword
  wire [N-1:0] first = {{HALF_N{in_first_hi}}, {HALF_N{in_first_lo}}};
  wire [BUNDLE_W-1:0] bundle_pipe[1:LAST_PASS_STAGE];
  wire [POS_W-1:0] lr_pipe[LR_STAGE:LAST_PASS_STAGE];
  // The hard build carries no marks, so these stay unused there.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] hr_pipe[MARK_STAGE:LAST_PASS_STAGE];
  wire [N-1:0] hr_next;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (HARD == 0) begin : g_soft_in
      wire [      N*MAG_W-1:0] mag_next;
      wire [            N-1:0] diff_next;
      reg  [      N*MAG_W-1:0] mag_reg;
      wire [CHANGE_GROUPS-1:0] changed_group_next;
      reg  [`MGW_THRESH_W-1:0] thresh_reg;
      reg  [CHANGE_GROUPS-1:0] changed_group_reg;
      reg                      veto_reg;

      // Scale the reliability of every position
      genvar pos;
      for (pos = 0; pos < N; pos = pos + 1) begin : g_pos
        wire [ CH_W-1:0] ch_word = in_ch[pos*CH_W+:CH_W];
        wire [ ST_W-1:0] st_word = in_st[pos*ST_W+:ST_W];
        wire             sign = ch_word[`MGW_CH_SIGN];
        wire [MAG_W-1:0] ch_mag = {{(MAG_W - 3) {1'b0}}, ch_word[`MGW_CH_MAG]};
        wire [MAG_W-1:0] weight = {{(MAG_W - `MGW_WEIGHT_W) {1'b0}}, in_weight};
        wire             stored_h = st_word[`MGW_ST_H];

        // In a first decode the state store is stale, so the channel sign stands in for h
        wire             reference_h = first[pos] ? sign : stored_h;

        // Form |SR| for each sign case in parallel, not by signed adds, to keep stage 1 short
        wire             no_weight = first[pos] || !st_word[`MGW_ST_F];
        wire             agree = stored_h == sign;
        wire             weight_wins = weight >= ch_mag;
        wire [MAG_W-1:0] sum = weight + ch_mag;
        wire [MAG_W-1:0] weight_less = weight - ch_mag;
        wire [MAG_W-1:0] channel_less = ch_mag - weight;
        wire             zero_channel = ch_mag == {MAG_W{1'b0}};

        assign y_next[pos] = no_weight ? (zero_channel ? reference_h : sign)
                           : (agree || !weight_wins) ? sign : stored_h;
        assign mag_next[pos*MAG_W+:MAG_W] = no_weight ? ch_mag
                                          : agree ? sum
                                          : weight_wins ? weight_less : channel_less;
        assign sign_next[pos] = sign;
        assign diff_next[pos] = y_next[pos] ^ reference_h;
      end

      // Reduce the change flags by groups in stage 1 and finish the OR on the way to stage 2,
      // because the weight reaches stage 1 late through its fan-out to every lane.
      genvar group;
      for (group = 0; group < CHANGE_GROUPS; group = group + 1) begin : g_changed
        assign changed_group_next[group] = |diff_next[group*CHANGE_GROUP_W+:CHANGE_GROUP_W];
      end

      always @(posedge first_clk) begin
        mag_reg           <= mag_next;
        thresh_reg        <= in_thresh;
        changed_group_reg <= changed_group_next;
        veto_reg          <= in_veto_en;
      end

      assign bundle_pipe[1] = {veto_reg, |changed_group_reg, force_reg, y_reg, sign_reg};

      // Mark the highly reliable positions
      genvar mark;
      for (mark = 0; mark < N; mark = mark + 1) begin : g_mark
        assign hr_next[mark] = mag_reg[mark*MAG_W+:MAG_W] >= thresh_reg;
      end

      // Search the least reliable position
      mgw_lr_search #(
          .MAG_W(MAG_W)
      ) u_lr_search (
          .clk      (clk),
          .in_valid (stage_valid_reg[1]),
          .mid_valid(stage_valid_reg[2]),
          .in_mag   (mag_reg),
          .out_pos  (lr_pipe[LR_STAGE])
      );
    end else begin : g_hard_in
      // The hard build has no reliabilities and no second attempt.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_soft = ^{
        in_weight,
        in_thresh,
        in_veto_en,
        b_ok,
        b_flip0_en,
        b_flip0_pos,
        b_flip1_en,
        b_flip1_pos
      };
      /* verilator lint_on UNUSEDSIGNAL */

      // Take the stored decision, or the channel bit in a first decode
      assign y_next = (first & in_ch) | (~first & in_st);
      assign sign_next = in_ch;
      assign bundle_pipe[1] = {force_reg, y_reg, sign_reg};
      assign lr_pipe[LR_STAGE] = {POS_W{1'b0}};
    end
  endgenerate

  always @(posedge first_clk) begin
    y_reg     <= y_next;
    sign_reg  <= sign_next;
    force_reg <= in_force;
  end

  assign y_valid = stage_valid_reg[1];
  assign y = y_reg;
  assign lr_pos = lr_pipe[LR_STAGE];

  // Carry the bundle to the choice stage
  genvar stage;
  generate
    for (stage = 2; stage <= LAST_PASS_STAGE; stage = stage + 1) begin : g_pass
      wire                stage_clk;
      reg  [BUNDLE_W-1:0] bundle_reg;

      mgw_clock_gate u_gate (
          .clk    (clk),
          .en     (stage_valid_reg[stage-1]),
          .test_en(1'b0),
          .gclk   (stage_clk)
      );

      always @(posedge stage_clk) begin
        bundle_reg <= bundle_pipe[stage-1];
      end

      assign bundle_pipe[stage] = bundle_reg;

      if (HARD == 0) begin : g_hr
        reg [N-1:0] hr_reg;

        if (stage == MARK_STAGE) begin : g_first_mark
          always @(posedge stage_clk) begin
            hr_reg <= hr_next;
          end
        end else begin : g_next_mark
          always @(posedge stage_clk) begin
            hr_reg <= hr_pipe[stage-1];
          end
        end

        assign hr_pipe[stage] = hr_reg;
      end

      if (HARD == 0 && stage > LR_STAGE) begin : g_lr
        reg [POS_W-1:0] lr_reg;

        always @(posedge stage_clk) begin
          lr_reg <= lr_pipe[stage-1];
        end

        assign lr_pipe[stage] = lr_reg;
      end
    end
  endgenerate

  // Decode a flip position into a mask
  function [N-1:0] flip_mask;
    input enable;
    input [POS_W-1:0] position;
    begin
      flip_mask = enable ? ({{(N - 1) {1'b0}}, 1'b1} << position) : {N{1'b0}};
    end
  endfunction

  wire [BUNDLE_W-1:0] last_bundle = bundle_pipe[LAST_PASS_STAGE];
  wire [N-1:0] last_y = last_bundle[BUNDLE_Y+:N];
  wire [N-1:0] last_sign = last_bundle[BUNDLE_SIGN+:N];
  wire last_force = last_bundle[BUNDLE_FORCE];
  wire [N-1:0] net_a = flip_mask(a_flip0_en, a_flip0_pos) ^ flip_mask(a_flip1_en, a_flip1_pos);

  // Tell from the positions whether an attempt flips any bit, because the flips themselves
  // come too late behind the veto for an OR over all of them.
  wire a_moves = (a_flip0_en ^ a_flip1_en) || (a_flip0_en && (a_flip0_pos != a_flip1_pos));
  wire [N-1:0] flips;
  wire ok_next;
  wire vetoed_next;
  wire changed_next;

  generate
    if (HARD == 0) begin : g_soft_choice
      wire [N-1:0] last_hr = hr_pipe[LAST_PASS_STAGE];
      wire veto_en = last_bundle[BUNDLE_VETO];
      wire [N-1:0] lr_mask = flip_mask(1'b1, lr_pipe[LAST_PASS_STAGE]);
      wire [N-1:0] b_mask0 = flip_mask(b_flip0_en, b_flip0_pos);
      wire [N-1:0] b_mask1 = flip_mask(b_flip1_en, b_flip1_pos);
      wire [N-1:0] net_b = lr_mask ^ b_mask0 ^ b_mask1;

      // Reject an attempt that flips a marked bit
      wire veto_a = veto_en && |(net_a & last_hr);
      wire veto_b = veto_en && |(net_b & last_hr);

      // Choose between the attempts
      // A forced failure takes neither and reports no veto.
      wire use_a = !last_force && a_ok && !veto_a;
      wire use_b = !last_force && !a_ok && b_ok && !veto_b;

      assign flips = (use_a ? net_a : {N{1'b0}}) | (use_b ? net_b : {N{1'b0}});
      assign ok_next = use_a || use_b;
      assign vetoed_next = !last_force && (a_ok ? veto_a : (b_ok && veto_b));

      // A retry that is taken always moves a bit. If its flips undid the least reliable bit
      // alone, the input would be a codeword, and attempt A would have succeeded.
      assign changed_next = last_bundle[BUNDLE_CHANGED] || (use_a && a_moves) || use_b;
    end else begin : g_hard_choice
      wire use_a = !last_force && a_ok;

      assign flips = use_a ? net_a : {N{1'b0}};
      assign ok_next = use_a;
      assign vetoed_next = 1'b0;
      assign changed_next = use_a && a_moves;
    end
  endgenerate

  // Register the new state
  wire         choice_clk;
  wire [N-1:0] h_next = last_y ^ flips;
  reg  [N-1:0] h_reg;
  reg  [N-1:0] choice_sign_reg;
  reg          ok_reg;
  reg          vetoed_reg;
  reg          changed_reg;

  mgw_clock_gate u_choice_gate (
      .clk    (clk),
      .en     (bdd_valid),
      .test_en(1'b0),
      .gclk   (choice_clk)
  );

  always @(posedge choice_clk) begin
    h_reg           <= h_next;
    choice_sign_reg <= last_sign;
    ok_reg          <= ok_next;
    vetoed_reg      <= vetoed_next;
    changed_reg     <= changed_next;
  end

  // Count corrected ones and zeros in each half
  wire [         N-1:0] corrected_ones = choice_sign_reg & ~h_reg;
  wire [         N-1:0] corrected_zeros = ~choice_sign_reg & h_reg;
  wire [HALF_CNT_W-1:0] ones_lo_next;
  wire [HALF_CNT_W-1:0] ones_hi_next;
  wire [HALF_CNT_W-1:0] zeros_lo_next;
  wire [HALF_CNT_W-1:0] zeros_hi_next;

  mgw_popcount #(
      .WIDTH(HALF_N),
      .OUT_W(HALF_CNT_W)
  ) u_ones_lo (
      .in_bits  (corrected_ones[0+:HALF_N]),
      .out_count(ones_lo_next)
  );

  mgw_popcount #(
      .WIDTH(HALF_N),
      .OUT_W(HALF_CNT_W)
  ) u_ones_hi (
      .in_bits  (corrected_ones[HALF_N+:HALF_N]),
      .out_count(ones_hi_next)
  );

  mgw_popcount #(
      .WIDTH(HALF_N),
      .OUT_W(HALF_CNT_W)
  ) u_zeros_lo (
      .in_bits  (corrected_zeros[0+:HALF_N]),
      .out_count(zeros_lo_next)
  );

  mgw_popcount #(
      .WIDTH(HALF_N),
      .OUT_W(HALF_CNT_W)
  ) u_zeros_hi (
      .in_bits  (corrected_zeros[HALF_N+:HALF_N]),
      .out_count(zeros_hi_next)
  );

  // Add the halves for the totals
  wire [     CNT_W-1:0] ones_next = {1'b0, ones_lo_next} + {1'b0, ones_hi_next};
  wire [     CNT_W-1:0] zeros_next = {1'b0, zeros_lo_next} + {1'b0, zeros_hi_next};

  // Register the results
  wire                  out_clk;
  reg  [         N-1:0] out_h_reg;
  reg                   out_ok_reg;
  reg                   out_vetoed_reg;
  reg                   out_changed_reg;
  reg  [     CNT_W-1:0] out_ones_reg;
  reg  [     CNT_W-1:0] out_zeros_reg;
  reg  [HALF_CNT_W-1:0] out_ones_lo_reg;
  reg  [HALF_CNT_W-1:0] out_zeros_lo_reg;

  mgw_clock_gate u_out_gate (
      .clk    (clk),
      .en     (choice_valid_reg),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  always @(posedge out_clk) begin
    out_h_reg        <= h_reg;
    out_ok_reg       <= ok_reg;
    out_vetoed_reg   <= vetoed_reg;
    out_changed_reg  <= changed_reg;
    out_ones_reg     <= ones_next;
    out_zeros_reg    <= zeros_next;
    out_ones_lo_reg  <= ones_lo_next;
    out_zeros_lo_reg <= zeros_lo_next;
  end

  // Pack the state, with every success flag equal to ok
  genvar pos_out;
  generate
    for (pos_out = 0; pos_out < N; pos_out = pos_out + 1) begin : g_out
      if (HARD == 0) begin : g_soft_st
        assign out_st[pos_out*ST_W+`MGW_ST_H] = out_h_reg[pos_out];
        assign out_st[pos_out*ST_W+`MGW_ST_F] = out_ok_reg;
      end else begin : g_hard_st
        assign out_st[pos_out] = out_h_reg[pos_out];
      end
    end
  endgenerate

  // Give the success and change flags from the choice registers, a cycle ahead of the outputs
  assign out_early_valid = choice_valid_reg;
  assign out_early_ok = ok_reg;
  assign out_early_changed = changed_reg;

  assign out_valid = out_valid_reg;
  assign out_ok = out_ok_reg;
  assign out_changed = out_changed_reg;
  assign out_vetoed = out_vetoed_reg;
  assign out_ones = out_ones_reg;
  assign out_zeros = out_zeros_reg;
  assign out_ones_lo = out_ones_lo_reg;
  assign out_zeros_lo = out_zeros_lo_reg;

endmodule
