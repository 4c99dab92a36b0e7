// Slot scheduler

`include "mgw_defs.vh"

module mgw_sched #(
    parameter HARD  = 0,
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    output wire [`MGW_STAMP_W-1:0] time_now,

    input wire                    fill_done,
    input wire [  `MGW_SET_W-1:0] fill_rec_set,
    input wire [  `MGW_SEQ_W-1:0] fill_rec_seq,
    input wire [`MGW_STAMP_W-1:0] fill_rec_stamp,
    input wire [  `MGW_CFG_W-1:0] fill_rec_cfg,

    input  wire                       sc_done,
    input  wire [`MGW_SC_BLOCK_W-1:0] fill_rec_block,
    input  wire                       chain_break,
    output wire                       flush_end,

    input  wire [ `MGW_SETS-1:0] st_busy,
    output wire                  dec_start,
    output wire [`MGW_SET_W-1:0] dec_start_set,
    output wire                  dec_drop,
    output wire [`MGW_SET_W-1:0] dec_drop_set,
    input  wire                  eg_drain,
    input  wire [`MGW_SET_W-1:0] eg_drain_set,

    output wire                  rd_req_valid,
    output wire [`MGW_TAG_W-1:0] rd_req_tag,

    input wire             res_early_valid,
    input wire [LANES-1:0] res_early_ok,
    input wire [LANES-1:0] res_early_changed,

    input wire                        res_valid,
    input wire [      `MGW_TAG_W-1:0] res_tag,
    input wire [           LANES-1:0] res_ok,
    input wire [           LANES-1:0] res_vetoed,
    input wire [LANES*`MGW_CNT_W-1:0] res_ones,
    input wire [LANES*`MGW_CNT_W-1:0] res_zeros,
    input wire [         LANES*8-1:0] res_ones_lo,
    input wire [         LANES*8-1:0] res_zeros_lo,

    output wire                    done_valid,
    output wire [  `MGW_SET_W-1:0] done_set,
    output wire [  `MGW_SEQ_W-1:0] done_seq,
    output wire [`MGW_STAMP_W-1:0] done_stamp,
    output wire                    done_due,
    output wire                    done_mode,

    output wire                  status_valid,
    output wire [           3:0] status_halves,
    output wire                  status_early,
    output wire [`MGW_CNT_W-1:0] status_fails,

    output wire                       copy_valid,
    output wire [`MGW_SC_BLOCK_W-1:0] copy_block,
    output wire [     `MGW_SEQ_W-1:0] copy_seq,
    output wire [   `MGW_STAMP_W-1:0] copy_stamp,
    output wire [                3:0] copy_decodes,
    output wire                       copy_chain_start,
    output wire                       copy_chain_end,
    output wire                       copy_status_valid,
    output wire [     `MGW_CNT_W-1:0] copy_fails,
    output wire                       copy_forced,

    output wire                   ev_drop_decode,
    output wire                   ev_half_valid,
    output wire [`MGW_ITER_W-1:0] ev_half_iter,
    output wire [ `MGW_CNT_W-1:0] ev_half_fails,
    output wire [ `MGW_CNT_W-1:0] ev_half_vetoes,
    output wire                   ev_corr_valid,
    output wire [`MGW_CORR_W-1:0] ev_corr_ones,
    output wire [`MGW_CORR_W-1:0] ev_corr_zeros
);

  localparam integer SET_W = `MGW_SET_W;
  localparam integer SEQ_W = `MGW_SEQ_W;
  localparam integer STAMP_W = `MGW_STAMP_W;
  localparam integer CFG_W = `MGW_CFG_W;
  localparam integer CNT_W = `MGW_CNT_W;
  localparam integer CORR_W = `MGW_CORR_W;
  localparam integer TAG_W = `MGW_TAG_W;
  localparam integer HALVES_W = 4;
  localparam integer HALF_W = `MGW_HALF_W;
  localparam integer ITER_W = `MGW_ITER_W;
  localparam integer PHASE_W = 4;
  localparam integer CHAN_BIT = 4;
  localparam integer GROUP = 4;
  localparam integer GROUPS = (LANES + GROUP - 1) / GROUP;
  localparam integer GROUP_W = CNT_W + 2;
  localparam integer LO_CNT_W = 8;
  localparam integer LO_W = LO_CNT_W + 2;
  localparam [PHASE_W-1:0] LAST_PHASE = {PHASE_W{1'b1}};
  localparam integer REQ_LEAD_N = `MGW_FB_REQ_LEAD;
  localparam [CHAN_BIT:0] REQ_LEAD = REQ_LEAD_N[CHAN_BIT:0];
  localparam [PHASE_W-1:0] EDGE_PHASE = LAST_PHASE - REQ_LEAD[PHASE_W-1:0] + 1'b1;
  localparam [PHASE_W-1:0] RECORD_PHASE = EDGE_PHASE - 1'b1;
  localparam integer FLAG_LAG_N = `MGW_FB_RD_LAT + `MGW_LANE_FLAG_LAT + 1;
  localparam [CHAN_BIT:0] FLAG_LAG = FLAG_LAG_N[CHAN_BIT:0];
  localparam [STAMP_W-1:0] LAUNCH_4 = `MGW_LAUNCH;
  localparam [STAMP_W-1:0] LAUNCH_6 = `MGW_LAUNCH_6;
  localparam integer OLD_AGE_N = `MGW_START_6 + 1 - `MGW_FB_REQ_LEAD;
  localparam [STAMP_W-1:0] OLD_AGE = OLD_AGE_N[STAMP_W-1:0];
  localparam integer DUE_AHEAD_N = `MGW_FB_REQ_LEAD + 1;
  localparam [STAMP_W-1:0] DUE_AHEAD = DUE_AHEAD_N[STAMP_W-1:0];

  // Cycle counter
  // The slot edge, the channel and the stripe of the request come from registers of their own,
  // because they select the read enables of every frame-store bank.
  reg  [STAMP_W-1:0] time_reg;
  reg                slot_edge_reg;
  reg                record_edge_reg;
  reg                next_chan_reg;
  reg  [PHASE_W-1:0] next_stripe_reg;
  wire [STAMP_W-1:0] time_next = time_reg + 1'b1;
  wire [ CHAN_BIT:0] phase_request = time_next[CHAN_BIT:0] + REQ_LEAD;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg        <= {STAMP_W{1'b0}};
      slot_edge_reg   <= 1'b0;
      record_edge_reg <= 1'b0;
      next_chan_reg   <= 1'b0;
      next_stripe_reg <= REQ_LEAD[PHASE_W-1:0];
    end else begin
      time_reg        <= time_next;
      slot_edge_reg   <= (time_next[PHASE_W-1:0] == EDGE_PHASE);
      record_edge_reg <= (time_next[PHASE_W-1:0] == RECORD_PHASE);
      next_chan_reg   <= phase_request[CHAN_BIT];
      next_stripe_reg <= phase_request[PHASE_W-1:0];
    end
  end

  assign time_now = time_reg;

  // The start decision is taken two cycles before the slot start, in the cycle of the request
  // for its first read. st_busy is sampled there together with egress's drain of that cycle,
  // which gives the busy flags of the cycle before the slot start.
  wire slot_edge = slot_edge_reg;
  wire next_chan = next_chan_reg;

  // Hold the pending frame
  reg pend_valid_reg;
  reg pend_valid_next;
  reg pend_second_reg;
  reg pend_second_next;
  reg [SET_W-1:0] pend_set_reg;
  reg [SEQ_W-1:0] pend_seq_reg;
  reg [STAMP_W-1:0] pend_stamp_reg;
  reg [CFG_W-1:0] pend_cfg_reg;

  // The record registers take their enable from a copy of the pending flag, so that the flag in
  // the start decision drives few loads. Synthesis must not merge the copy.
  (* keep *) reg pend_hold_reg;

  // Staircase blocks go to the step sequencer alone
  wire frame_done = fill_done && !fill_rec_cfg[`MGW_CFG_STAIR];

  wire rec_valid = frame_done || pend_valid_reg;
  wire rec_second = !frame_done && pend_second_reg;
  wire [SET_W-1:0] rec_set = frame_done ? fill_rec_set : pend_set_reg;
  wire [CFG_W-1:0] rec_cfg = frame_done ? fill_rec_cfg : pend_cfg_reg;

  // Age the pending frame a cycle ahead
  // The flag describes the stamp that the record registers hold in the next cycle. The ingress
  // record is stable for several cycles before fill_done, so the flag also holds for a frame
  // whose fill_done comes in that cycle. The flag asks whether the slot start two cycles after
  // the decision comes after t0 + START_6.
  wire [STAMP_W-1:0] stamp_ahead = pend_hold_reg ? pend_stamp_reg : fill_rec_stamp;
  reg old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      old_reg <= 1'b0;
    end else begin
      old_reg <= (time_next - stamp_ahead >= OLD_AGE);
    end
  end

  // A six-iteration frame counts its slot starts only after t0 + START_6
  wire rec_ready = (rec_cfg[`MGW_CFG_MODE] != `MGW_MODE_6) || old_reg;
  wire rec_edge = slot_edge && rec_ready;

  // Start or drop at a slot edge
  wire [1:0] chan_free;
  wire set_drained = eg_drain && (eg_drain_set == rec_set);
  wire set_free = !st_busy[rec_set] || set_drained;
  wire launch = rec_edge && rec_valid && chan_free[next_chan] && set_free;
  wire drop = rec_edge && rec_valid && !launch && rec_second;
  wire [1:0] chan_start = {launch && next_chan, launch && !next_chan};

  always @* begin
    pend_valid_next  = pend_valid_reg;
    pend_second_next = pend_second_reg;
    if (launch || drop) begin
      pend_valid_next  = 1'b0;
      pend_second_next = 1'b0;
    end else if (frame_done) begin
      pend_valid_next  = 1'b1;
      pend_second_next = rec_edge;
    end else if (rec_edge && pend_valid_reg) begin
      pend_second_next = 1'b1;
    end
  end

  // Register the start and drop twice, so that they reach the slot start
  reg launch_reg;
  reg drop_reg;
  reg [SET_W-1:0] decide_set_reg;
  reg dec_start_reg;
  reg [SET_W-1:0] dec_start_set_reg;
  reg dec_drop_reg;
  reg [SET_W-1:0] dec_drop_set_reg;
  reg ev_drop_decode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg     <= 1'b0;
      pend_second_reg    <= 1'b0;
      launch_reg         <= 1'b0;
      drop_reg           <= 1'b0;
      decide_set_reg     <= {SET_W{1'b0}};
      dec_start_reg      <= 1'b0;
      dec_start_set_reg  <= {SET_W{1'b0}};
      dec_drop_reg       <= 1'b0;
      dec_drop_set_reg   <= {SET_W{1'b0}};
      ev_drop_decode_reg <= 1'b0;
    end else begin
      pend_valid_reg     <= pend_valid_next;
      pend_second_reg    <= pend_second_next;
      launch_reg         <= launch;
      drop_reg           <= drop;
      decide_set_reg     <= rec_set;
      dec_start_reg      <= launch_reg;
      dec_start_set_reg  <= decide_set_reg;
      dec_drop_reg       <= drop_reg;
      dec_drop_set_reg   <= decide_set_reg;
      ev_drop_decode_reg <= drop_reg;
    end
  end

  assign dec_start      = dec_start_reg;
  assign dec_start_set  = dec_start_set_reg;
  assign dec_drop       = dec_drop_reg;
  assign dec_drop_set   = dec_drop_set_reg;
  assign ev_drop_decode = ev_drop_decode_reg;

  // Copy the pending flag for the record loads
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_hold_reg <= 1'b0;
    end else begin
      pend_hold_reg <= pend_valid_next;
    end
  end

  // Latch the new frame record
  // The record registers follow the ingress record while no frame is pending, so that they load
  // without the fill flag, which stays off the many enables. A new frame only comes once the last
  // one has started or been dropped, and a started frame finds its record here a cycle later.
  always @(posedge clk) begin
    if (!pend_hold_reg) begin
      pend_set_reg   <= fill_rec_set;
      pend_seq_reg   <= fill_rec_seq;
      pend_stamp_reg <= fill_rec_stamp;
      pend_cfg_reg   <= fill_rec_cfg;
    end
  end

  // Register the early flags of one stripe
  // The lanes sit across the die, so their flags get a cycle of their own before the stop test.
  // The channel and stripe follow from the counter, because a stripe read in cycle T returns
  // its flags here in T + FLAG_LAG.
  reg flag_valid_reg;
  reg flag_chan_reg;
  reg flag_first_reg;
  reg flag_last_reg;
  reg [LANES-1:0] flag_ok_reg;
  reg [LANES-1:0] flag_changed_reg;
  wire [CHAN_BIT:0] flag_time = time_next[CHAN_BIT:0] - FLAG_LAG;

  always @(posedge clk) begin
    if (!rst_n) begin
      flag_valid_reg <= 1'b0;
    end else begin
      flag_valid_reg <= res_early_valid;
    end
  end

  always @(posedge clk) begin
    flag_chan_reg    <= flag_time[CHAN_BIT];
    flag_first_reg   <= (flag_time[PHASE_W-1:0] == {PHASE_W{1'b0}});
    flag_last_reg    <= (flag_time[PHASE_W-1:0] == LAST_PHASE);
    flag_ok_reg      <= res_early_ok;
    flag_changed_reg <= res_early_changed;
  end

  wire flag_ok = &flag_ok_reg;
  wire flag_changed = |flag_changed_reg;

  // Reduce the results of one stripe
  wire result_first = (res_tag[`MGW_TAG_STRIPE] == {PHASE_W{1'b0}});
  wire result_last = (res_tag[`MGW_TAG_STRIPE] == LAST_PHASE);
  // The low half bit (row or column) does not matter for the iteration.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALF_W-1:0] result_half = res_tag[`MGW_TAG_HALF];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CNT_W-1:0] result_fails;
  wire [CNT_W-1:0] result_vetoes;

  mgw_popcount #(
      .WIDTH(LANES),
      .OUT_W(CNT_W)
  ) u_fails (
      .in_bits  (~res_ok),
      .out_count(result_fails)
  );

  mgw_popcount #(
      .WIDTH(LANES),
      .OUT_W(CNT_W)
  ) u_vetoes (
      .in_bits  (res_vetoed),
      .out_count(result_vetoes)
  );

  reg [GROUPS*GROUP_W-1:0] result_ones;
  reg [GROUPS*GROUP_W-1:0] result_zeros;
  reg [GROUPS*LO_W-1:0] result_ones_lo;
  reg [GROUPS*LO_W-1:0] result_zeros_lo;

  always @* begin : p_group_sum
    integer group;
    integer member;
    integer lane;
    result_ones     = {GROUPS * GROUP_W{1'b0}};
    result_zeros    = {GROUPS * GROUP_W{1'b0}};
    result_ones_lo  = {GROUPS * LO_W{1'b0}};
    result_zeros_lo = {GROUPS * LO_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP; member = member + 1) begin
        lane = group * GROUP + member;
        if (lane < LANES) begin
          result_ones[group*GROUP_W+:GROUP_W] = result_ones[group*GROUP_W+:GROUP_W] +
              {2'b00, res_ones[lane*CNT_W+:CNT_W]};
          result_zeros[group*GROUP_W+:GROUP_W] = result_zeros[group*GROUP_W+:GROUP_W] +
              {2'b00, res_zeros[lane*CNT_W+:CNT_W]};
          result_ones_lo[group*LO_W+:LO_W] = result_ones_lo[group*LO_W+:LO_W] +
              {2'b00, res_ones_lo[lane*LO_CNT_W+:LO_CNT_W]};
          result_zeros_lo[group*LO_W+:LO_W] = result_zeros_lo[group*LO_W+:LO_W] +
              {2'b00, res_zeros_lo[lane*LO_CNT_W+:LO_CNT_W]};
        end
      end
    end
  end

  // Register the stripe counts
  reg count_valid_reg;
  reg count_chan_reg;
  reg count_first_reg;
  reg count_last_reg;
  reg [ITER_W-1:0] count_iter_reg;
  reg [CNT_W-1:0] count_fails_reg;
  reg [CNT_W-1:0] count_vetoes_reg;
  reg [GROUPS*GROUP_W-1:0] count_ones_reg;
  reg [GROUPS*GROUP_W-1:0] count_zeros_reg;
  reg [GROUPS*LO_W-1:0] count_ones_lo_reg;
  reg [GROUPS*LO_W-1:0] count_zeros_lo_reg;
  reg [TAG_W-1:0] count_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= res_valid;
    end
  end

  wire count_stair = count_tag_reg[`MGW_TAG_STAIR];
  wire count_frame = count_valid_reg && !count_stair;

  always @(posedge clk) begin
    count_chan_reg   <= res_tag[`MGW_TAG_CHAN];
    count_first_reg  <= result_first;
    count_last_reg   <= result_last;
    count_iter_reg   <= result_half[HALF_W-1:1];
    count_fails_reg  <= result_fails;
    count_vetoes_reg <= result_vetoes;
    count_ones_reg   <= result_ones;
    count_zeros_reg  <= result_zeros;
  end

  // Register the low-half counts and the tag for the staircase steps
  always @(posedge clk) begin
    count_ones_lo_reg  <= result_ones_lo;
    count_zeros_lo_reg <= result_zeros_lo;
    count_tag_reg      <= res_tag;
  end

  // Channel records
  wire [1:0] chan_read;
  wire [2*TAG_W-1:0] chan_tag;
  wire [2*CNT_W-1:0] chan_half_fails;
  wire [2*CNT_W-1:0] chan_half_vetoes;
  wire [1:0] chan_finish;
  wire [2*SET_W-1:0] chan_done_set;
  wire [2*SEQ_W-1:0] chan_done_seq;
  wire [2*STAMP_W-1:0] chan_done_stamp;
  wire [2*HALVES_W-1:0] chan_done_halves;
  wire [1:0] chan_done_early;
  wire [1:0] chan_done_mode;
  wire [2*CNT_W-1:0] chan_done_fails;
  wire [2*CORR_W-1:0] chan_corr_ones;
  wire [2*CORR_W-1:0] chan_corr_zeros;

  genvar chan;
  generate
    for (chan = 0; chan < 2; chan = chan + 1) begin : g_chan
      mgw_sched_chan #(
          .HARD   (HARD),
          .CHAN   (chan),
          .GROUPS (GROUPS),
          .GROUP_W(GROUP_W)
      ) u_chan (
          .clk         (clk),
          .rst_n       (rst_n),
          .slot_edge   (slot_edge && (next_chan == chan)),
          .record_edge (record_edge_reg && (time_reg[CHAN_BIT] != chan)),
          .start       (chan_start[chan]),
          .start_set   (rec_set),
          .start_cfg   (rec_cfg),
          .late_seq    (pend_seq_reg),
          .late_stamp  (pend_stamp_reg),
          .late_cfg    (pend_cfg_reg),
          .free        (chan_free[chan]),
          .read_valid  (chan_read[chan]),
          .read_tag    (chan_tag[chan*TAG_W+:TAG_W]),
          .flag_valid  (flag_valid_reg && (flag_chan_reg == chan)),
          .flag_first  (flag_first_reg),
          .flag_last   (flag_last_reg),
          .flag_ok     (flag_ok),
          .flag_changed(flag_changed),
          .count_valid (count_frame && (count_chan_reg == chan)),
          .count_first (count_first_reg),
          .count_fails (count_fails_reg),
          .count_vetoes(count_vetoes_reg),
          .count_ones  (count_ones_reg),
          .count_zeros (count_zeros_reg),
          .half_fails  (chan_half_fails[chan*CNT_W+:CNT_W]),
          .half_vetoes (chan_half_vetoes[chan*CNT_W+:CNT_W]),
          .finish      (chan_finish[chan]),
          .done_set    (chan_done_set[chan*SET_W+:SET_W]),
          .done_seq    (chan_done_seq[chan*SEQ_W+:SEQ_W]),
          .done_stamp  (chan_done_stamp[chan*STAMP_W+:STAMP_W]),
          .done_halves (chan_done_halves[chan*HALVES_W+:HALVES_W]),
          .done_early  (chan_done_early[chan]),
          .done_mode   (chan_done_mode[chan]),
          .done_fails  (chan_done_fails[chan*CNT_W+:CNT_W]),
          .corr_ones   (chan_corr_ones[chan*CORR_W+:CORR_W]),
          .corr_zeros  (chan_corr_zeros[chan*CORR_W+:CORR_W])
      );
    end
  endgenerate

  // Request the read of two cycles later
  // The request leaves without a register of its own, as the start and stop decisions of the
  // edge cycle feed it, and every bank column registers its copy.
  reg [TAG_W-1:0] read_tag;

  always @* begin
    read_tag = chan_tag[next_chan*TAG_W+:TAG_W];
    read_tag[`MGW_TAG_STRIPE] = next_stripe_reg;
  end

  // Staircase steps
  wire stair_read;
  wire [TAG_W-1:0] stair_tag;
  wire stair_half_valid;
  wire [ITER_W-1:0] stair_half_iter;
  wire [CNT_W-1:0] stair_half_fails;
  wire [CNT_W-1:0] stair_half_vetoes;
  wire stair_corr_valid;
  wire [CORR_W-1:0] stair_corr_ones;
  wire [CORR_W-1:0] stair_corr_zeros;

  mgw_sched_stair #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W),
      .LO_W   (LO_W)
  ) u_stair (
      .clk              (clk),
      .rst_n            (rst_n),
      .sc_done          (sc_done),
      .fill_rec_block   (fill_rec_block),
      .fill_rec_seq     (fill_rec_seq),
      .fill_rec_stamp   (fill_rec_stamp),
      .fill_rec_cfg     (fill_rec_cfg),
      .chain_break      (chain_break),
      .flush_end        (flush_end),
      .read_valid       (stair_read),
      .read_tag         (stair_tag),
      .count_valid      (count_valid_reg && count_stair),
      .count_first      (count_first_reg),
      .count_tag        (count_tag_reg),
      .count_fails      (count_fails_reg),
      .count_vetoes     (count_vetoes_reg),
      .count_ones       (count_ones_reg),
      .count_zeros      (count_zeros_reg),
      .count_ones_lo    (count_ones_lo_reg),
      .count_zeros_lo   (count_zeros_lo_reg),
      .copy_valid       (copy_valid),
      .copy_block       (copy_block),
      .copy_seq         (copy_seq),
      .copy_stamp       (copy_stamp),
      .copy_decodes     (copy_decodes),
      .copy_chain_start (copy_chain_start),
      .copy_chain_end   (copy_chain_end),
      .copy_status_valid(copy_status_valid),
      .copy_fails       (copy_fails),
      .copy_forced      (copy_forced),
      .half_valid       (stair_half_valid),
      .half_iter        (stair_half_iter),
      .half_fails       (stair_half_fails),
      .half_vetoes      (stair_half_vetoes),
      .corr_valid       (stair_corr_valid),
      .corr_ones        (stair_corr_ones),
      .corr_zeros       (stair_corr_zeros)
  );

  // Share the request port
  // Blocks and frames are never in flight together, so at most one side requests.
  assign rd_req_valid = chan_read[next_chan] || stair_read;
  assign rd_req_tag   = stair_read ? stair_tag : read_tag;

  // Report each half run
  reg ev_half_valid_reg;
  reg [ITER_W-1:0] ev_half_iter_reg;
  reg [CNT_W-1:0] ev_half_fails_reg;
  reg [CNT_W-1:0] ev_half_vetoes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_half_valid_reg  <= 1'b0;
      ev_half_iter_reg   <= {ITER_W{1'b0}};
      ev_half_fails_reg  <= {CNT_W{1'b0}};
      ev_half_vetoes_reg <= {CNT_W{1'b0}};
    end else begin
      ev_half_valid_reg <= count_valid_reg && count_last_reg;
      if (count_valid_reg && count_last_reg) begin
        ev_half_iter_reg   <= count_iter_reg;
        ev_half_fails_reg  <= chan_half_fails[count_chan_reg*CNT_W+:CNT_W];
        ev_half_vetoes_reg <= chan_half_vetoes[count_chan_reg*CNT_W+:CNT_W];
      end
    end
  end

  assign ev_half_valid  = ev_half_valid_reg || stair_half_valid;
  assign ev_half_iter   = stair_half_valid ? stair_half_iter : ev_half_iter_reg;
  assign ev_half_fails  = stair_half_valid ? stair_half_fails : ev_half_fails_reg;
  assign ev_half_vetoes = stair_half_valid ? stair_half_vetoes : ev_half_vetoes_reg;

  // Push the finished frame to egress
  // The two channels finish at different slot edges, so at most one finish is seen at a time.
  // The record leaves two cycles before the decode end F, and the status in F, once the counts
  // of the last half are in.
  wire finish_chan = chan_finish[1];
  wire [STAMP_W-1:0] finish_stamp = chan_done_stamp[finish_chan*STAMP_W+:STAMP_W];

  // Work out each channel's due flag a cycle ahead
  // The flags compare the decode end F with the launch cycle, from the counter, the stamps and
  // the modes alone, so that the channel that finishes only selects between two registers. The
  // record of a running frame is stable long before its finish.
  wire [STAMP_W-1:0] time_at_end = time_next + DUE_AHEAD;
  wire [STAMP_W-1:0] launch_0 = chan_done_mode[0] ? LAUNCH_6 : LAUNCH_4;
  wire [STAMP_W-1:0] launch_1 = chan_done_mode[1] ? LAUNCH_6 : LAUNCH_4;
  reg [1:0] due_ahead_reg;

  always @(posedge clk) begin
    due_ahead_reg[0] <= (time_at_end - chan_done_stamp[0+:STAMP_W] >= launch_0);
    due_ahead_reg[1] <= (time_at_end - chan_done_stamp[STAMP_W+:STAMP_W] >= launch_1);
  end

  wire finish_due = finish_chan ? due_ahead_reg[1] : due_ahead_reg[0];
  reg done_valid_reg;
  reg [SET_W-1:0] done_set_reg;
  reg [SEQ_W-1:0] done_seq_reg;
  reg [STAMP_W-1:0] done_stamp_reg;
  reg done_due_reg;
  reg done_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= |chan_finish;
    end
  end

  // Hold the record without a reset
  // The record is read only with its valid flag, and a reset here would put the rst_n input on
  // the enable of every record bit.
  always @(posedge clk) begin
    if (|chan_finish) begin
      done_set_reg   <= chan_done_set[finish_chan*SET_W+:SET_W];
      done_seq_reg   <= chan_done_seq[finish_chan*SEQ_W+:SEQ_W];
      done_stamp_reg <= finish_stamp;
      done_due_reg   <= finish_due;
      done_mode_reg  <= chan_done_mode[finish_chan];
    end
  end

  assign done_valid = done_valid_reg;
  assign done_set   = done_set_reg;
  assign done_seq   = done_seq_reg;
  assign done_stamp = done_stamp_reg;
  assign done_due   = done_due_reg;
  assign done_mode  = done_mode_reg;

  // Carry the finish to the decode end
  // The half count and early flag are taken with the record, because a frame that starts on
  // the channel at the next edge overwrites them. The counts are taken a cycle before F, when
  // the last stripe of the last half run has been added.
  reg [1:0] status_pipe_reg;
  reg status_valid_reg;
  reg status_chan_reg;
  reg [HALVES_W-1:0] status_halves_reg;
  reg status_early_reg;
  reg [CNT_W-1:0] status_fails_reg;
  reg ev_corr_valid_reg;
  reg [CORR_W-1:0] ev_corr_ones_reg;
  reg [CORR_W-1:0] ev_corr_zeros_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_pipe_reg   <= 2'b00;
      status_valid_reg  <= 1'b0;
      ev_corr_valid_reg <= 1'b0;
    end else begin
      status_pipe_reg   <= {status_pipe_reg[0], |chan_finish};
      status_valid_reg  <= status_pipe_reg[1];
      ev_corr_valid_reg <= status_pipe_reg[1];
    end
  end

  always @(posedge clk) begin
    if (|chan_finish) begin
      status_chan_reg   <= finish_chan;
      status_halves_reg <= chan_done_halves[finish_chan*HALVES_W+:HALVES_W];
      status_early_reg  <= chan_done_early[finish_chan];
    end
    if (status_pipe_reg[1]) begin
      status_fails_reg  <= chan_done_fails[status_chan_reg*CNT_W+:CNT_W];
      ev_corr_ones_reg  <= chan_corr_ones[status_chan_reg*CORR_W+:CORR_W];
      ev_corr_zeros_reg <= chan_corr_zeros[status_chan_reg*CORR_W+:CORR_W];
    end
  end

  assign status_valid  = status_valid_reg;
  assign status_halves = status_halves_reg;
  assign status_early  = status_early_reg;
  assign status_fails  = status_fails_reg;
  assign ev_corr_valid = ev_corr_valid_reg || stair_corr_valid;
  assign ev_corr_ones  = stair_corr_valid ? stair_corr_ones : ev_corr_ones_reg;
  assign ev_corr_zeros = stair_corr_valid ? stair_corr_zeros : ev_corr_zeros_reg;

endmodule
