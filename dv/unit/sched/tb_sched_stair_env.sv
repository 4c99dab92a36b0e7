// Staircase scheduler unit environment

`include "mgw_defs.vh"

module tb_sched_stair_env #(
    parameter int HARD = 0,
    parameter int SALT = 1
) (
    input logic clk,
    input logic rst_n
);

  localparam int LANES = 16;
  localparam int CNT_W = `MGW_CNT_W;
  localparam int CORR_W = `MGW_CORR_W;
  localparam int TAG_W = `MGW_TAG_W;
  localparam int REQ_LEAD = `MGW_FB_REQ_LEAD;
  localparam int RETURN_LAT = `MGW_FB_RD_LAT + `MGW_LANE_LAT;
  localparam int MAX_BLOCKS = 4096;
  localparam int SLOT = `MGW_SC_SLOT;
  localparam int STEP = `MGW_SC_STEP;
  localparam int PERIOD = `MGW_SC_PERIOD;
  localparam int GAP = `MGW_SC_GAP;

  // Contract figures of a step: slot i decodes pair k - back[i] for the decode[i]-th time
  localparam int SLOT_BACK[4] = '{4, 2, 0, 5};
  localparam int SLOT_DECODE[4] = '{3, 2, 1, 4};
  localparam int DECODE_STEP[5] = '{0, 0, 2, 4, 5};
  localparam int DECODE_SLOT[5] = '{0, 2, 1, 0, 3};

  typedef struct {
    longint time_min;
    int     pair;
    int     decode;
    int     fails;
    int     vetoes;
  } half_event_t;

  typedef struct {
    int block;
    int seq;
    int stamp;
    int decodes;
    int start;
    int chain_end;
  } copy_t;

  typedef struct {
    int block;
    int fails;
    int forced;
    int ones;
    int zeros;
  } status_t;

  // Device under test
  logic                       sc_done;
  logic [`MGW_SC_BLOCK_W-1:0] fill_rec_block;
  logic [     `MGW_SEQ_W-1:0] fill_rec_seq;
  logic [   `MGW_STAMP_W-1:0] fill_rec_stamp;
  logic [     `MGW_CFG_W-1:0] fill_rec_cfg;
  logic                       chain_break;
  logic                       flush_end;
  logic [   `MGW_STAMP_W-1:0] time_now;
  logic                       dec_start;
  logic [     `MGW_SET_W-1:0] dec_start_set;
  logic                       dec_drop;
  logic [     `MGW_SET_W-1:0] dec_drop_set;
  logic                       rd_req_valid;
  logic [          TAG_W-1:0] rd_req_tag;
  logic                       res_early_valid;
  logic [          LANES-1:0] res_early_ok;
  logic [          LANES-1:0] res_early_changed;
  logic                       res_valid;
  logic [          TAG_W-1:0] res_tag;
  logic [          LANES-1:0] res_ok;
  logic [          LANES-1:0] res_vetoed;
  logic [    LANES*CNT_W-1:0] res_ones;
  logic [    LANES*CNT_W-1:0] res_zeros;
  logic [        LANES*8-1:0] res_ones_lo;
  logic [        LANES*8-1:0] res_zeros_lo;
  logic                       done_valid;
  logic [     `MGW_SET_W-1:0] done_set;
  logic [     `MGW_SEQ_W-1:0] done_seq;
  logic [   `MGW_STAMP_W-1:0] done_stamp;
  logic                       done_due;
  logic                       done_mode;
  logic                       status_valid;
  logic [                3:0] status_halves;
  logic                       status_early;
  logic [          CNT_W-1:0] status_fails;
  logic                       copy_valid;
  logic [`MGW_SC_BLOCK_W-1:0] copy_block;
  logic [     `MGW_SEQ_W-1:0] copy_seq;
  logic [   `MGW_STAMP_W-1:0] copy_stamp;
  logic [                3:0] copy_decodes;
  logic                       copy_chain_start;
  logic                       copy_chain_end;
  logic                       copy_status_valid;
  logic [          CNT_W-1:0] copy_fails;
  logic                       copy_forced;
  logic                       ev_drop_decode;
  logic                       ev_half_valid;
  logic [    `MGW_ITER_W-1:0] ev_half_iter;
  logic [          CNT_W-1:0] ev_half_fails;
  logic [          CNT_W-1:0] ev_half_vetoes;
  logic                       ev_corr_valid;
  logic [         CORR_W-1:0] ev_corr_ones;
  logic [         CORR_W-1:0] ev_corr_zeros;

  mgw_sched #(
      .HARD (HARD),
      .LANES(LANES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_now         (time_now),
      .fill_done        (1'b0),
      .fill_rec_set     (2'd0),
      .fill_rec_seq     (fill_rec_seq),
      .fill_rec_stamp   (fill_rec_stamp),
      .fill_rec_cfg     (fill_rec_cfg),
      .sc_done          (sc_done),
      .fill_rec_block   (fill_rec_block),
      .chain_break      (chain_break),
      .flush_end        (flush_end),
      .st_busy          (4'd0),
      .dec_start        (dec_start),
      .dec_start_set    (dec_start_set),
      .dec_drop         (dec_drop),
      .dec_drop_set     (dec_drop_set),
      .eg_drain         (1'b0),
      .eg_drain_set     (2'd0),
      .rd_req_valid     (rd_req_valid),
      .rd_req_tag       (rd_req_tag),
      .res_early_valid  (res_early_valid),
      .res_early_ok     (res_early_ok),
      .res_early_changed(res_early_changed),
      .res_valid        (res_valid),
      .res_tag          (res_tag),
      .res_ok           (res_ok),
      .res_vetoed       (res_vetoed),
      .res_ones         (res_ones),
      .res_zeros        (res_zeros),
      .res_ones_lo      (res_ones_lo),
      .res_zeros_lo     (res_zeros_lo),
      .done_valid       (done_valid),
      .done_set         (done_set),
      .done_seq         (done_seq),
      .done_stamp       (done_stamp),
      .done_due         (done_due),
      .done_mode        (done_mode),
      .status_valid     (status_valid),
      .status_halves    (status_halves),
      .status_early     (status_early),
      .status_fails     (status_fails),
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
      .ev_drop_decode   (ev_drop_decode),
      .ev_half_valid    (ev_half_valid),
      .ev_half_iter     (ev_half_iter),
      .ev_half_fails    (ev_half_fails),
      .ev_half_vetoes   (ev_half_vetoes),
      .ev_corr_valid    (ev_corr_valid),
      .ev_corr_ones     (ev_corr_ones),
      .ev_corr_zeros    (ev_corr_zeros)
  );

  // Take each request to the cycle of its RAM read
  logic [REQ_LEAD:1] req_valid_line;
  logic [TAG_W-1:0] req_tag_line[1:REQ_LEAD];
  logic rd_valid;
  logic [TAG_W-1:0] rd_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_line <= '0;
    end else begin
      req_valid_line[1] <= rd_req_valid;
      for (int stage = 2; stage <= REQ_LEAD; stage++)
      req_valid_line[stage] <= req_valid_line[stage-1];
    end
    req_tag_line[1] <= rd_req_tag;
    for (int stage = 2; stage <= REQ_LEAD; stage++) req_tag_line[stage] <= req_tag_line[stage-1];
  end

  assign rd_valid = req_valid_line[REQ_LEAD];
  assign rd_tag   = req_tag_line[REQ_LEAD];

  // Chain model, indexed by the absolute block number
  logic [`MGW_CFG_W-1:0] block_cfg[MAX_BLOCKS];
  int block_seq[MAX_BLOCKS];
  int block_stamp[MAX_BLOCKS];
  longint step_time[MAX_BLOCKS + 8];
  int next_block;
  int next_seq;
  bit chain_live;
  int chain_first;
  int chain_last;
  longint last_start;
  longint flush_end_time;

  // Expectations
  longint now;
  logic [TAG_W-1:0] exp_read[longint];
  copy_t exp_copy[longint];
  status_t exp_status[longint];
  half_event_t exp_half[$];
  longint exp_flush_end[$];
  int reads;
  int copies;
  int halves_seen;
  int flushes;
  int late_flushes;
  int forced_blocks;
  int chain_starts;

  function automatic void fail(string what);
    $fatal(1, "tb_sched staircase %s build, cycle %0d: %s", HARD ? "hard" : "soft", now, what);
  endfunction

  // Mix integers into a repeatable value
  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c,
                                      int unsigned d);
    int unsigned x;
    x = a * 32'h9E3779B1 ^ b * 32'h85EBCA77 ^ c * 32'hC2B2AE3D ^ d * 32'h27D4EB2F ^ SALT;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    return x ^ (x >> 15);
  endfunction

  // Make the lane reports of one codeword, keyed by what its tag names
  // A forced slot fails every codeword without a veto, as the lanes do under FORCE.
  function automatic void lane_result(int pair, int decode, bit force_slot, int stripe, int lane,
                                      output bit ok, output bit vetoed, output int ones_lo,
                                      output int ones_hi, output int zeros_lo, output int zeros_hi);
    int key;
    key = pair * 16 + decode * 2 + force_slot;
    ok = force_slot ? 1'b0 : (mix(key, stripe, lane, 1) % 3 != 0);
    vetoed = force_slot ? 1'b0 : (mix(key, stripe, lane, 2) % 5 == 0);
    ones_lo = mix(key, stripe, lane, 3) % 129;
    ones_hi = mix(key, stripe, lane, 4) % 129;
    zeros_lo = mix(key, stripe, lane, 5) % 129;
    zeros_hi = mix(key, stripe, lane, 6) % 129;
  endfunction

  // Sum the reports of one pair decode run
  function automatic void run_totals(int pair, int decode, bit force_slot, output int fails,
                                     output int vetoes, output int ones_lo, output int ones_hi,
                                     output int zeros_lo, output int zeros_hi);
    bit ok, vetoed;
    int a, b, c, d;
    fails = 0;
    vetoes = 0;
    ones_lo = 0;
    ones_hi = 0;
    zeros_lo = 0;
    zeros_hi = 0;
    for (int stripe = 0; stripe < `MGW_SC_TILES; stripe++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_result(pair % 16, decode, force_slot, stripe, lane, ok, vetoed, a, b, c, d);
        fails += !ok;
        vetoes += vetoed;
        ones_lo += a;
        ones_hi += b;
        zeros_lo += c;
        zeros_hi += d;
      end
    end
  endfunction

  // Configuration fields of a block
  function automatic int iters_of(int block);
    return block_cfg[block][`MGW_CFG_ITERS];
  endfunction

  function automatic int weight_of(int block, int decode);
    case (decode)
      1: return block_cfg[block][`MGW_CFG_W1];
      2: return block_cfg[block][`MGW_CFG_W2];
      3: return block_cfg[block][`MGW_CFG_W3];
      default: return block_cfg[block][`MGW_CFG_W4];
    endcase
  endfunction

  function automatic int thresh_of(int block, int decode);
    case (decode)
      1: return block_cfg[block][`MGW_CFG_T1];
      2: return block_cfg[block][`MGW_CFG_T2];
      3: return block_cfg[block][`MGW_CFG_T3];
      default: return block_cfg[block][`MGW_CFG_T4];
    endcase
  endfunction

  // Decide whether pair p's decode d runs, with blocks first .. last in the chain
  function automatic bit decode_runs(int pair, int decode, int first, int last);
    return pair - 1 >= first && pair <= last && decode <= iters_of(pair);
  endfunction

  // Plan step k at cycle t: its reads, pair reports and the copy of block k - 6
  // last is the newest block of the chain the step sees (k itself, or the chain end in a flush).
  task automatic plan_step(int k, longint t, int last);
    int first;
    first = chain_first;
    step_time[k] = t;
    for (int slot = 0; slot < 4; slot++) begin
      int pair, decode;
      bit run, force_slot;
      logic [TAG_W-1:0] tag;
      pair = k - SLOT_BACK[slot];
      decode = SLOT_DECODE[slot];
      force_slot = (slot == 2) && (first == last) && (k == last + 1);
      run = decode_runs(pair, decode, first, last);
      if (run || force_slot) begin
        int fails, vetoes, a, b, c, d;
        for (int stripe = 0; stripe < `MGW_SC_TILES; stripe++) begin
          tag = '0;
          tag[`MGW_TAG_STRIPE] = stripe;
          tag[`MGW_TAG_HALF] = decode - 1;
          tag[`MGW_TAG_STAIR] = 1'b1;
          tag[`MGW_TAG_PAIR] = pair % 16;
          tag[`MGW_TAG_WE_LO] = 1'b1;
          tag[`MGW_TAG_WE_HI] = !force_slot;
          tag[`MGW_TAG_FIRST_LO] = force_slot || (decode == 1 && pair - 1 == first);
          tag[`MGW_TAG_FIRST_HI] = (decode == 1);
          tag[`MGW_TAG_FORCE] = force_slot;
          tag[`MGW_TAG_WEIGHT] = force_slot ? 0 : weight_of(pair, decode);
          tag[`MGW_TAG_THRESH] = force_slot ? 0 : thresh_of(pair, decode);
          tag[`MGW_TAG_VETO] = !force_slot && (decode <= block_cfg[pair][`MGW_CFG_WINDOW]);
          if (exp_read.exists(t + SLOT * slot + stripe)) fail("two reads planned in one cycle");
          exp_read[t+SLOT*slot+stripe] = tag;
        end
        if (!force_slot) begin
          run_totals(pair, decode, 1'b0, fails, vetoes, a, b, c, d);
          exp_half.push_back('{t + SLOT * slot + `MGW_SC_TILES - 1 + RETURN_LAT, pair, decode,
                             fails, vetoes});
        end
      end
    end
    if (k - `MGW_SC_COPY_STEP >= first) plan_copy(k - `MGW_SC_COPY_STEP, t, first, last);
  endtask

  // Expect block j's copy at C_j = T_{j+6} + 48, from the status rules of the contract
  task automatic plan_copy(int j, longint t, int first, int last);
    longint copy_time;
    bit forced, has_own, has_next;
    int own_d, next_d, decodes, fails;
    int own_fails, next_fails, v, a, b, c, d;
    int own_key, next_key;
    status_t status;
    copy_time = t + `MGW_SC_COPY_OFS;
    forced = (first == last);
    has_own = (j != first);
    has_next = (j != last);
    own_d = has_own ? iters_of(j) : 0;
    next_d = has_next ? iters_of(j + 1) : 0;
    decodes = own_d + next_d;
    status = '{j % 16, 0, forced, 0, 0};
    if (has_own) begin
      run_totals(j, own_d, 1'b0, own_fails, v, a, b, c, d);
      status.fails += own_fails;
      status.ones = b;
      status.zeros = d;
      own_key = (j + DECODE_STEP[own_d]) * 4 + DECODE_SLOT[own_d];
    end
    if (has_next) begin
      run_totals(j + 1, next_d, 1'b0, next_fails, v, a, b, c, d);
      status.fails += next_fails;
      next_key = (j + 1 + DECODE_STEP[next_d]) * 4 + DECODE_SLOT[next_d];
      if (!has_own || next_key > own_key) begin
        status.ones  = a;
        status.zeros = c;
      end
    end
    if (forced) begin
      run_totals(j + 1, 1, 1'b1, fails, v, a, b, c, d);
      status.ones  = a;
      status.zeros = c;
      forced_blocks++;
    end
    exp_copy[copy_time-3] = '{j % 16, block_seq[j], block_stamp[j], decodes, j == first, j == last};
    exp_status[copy_time+4] = status;
  endtask

  // Ingress side: a block completes, sc_done in t_last + 1
  task automatic complete_block(logic [`MGW_CFG_W-1:0] cfg, int stamp);
    int block;
    block = next_block;
    next_block++;
    if (!chain_live) begin
      chain_live  = 1;
      chain_first = block;
      chain_starts++;
    end
    chain_last = block;
    block_cfg[block] = cfg;
    block_seq[block] = next_seq;
    block_stamp[block] = stamp;
    next_seq++;
    sc_done = 1'b1;
    fill_rec_block = block % 16;
    fill_rec_seq = block_seq[block];
    fill_rec_stamp = stamp;
    fill_rec_cfg = cfg;
    plan_step(block, now + 4, block);
    @(negedge clk);
    sc_done = 1'b0;
  endtask

  // Ingress side: the chain breaks at cycle x, chain_break in x + 1
  task automatic break_chain(longint x);
    longint t;
    while (now < x + 1) @(negedge clk);
    if (now != x + 1) fail("break planned in the past");
    chain_break = 1'b1;
    t = step_time[chain_last] + STEP;
    if (x + `MGW_SC_FLUSH_LEAD > t) begin
      t = x + `MGW_SC_FLUSH_LEAD;
      late_flushes++;
    end
    for (int m = 1; m <= `MGW_SC_FLUSH_STEPS; m++) begin
      plan_step(chain_last + m, t + STEP * (m - 1), chain_last);
    end
    flush_end_time = t + STEP * (`MGW_SC_FLUSH_STEPS - 1);
    exp_flush_end.push_back(flush_end_time - 1);
    chain_live = 0;
    flushes++;
    @(negedge clk);
    chain_break = 1'b0;
  endtask

  // Run one chain from a start of frame accepted at t0
  // kind 0 ends by a timeout, 1 by an abort of a started block and 2 by the latest abort, an
  // overrun of a block started P cycles after the last. Blocks start up to P cycles apart, and
  // each takes 32 to 32 + G_S cycles.
  // rest, when not negative, ends the task exactly that many cycles after the flush end.
  task automatic run_chain(int blocks, int kind, int iters = 0, int tight = 0, int rest = -1);
    longint t0, t_last;
    for (int count = 0; count < blocks; count++) begin
      logic [`MGW_CFG_W-1:0] cfg;
      int stretch;
      t0 = now;
      stretch = tight ? 0 : $urandom_range(0, GAP);
      t_last = t0 + `MGW_SC_BEATS - 1 + stretch;
      cfg = random_cfg(iters);
      while (now < t_last + 1) @(negedge clk);
      complete_block(cfg, int'(t0 % 4096));
      if (count < blocks - 1 || kind != 0) begin
        longint next_t0;
        next_t0 = tight ? t_last + 1 : $urandom_range(int'(t_last + 1), int'(t0 + PERIOD));
        if (count == blocks - 1 && kind == 2) next_t0 = t0 + PERIOD;
        while (now < next_t0) @(negedge clk);
      end
    end
    if (kind == 0) begin
      break_chain(t0 + PERIOD);
    end else begin
      // The aborted block takes a block number
      next_block++;
      if (kind == 2) break_chain(now + `MGW_SC_BEATS + GAP - 1);
      else break_chain(now + $urandom_range(1, `MGW_SC_BEATS + GAP - 1));
    end

    // Stay off until the flush has ended
    if (rest < 0) begin
      while (now < flush_end_time + $urandom_range(0, 3)) @(negedge clk);
    end else begin
      while (now < flush_end_time + rest) @(negedge clk);
    end
  endtask

  // Start chains right after a flush, behind 0 to 24 blocks aborted from cycle F on
  // Aborted blocks start one a cycle, so the first block of the next chain starts in F + aborted
  // at the earliest. With 7, 15 or 23 aborts it has the number of the old chain's end modulo 8
  // or 16, and with 7 or 15 it completes before the old end's status is read in F + 51.
  task automatic run_chains_after_flush();
    run_chain(3, 0, 0, 1, 0);
    for (int aborted = 0; aborted <= 24; aborted++) begin
      next_block += aborted;
      while (now < flush_end_time + aborted) @(negedge clk);
      if (now != flush_end_time + aborted) fail("chain planned in the past");
      run_chain(1 + aborted % 3, 0, 0, 1, 0);
    end
  endtask

  function automatic logic [`MGW_CFG_W-1:0] random_cfg(int iters);
    logic [`MGW_CFG_W-1:0] cfg;
    cfg = '0;
    cfg[`MGW_CFG_ITERS] = iters ? iters : $urandom_range(1, 4);
    cfg[`MGW_CFG_WINDOW] = $urandom_range(0, 4);
    cfg[`MGW_CFG_SCALE] = 8'h07;
    cfg[`MGW_CFG_W1] = $urandom;
    cfg[`MGW_CFG_W2] = $urandom;
    cfg[`MGW_CFG_W3] = $urandom;
    cfg[`MGW_CFG_W4] = $urandom;
    cfg[`MGW_CFG_T1] = $urandom;
    cfg[`MGW_CFG_T2] = $urandom;
    cfg[`MGW_CFG_T3] = $urandom;
    cfg[`MGW_CFG_T4] = $urandom;
    cfg[`MGW_CFG_STAIR] = 1'b1;
    return cfg;
  endfunction

  // Stand-in for the frame store and lanes
  logic [TAG_W:0] read_line[RETURN_LAT-1];

  task automatic drive_result(logic [TAG_W:0] entry, bit early);
    logic [TAG_W-1:0] tag;
    logic [LANES-1:0] ok, vetoed;
    logic [LANES*CNT_W-1:0] ones, zeros;
    logic [LANES*8-1:0] ones_lo, zeros_lo;
    tag = entry[TAG_W-1:0];
    ok = '0;
    vetoed = '0;
    ones = '0;
    zeros = '0;
    ones_lo = '0;
    zeros_lo = '0;
    if (entry[TAG_W]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bit lane_ok, lane_vetoed;
        int a, b, c, d;
        lane_result(tag[`MGW_TAG_PAIR], tag[`MGW_TAG_HALF] + 1, tag[`MGW_TAG_FORCE],
                    tag[`MGW_TAG_STRIPE], lane, lane_ok, lane_vetoed, a, b, c, d);
        ok[lane] = lane_ok;
        vetoed[lane] = lane_vetoed;
        ones[lane*CNT_W+:CNT_W] = a + b;
        zeros[lane*CNT_W+:CNT_W] = c + d;
        ones_lo[lane*8+:8] = a;
        zeros_lo[lane*8+:8] = c;
      end
    end
    if (early) begin
      res_early_valid   <= entry[TAG_W];
      res_early_ok      <= ok;
      res_early_changed <= '0;
    end else begin
      res_valid    <= entry[TAG_W];
      res_tag      <= tag;
      res_ok       <= ok;
      res_vetoed   <= vetoed;
      res_ones     <= ones;
      res_zeros    <= zeros;
      res_ones_lo  <= ones_lo;
      res_zeros_lo <= zeros_lo;
    end
  endtask

  // Run one cycle of the checks
  always @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
      exp_read.delete();
      exp_copy.delete();
      exp_status.delete();
      exp_half.delete();
      exp_flush_end.delete();
      chain_live = 0;
      for (int stage = 0; stage < RETURN_LAT - 1; stage++) read_line[stage] = '0;
      res_early_valid <= 1'b0;
      res_valid <= 1'b0;
    end else begin
      // Reads
      if (exp_read.exists(now)) begin
        if (rd_valid !== 1'b1 || rd_tag !== exp_read[now])
          fail($sformatf("read %b tag %h, expected tag %h", rd_valid, rd_tag, exp_read[now]));
        exp_read.delete(now);
        reads++;
      end else if (rd_valid !== 1'b0) begin
        fail($sformatf("unexpected read, tag %h", rd_tag));
      end
      if (dec_start !== 1'b0 || dec_drop !== 1'b0 || done_valid !== 1'b0 || status_valid !== 1'b0)
        fail("product-mode output in the staircase mode");

      // Copy command
      if (exp_copy.exists(now)) begin
        copy_t item;
        item = exp_copy[now];
        if (copy_valid !== 1'b1 || copy_block !== item.block || copy_seq !== item.seq ||
            copy_stamp !== item.stamp[`MGW_STAMP_W-1:0] || copy_decodes !== item.decodes ||
            copy_chain_start !== item.start || copy_chain_end !== item.chain_end)
          fail($sformatf(
               "copy %b of block %0d seq %0d stamp %0d decodes %0d start %b end %b, expected block %0d seq %0d stamp %0d decodes %0d start %0d end %0d",
               copy_valid,
               copy_block,
               copy_seq,
               copy_stamp,
               copy_decodes,
               copy_chain_start,
               copy_chain_end,
               item.block,
               item.seq,
               item.stamp,
               item.decodes,
               item.start,
               item.chain_end
               ));
        exp_copy.delete(now);
        copies++;
      end else if (copy_valid !== 1'b0) begin
        fail($sformatf("unexpected copy of block %0d", copy_block));
      end

      // Copy status and corrected counts
      if (exp_status.exists(now)) begin
        status_t item;
        item = exp_status[now];
        if (copy_status_valid !== 1'b1 || copy_fails !== item.fails ||
            copy_forced !== item.forced || ev_corr_valid !== 1'b1 ||
            ev_corr_ones !== item.ones || ev_corr_zeros !== item.zeros)
          fail($sformatf(
               "status of block %0d: valid %b fails %0d forced %b corrected %0d %0d, expected fails %0d forced %0d corrected %0d %0d",
               item.block,
               copy_status_valid,
               copy_fails,
               copy_forced,
               ev_corr_ones,
               ev_corr_zeros,
               item.fails,
               item.forced,
               item.ones,
               item.zeros
               ));
        exp_status.delete(now);
      end else if (copy_status_valid !== 1'b0 || ev_corr_valid !== 1'b0) begin
        fail("unexpected copy status or corrected counts");
      end

      // Flush end
      if (exp_flush_end.size() > 0 && exp_flush_end[0] == now) begin
        if (flush_end !== 1'b1) fail("no flush_end in F - 1");
        void'(exp_flush_end.pop_front());
      end else if (flush_end !== 1'b0) begin
        fail("unexpected flush_end");
      end

      // Pair decode reports, in slot order
      if (ev_half_valid === 1'b1) begin
        half_event_t item;
        if (exp_half.size() == 0 || exp_half[0].time_min > now) fail("unexpected pair report");
        item = exp_half.pop_front();
        if (ev_half_iter !== item.decode - 1 || ev_half_fails !== item.fails ||
            ev_half_vetoes !== item.vetoes)
          fail($sformatf(
               "report of pair %0d decode %0d: iter %0d fails %0d vetoes %0d, expected %0d %0d %0d",
               item.pair,
               item.decode,
               ev_half_iter,
               ev_half_fails,
               ev_half_vetoes,
               item.decode - 1,
               item.fails,
               item.vetoes
               ));
        halves_seen++;
      end else if (ev_half_valid !== 1'b0) begin
        fail("ev_half_valid unknown");
      end
      if (exp_half.size() > 0 && now >= exp_half[0].time_min + SLOT)
        fail($sformatf("missing report of pair %0d decode %0d", exp_half[0].pair, exp_half[0].decode
             ));

      // Return the flags and results of earlier reads in the next cycle
      drive_result(read_line[RETURN_LAT-3], 1'b1);
      begin
        logic [TAG_W:0] entry;
        entry = read_line[RETURN_LAT-2];
        for (int stage = RETURN_LAT - 2; stage > 0; stage--) read_line[stage] = read_line[stage-1];
        read_line[0] = {rd_valid, rd_tag};
        drive_result(entry, 1'b0);
      end

      now++;
    end
  end

  // Put the inputs at rest
  task automatic init();
    sc_done = 1'b0;
    chain_break = 1'b0;
    fill_rec_block = '0;
    fill_rec_seq = '0;
    fill_rec_stamp = '0;
    fill_rec_cfg = '0;
    next_block = 0;
    next_seq = 0;
    chain_live = 0;
    flush_end_time = 0;
  endtask

  initial init();

  // Report whether nothing is left to check
  function automatic bit idle();
    return exp_read.size() == 0 && exp_copy.size() == 0 && exp_status.size() == 0 &&
        exp_half.size() == 0 && exp_flush_end.size() == 0;
  endfunction

  // Leave a chain open after some blocks, for a datapath reset in mid-chain
  task automatic run_open(int blocks);
    longint t0;
    for (int count = 0; count < blocks; count++) begin
      t0 = now;
      while (now < t0 + `MGW_SC_BEATS) @(negedge clk);
      complete_block(random_cfg(0), int'(t0 % 4096));
    end
    repeat ($urandom_range(1, 3 * STEP)) @(negedge clk);
  endtask

  // Start again from block 0 after a datapath reset, which discards every block in flight
  task automatic run_after_reset();
    init();
    while (!rst_n) @(negedge clk);
    repeat (3) @(negedge clk);
    run_chain(10, 0);
    run_chain(1, 1);
    repeat (4 * STEP) @(negedge clk);
    if (!idle()) fail("expectations left over after the reset");
    $display("tb_sched staircase %s: chains from block 0 after a reset in mid-chain",
             HARD ? "hard" : "soft");
  endtask

  // Run every staircase case on this build
  task automatic run_cases();
    init();
    @(negedge clk);
    while (!rst_n) @(negedge clk);
    repeat (5) @(negedge clk);

    // Chains of one block, by timeout and by abort
    run_chain(1, 0);
    run_chain(1, 1);
    run_chain(1, 2);
    $display("tb_sched staircase %s: chains of one block, %0d forced blocks",
             HARD ? "hard" : "soft", forced_blocks);

    // Short chains up to the window
    for (int length = 2; length <= 8; length++) begin
      run_chain(length, length % 3);
    end
    $display("tb_sched staircase %s: chains of 2 to 8 blocks", HARD ? "hard" : "soft");

    // Every N alike, blocks back to back
    for (int iters = 1; iters <= 4; iters++) begin
      run_chain(12, 0, iters, 1);
    end
    $display("tb_sched staircase %s: N = 1 to 4 back to back", HARD ? "hard" : "soft");

    // A block aborted before any block of a chain completed breaks nothing
    next_block++;
    repeat ($urandom_range(40, 60)) @(negedge clk);

    // Chains that start in the flush end's cycle and later, behind aborted blocks
    run_chains_after_flush();
    $display("tb_sched staircase %s: chains right after a flush, behind 0 to 24 aborted blocks",
             HARD ? "hard" : "soft");

    // Long chains with random N, gaps and ends, past the block-number wrap
    for (int chain = 0; chain < 6; chain++) begin
      run_chain($urandom_range(9, 40), $urandom_range(0, 2));
    end
    $display("tb_sched staircase %s: long random chains", HARD ? "hard" : "soft");

    // Let the last copies leave
    repeat (4 * STEP) @(negedge clk);
    if (!idle()) fail("expectations left over");
    $display(
        "tb_sched staircase %s: %0d chains, %0d flushes (%0d timed from the break), %0d reads, %0d copies, %0d pair reports checked",
        HARD ? "hard" : "soft", chain_starts, flushes, late_flushes, reads, copies, halves_seen);
  endtask

endmodule
