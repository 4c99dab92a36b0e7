// Scheduler unit environment

`include "mgw_defs.vh"

module tb_sched_env #(
    parameter int HARD = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fill_done,
    input logic [  `MGW_SET_W-1:0] fill_rec_set,
    input logic [  `MGW_SEQ_W-1:0] fill_rec_seq,
    input logic [`MGW_STAMP_W-1:0] fill_rec_stamp,
    input logic [  `MGW_CFG_W-1:0] fill_rec_cfg,
    input logic [            11:0] plan_ok,
    input logic [            11:0] plan_changed,
    input logic [             3:0] plan_stripe,
    input logic [   `MGW_SETS-1:0] force_busy
);

  localparam int LANES = 16;
  localparam int CNT_W = `MGW_CNT_W;
  localparam int TAG_W = `MGW_TAG_W;
  localparam int MAX_SEQ = 1024;
  localparam int RETURN_LAT = `MGW_FB_RD_LAT + `MGW_LANE_LAT;
  localparam int DRAIN_DELAY = 8;
  localparam int REQ_LEAD = `MGW_FB_REQ_LEAD;
  localparam int RECORD_LEAD = 2;
  localparam int STAMP_MOD = 1 << `MGW_STAMP_W;

  typedef struct {
    longint time_min;
    int     seq;
    int     half;
    int     iter;
    int     fails;
    int     vetoes;
  } half_event_t;

  typedef struct {
    int set;
    int seq;
    int stamp;
    int halves;
    int early;
    int mode;
    int fails;
    int ones;
    int zeros;
  } done_t;

  // Device under test
  logic                    dec_start;
  logic [  `MGW_SET_W-1:0] dec_start_set;
  logic                    dec_drop;
  logic [  `MGW_SET_W-1:0] dec_drop_set;
  logic [`MGW_STAMP_W-1:0] time_now;
  logic                    rd_req_valid;
  logic [       TAG_W-1:0] rd_req_tag;
  logic                    rd_valid;
  logic [       TAG_W-1:0] rd_tag;
  logic                    eg_drain;
  logic [  `MGW_SET_W-1:0] eg_drain_set;
  logic                    res_early_valid;
  logic [       LANES-1:0] res_early_ok;
  logic [       LANES-1:0] res_early_changed;
  logic                    res_valid;
  logic [       TAG_W-1:0] res_tag;
  logic [       LANES-1:0] res_ok;
  logic [       LANES-1:0] res_vetoed;
  logic [ LANES*CNT_W-1:0] res_ones;
  logic [ LANES*CNT_W-1:0] res_zeros;
  logic                    done_valid;
  logic [  `MGW_SET_W-1:0] done_set;
  logic [  `MGW_SEQ_W-1:0] done_seq;
  logic [`MGW_STAMP_W-1:0] done_stamp;
  logic                    done_due;
  logic                    done_mode;
  logic                    status_valid;
  logic [             3:0] status_halves;
  logic                    status_early;
  logic [       CNT_W-1:0] status_fails;
  logic                    ev_drop_decode;
  logic                    ev_half_valid;
  logic [ `MGW_ITER_W-1:0] ev_half_iter;
  logic [       CNT_W-1:0] ev_half_fails;
  logic [       CNT_W-1:0] ev_half_vetoes;
  logic                    ev_corr_valid;
  logic [ `MGW_CORR_W-1:0] ev_corr_ones;
  logic [ `MGW_CORR_W-1:0] ev_corr_zeros;
  logic [   `MGW_SETS-1:0] alloc_busy;
  logic [   `MGW_SETS-1:0] st_busy;
  logic                    flush_end;
  logic                    copy_valid;
  logic                    copy_status_valid;

  assign st_busy = alloc_busy | force_busy;

  mgw_sched #(
      .HARD (HARD),
      .LANES(LANES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_now         (time_now),
      .fill_done        (fill_done),
      .fill_rec_set     (fill_rec_set),
      .fill_rec_seq     (fill_rec_seq),
      .fill_rec_stamp   (fill_rec_stamp),
      .fill_rec_cfg     (fill_rec_cfg),
      .sc_done          (1'b0),
      .fill_rec_block   ('0),
      .chain_break      (1'b0),
      .flush_end        (flush_end),
      .st_busy          (st_busy),
      .dec_start        (dec_start),
      .dec_start_set    (dec_start_set),
      .dec_drop         (dec_drop),
      .dec_drop_set     (dec_drop_set),
      .eg_drain         (eg_drain),
      .eg_drain_set     (eg_drain_set),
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
      .res_ones_lo      ('0),
      .res_zeros_lo     ('0),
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
      .copy_block       (),
      .copy_seq         (),
      .copy_stamp       (),
      .copy_decodes     (),
      .copy_chain_start (),
      .copy_chain_end   (),
      .copy_status_valid(copy_status_valid),
      .copy_fails       (),
      .copy_forced      (),
      .ev_drop_decode   (ev_drop_decode),
      .ev_half_valid    (ev_half_valid),
      .ev_half_iter     (ev_half_iter),
      .ev_half_fails    (ev_half_fails),
      .ev_half_vetoes   (ev_half_vetoes),
      .ev_corr_valid    (ev_corr_valid),
      .ev_corr_ones     (ev_corr_ones),
      .ev_corr_zeros    (ev_corr_zeros)
  );

  // Take each request to the cycle of its RAM read, as the frame store does
  logic [REQ_LEAD:1] req_valid_line;
  logic [TAG_W-1:0] req_tag_line[1:REQ_LEAD];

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

  // Frame table, indexed by sequence number
  logic [`MGW_CFG_W-1:0] frame_cfg[MAX_SEQ];
  logic [11:0] frame_ok[MAX_SEQ];
  logic [11:0] frame_changed[MAX_SEQ];
  logic [3:0] frame_stripe[MAX_SEQ];
  int frame_set[MAX_SEQ];
  int frame_stamp[MAX_SEQ];
  int seq_of_set[`MGW_SETS];

  // Outcomes, read by the directed cases
  longint fill_time[MAX_SEQ];
  longint start_time[MAX_SEQ];
  longint drop_time[MAX_SEQ];
  longint done_time[MAX_SEQ];
  int outcome_halves[MAX_SEQ];
  int outcome_early[MAX_SEQ];

  // Expected behaviour
  longint now;
  bit pend_valid;
  int pend_seq;
  int pend_cands;
  longint chan_start[2];
  int chan_decode[2];
  logic [TAG_W-1:0] exp_read[longint];
  done_t exp_done[longint];
  half_event_t exp_half[$];
  longint busy_clear[`MGW_SETS];
  int starts;
  int drops;
  int reads;
  int halves_seen;

  // Mix integers into a repeatable value
  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c,
                                      int unsigned d);
    int unsigned x;
    x = a * 32'h9E3779B1 ^ b * 32'h85EBCA77 ^ c * 32'hC2B2AE3D ^ d * 32'h27D4EB2F;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    return x ^ (x >> 15);
  endfunction

  // Make the lane reports of one codeword
  function automatic void lane_result(int seq, int half, int stripe, int lane, output bit ok,
                                      output bit changed, output bit vetoed, output int ones,
                                      output int zeros);
    int unsigned x;
    bit focus;
    x = mix(seq, half, stripe, lane);
    focus = (stripe == frame_stripe[seq]) && (lane == mix(seq, half, 7, 7) % LANES);
    ok = frame_ok[seq][half] || !(focus || x % 5 == 0);
    changed = frame_changed[seq][half] && (focus || (x >> 8) % 9 == 0);
    vetoed = (x >> 4) % 7 == 0;
    ones = mix(seq, half, stripe, lane + 100) % (`MGW_N + 1);
    zeros = mix(seq, half, stripe, lane + 200) % (`MGW_N + 1);
  endfunction

  // Weight and threshold of a half, straight from the iteration rules
  function automatic int weight_of(int seq, int half);
    logic [`MGW_CFG_W-1:0] cfg;
    int j;
    cfg = frame_cfg[seq];
    j   = (half - 1) / 2 + 1;
    case (j)
      1: return cfg[`MGW_CFG_W1];
      2: return cfg[`MGW_CFG_W2];
      3: return cfg[`MGW_CFG_W3];
      4: return cfg[`MGW_CFG_W4];
      5: return cfg[`MGW_CFG_W5];
      6: return cfg[`MGW_CFG_W6];
      default: fail($sformatf("weight index %0d of half %0d", j, half));
    endcase
    return 0;
  endfunction

  function automatic int thresh_of(int seq, int half);
    logic [`MGW_CFG_W-1:0] cfg;
    cfg = frame_cfg[seq];
    case (half / 2 + 1)
      1: return cfg[`MGW_CFG_T1];
      2: return cfg[`MGW_CFG_T2];
      3: return cfg[`MGW_CFG_T3];
      4: return cfg[`MGW_CFG_T4];
      5: return cfg[`MGW_CFG_T5];
      6: return cfg[`MGW_CFG_T6];
      default: fail($sformatf("iteration of half %0d", half));
    endcase
    return 0;
  endfunction

  // Mode figures of a frame
  function automatic bit mode_6_of(int seq);
    return frame_cfg[seq][`MGW_CFG_MODE] == `MGW_MODE_6;
  endfunction

  function automatic int decode_of(int seq);
    return mode_6_of(seq) ? `MGW_DECODE_CYCLES_6 : `MGW_DECODE_CYCLES;
  endfunction

  function automatic int launch_of(int mode);
    return mode ? `MGW_LAUNCH_6 : `MGW_LAUNCH;
  endfunction

  // Decide whether a slot start at cycle t is a candidate of the pending frame
  // fill_done comes a cycle before the last stripe write, and a candidate slot start comes
  // strictly after that write. A six-iteration frame considers only slot starts strictly after
  // t0 + START_6.
  function automatic bit candidate(int seq, longint t);
    int age;
    age = int'((t - frame_stamp[seq]) % STAMP_MOD);
    if (age < 0) age += STAMP_MOD;
    return t >= fill_time[seq] + REQ_LEAD && (!mode_6_of(seq) || age > `MGW_START_6);
  endfunction

  // Decide how many halves a frame runs
  function automatic void plan_run(int seq, output int halves, output int early);
    logic [`MGW_CFG_W-1:0] cfg;
    int iters;
    bit weights_hold;
    cfg = frame_cfg[seq];
    iters = cfg[`MGW_CFG_ITERS];
    halves = 2 * iters;
    early = 0;
    for (int h = 1; h <= 2 * iters - 2; h++) begin
      weights_hold = 1;
      for (int later = h + 1; later <= 2 * iters - 1; later++) begin
        if (weight_of(seq, later) < weight_of(seq, h)) weights_hold = 0;
      end
      if (cfg[`MGW_CFG_ES] && frame_ok[seq][h] && frame_ok[seq][h-1] && !frame_changed[seq][h] &&
          (HARD != 0 || weights_hold)) begin
        halves = h + 1;
        early  = 1;
        break;
      end
    end
  endfunction

  // Sum the reports of one half
  function automatic void half_totals(int seq, int half, output int fails, output int vetoes,
                                      output int ones, output int zeros);
    bit ok, changed, vetoed;
    int lane_ones, lane_zeros;
    fails  = 0;
    vetoes = 0;
    ones   = 0;
    zeros  = 0;
    for (int stripe = 0; stripe < `MGW_STRIPES; stripe++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_result(seq, half, stripe, lane, ok, changed, vetoed, lane_ones, lane_zeros);
        fails += !ok;
        vetoes += vetoed;
        ones += lane_ones;
        zeros += lane_zeros;
      end
    end
  endfunction

  // Post every expectation of a frame that starts at slot start s
  task automatic launch(int seq, longint s);
    logic [TAG_W-1:0] tag;
    half_event_t event_item;
    done_t done_item;
    int halves, early, fails, vetoes, ones, zeros, pos;
    logic [`MGW_CFG_W-1:0] cfg;
    cfg = frame_cfg[seq];
    plan_run(seq, halves, early);
    outcome_halves[seq] = halves;
    outcome_early[seq]  = early;
    for (int h = 0; h < halves; h++) begin
      for (int i = 0; i < `MGW_STRIPES; i++) begin
        tag = '0;
        tag[`MGW_TAG_SET] = frame_set[seq];
        tag[`MGW_TAG_COL] = h % 2;
        tag[`MGW_TAG_STRIPE] = i;
        tag[`MGW_TAG_CHAN] = (s / `MGW_SLOT) % 2;
        tag[`MGW_TAG_HALF] = h;
        tag[`MGW_TAG_WE_LO] = 1'b1;
        tag[`MGW_TAG_WE_HI] = 1'b1;
        tag[`MGW_TAG_FIRST_LO] = (h == 0);
        tag[`MGW_TAG_FIRST_HI] = (h == 0);
        tag[`MGW_TAG_WEIGHT] = (h == 0) ? 0 : weight_of(seq, h);
        tag[`MGW_TAG_THRESH] = thresh_of(seq, h);
        tag[`MGW_TAG_VETO] = (h / 2 + 1 <= cfg[`MGW_CFG_WINDOW]);
        exp_read[s+32*h+i] = tag;
      end
      half_totals(seq, h, fails, vetoes, ones, zeros);
      event_item = '{s + 32 * h + 29, seq, h, h / 2, fails, vetoes};
      pos = exp_half.size();
      while (pos > 0 && exp_half[pos-1].time_min > event_item.time_min) pos--;
      exp_half.insert(pos, event_item);
      if (h == halves - 1) begin
        done_item = '{
            frame_set[seq],
            seq,
            frame_stamp[seq],
            halves,
            early,
            mode_6_of(seq),
            fails,
            ones,
            zeros
        };
        exp_done[s+decode_of(seq)] = done_item;
      end
    end
  endtask

  function automatic void fail(string what);
    $fatal(1, "tb_sched %s build, cycle %0d: %s", HARD ? "hard" : "soft", now, what);
  endfunction

  // Stand-in for the frame store and lanes: a delay line from read to result
  // The line is one stage short because its output is driven for the following cycle.
  logic [TAG_W:0] read_line[RETURN_LAT-1];

  // Run one cycle of the model and the checks
  logic [`MGW_SETS-1:0] busy_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
      pend_valid = 0;
      chan_start[0] = -1;
      chan_start[1] = -1;
      chan_decode[0] = `MGW_DECODE_CYCLES;
      chan_decode[1] = `MGW_DECODE_CYCLES;
      exp_read.delete();
      exp_done.delete();
      exp_half.delete();
      for (int set = 0; set < `MGW_SETS; set++) busy_clear[set] = -1;
      for (int stage = 0; stage < RETURN_LAT - 1; stage++) read_line[stage] = '0;
      alloc_busy <= '0;
      eg_drain <= 1'b0;
      res_early_valid <= 1'b0;
      res_valid <= 1'b0;
      busy_last = '0;
    end else begin
      logic exp_start_now, exp_drop_now;
      int exp_set_now;
      exp_start_now = 0;
      exp_drop_now  = 0;
      exp_set_now   = 0;

      if (time_now !== now[`MGW_STAMP_W-1:0]) fail($sformatf("time_now %0d", time_now));

      // Evaluate a candidate slot start
      if (pend_valid && now % `MGW_SLOT == 0 && candidate(pend_seq, now)) begin
        int chan, set;
        bit free;
        pend_cands++;
        chan = (now / `MGW_SLOT) % 2;
        set  = frame_set[pend_seq];
        free = chan_start[chan] < 0 || now - chan_start[chan] >= chan_decode[chan];
        if (st_busy[set] !== busy_last[set]) fail("testbench changed st_busy at a slot start");
        exp_set_now = set;
        if (free && !st_busy[set]) begin
          exp_start_now = 1;
          chan_start[chan] = now;
          chan_decode[chan] = decode_of(pend_seq);
          start_time[pend_seq] = now;
          launch(pend_seq, now);
          pend_valid = 0;
          starts++;
        end else if (pend_cands == 2) begin
          exp_drop_now = 1;
          drop_time[pend_seq] = now;
          pend_valid = 0;
          drops++;
        end
      end

      // Take a new frame
      if (fill_done) begin
        int seq;
        seq = fill_rec_seq;
        if (pend_valid) fail("testbench sent a frame while one is pending");
        frame_cfg[seq] = fill_rec_cfg;
        frame_ok[seq] = plan_ok;
        frame_changed[seq] = plan_changed;
        frame_stripe[seq] = plan_stripe;
        frame_set[seq] = fill_rec_set;
        frame_stamp[seq] = fill_rec_stamp;
        seq_of_set[fill_rec_set] = seq;
        fill_time[seq] = now;
        start_time[seq] = -1;
        drop_time[seq] = -1;
        done_time[seq] = -1;
        outcome_halves[seq] = 0;
        outcome_early[seq] = 0;
        pend_valid = 1;
        pend_seq = seq;
        pend_cands = 0;
      end

      // Check start and drop
      if (dec_start !== exp_start_now)
        fail($sformatf("dec_start %b, expected %b", dec_start, exp_start_now));
      if (exp_start_now && dec_start_set !== exp_set_now) fail("dec_start_set");
      if (dec_drop !== exp_drop_now || ev_drop_decode !== exp_drop_now)
        fail($sformatf(
             "dec_drop %b ev_drop_decode %b, expected %b", dec_drop, ev_drop_decode, exp_drop_now));
      if (exp_drop_now && dec_drop_set !== exp_set_now) fail("dec_drop_set");

      if (flush_end !== 1'b0 || copy_valid !== 1'b0 || copy_status_valid !== 1'b0)
        fail("staircase output in a product mode");

      // Check the read
      if (exp_read.exists(now)) begin
        logic [TAG_W-1:0] want, got;
        want = exp_read[now];
        got  = rd_tag;
        if (want[`MGW_TAG_FIRST_HI]) begin
          want[`MGW_TAG_WEIGHT] = '0;
          got[`MGW_TAG_WEIGHT]  = '0;
        end
        if (rd_valid !== 1'b1 || got !== want)
          fail($sformatf("read %b tag %h, expected tag %h", rd_valid, got, want));
        exp_read.delete(now);
        reads++;
      end else if (rd_valid !== 1'b0) begin
        fail($sformatf("unexpected read, tag %h", rd_tag));
      end

      // Check the half reports
      if (ev_half_valid === 1'b1) begin
        half_event_t item;
        if (exp_half.size() == 0 || exp_half[0].time_min > now) fail("unexpected half report");
        item = exp_half.pop_front();
        if (ev_half_iter !== item.iter || ev_half_fails !== item.fails ||
            ev_half_vetoes !== item.vetoes)
          fail($sformatf(
               "half report of frame %0d half %0d: iter %0d fails %0d vetoes %0d, expected %0d %0d %0d",
               item.seq,
               item.half,
               ev_half_iter,
               ev_half_fails,
               ev_half_vetoes,
               item.iter,
               item.fails,
               item.vetoes
               ));
        halves_seen++;
      end else if (ev_half_valid !== 1'b0) begin
        fail("ev_half_valid unknown");
      end
      if (exp_half.size() > 0 && now >= exp_half[0].time_min + `MGW_SLOT)
        fail($sformatf(
             "missing half report of frame %0d half %0d", exp_half[0].seq, exp_half[0].half));

      // Check the record two cycles ahead of the decode end
      if (exp_done.exists(now + RECORD_LEAD)) begin
        done_t item;
        logic [`MGW_STAMP_W-1:0] age;
        item = exp_done[now+RECORD_LEAD];
        if (done_valid !== 1'b1 || done_set !== item.set || done_seq !== item.seq ||
            done_stamp !== item.stamp[`MGW_STAMP_W-1:0])
          fail($sformatf(
               "record of frame %0d: set %0d seq %0d stamp %0d, expected %0d %0d %0d",
               item.seq,
               done_set,
               done_seq,
               done_stamp,
               item.set,
               item.seq,
               item.stamp
               ));
        // The frame is due once its age at the decode end reaches the launch time of its mode
        age = `MGW_STAMP_W'(now + RECORD_LEAD - item.stamp);
        if (done_mode !== item.mode[0])
          fail($sformatf("mode of frame %0d is %b", item.seq, done_mode));
        if (done_due !== (age >= launch_of(item.mode)))
          fail($sformatf("due flag of frame %0d is %b at age %0d", item.seq, done_due, age));
      end else if (done_valid !== 1'b0) begin
        fail("unexpected record");
      end

      // Check the status in the decode end
      if (exp_done.exists(now)) begin
        done_t item;
        item = exp_done[now];
        if (status_valid !== 1'b1 || status_halves !== item.halves ||
            status_early !== item.early || status_fails !== item.fails)
          fail($sformatf(
               "status of frame %0d: halves %0d early %0d fails %0d, expected %0d %0d %0d",
               item.seq,
               status_halves,
               status_early,
               status_fails,
               item.halves,
               item.early,
               item.fails
               ));
        if (ev_corr_valid !== 1'b1 || ev_corr_ones !== item.ones || ev_corr_zeros !== item.zeros)
          fail($sformatf(
               "corrected counts of frame %0d: %0d %0d, expected %0d %0d",
               item.seq,
               ev_corr_ones,
               ev_corr_zeros,
               item.ones,
               item.zeros
               ));
        done_time[item.seq]  = now;
        busy_clear[item.set] = now + DRAIN_DELAY;
        exp_done.delete(now);
      end else if (status_valid !== 1'b0 || ev_corr_valid !== 1'b0) begin
        fail("unexpected status or corrected counts");
      end

      // Model the allocator's set busy flags
      // Egress drains a set in the cycle before its busy flag falls.
      busy_last = st_busy;
      eg_drain <= 1'b0;
      for (int set = 0; set < `MGW_SETS; set++) begin
        if (busy_clear[set] == now) alloc_busy[set] <= 1'b0;
        if (busy_clear[set] == now + 1) begin
          eg_drain     <= 1'b1;
          eg_drain_set <= set;
        end
      end
      if (dec_start) alloc_busy[dec_start_set] <= 1'b1;

      // Return the early flags of the read made 12 cycles ago, and the results of the read made
      // 13 cycles ago, in the next cycle
      drive_early(read_line[RETURN_LAT-3]);
      begin
        logic [TAG_W:0] entry;
        entry = read_line[RETURN_LAT-2];
        for (int stage = RETURN_LAT - 2; stage > 0; stage--) read_line[stage] = read_line[stage-1];
        read_line[0] = {rd_valid, rd_tag};
        drive_result(entry);
      end

      now++;
    end
  end

  // Drive the early flags of one stripe
  task automatic drive_early(logic [TAG_W:0] entry);
    logic [TAG_W-1:0] tag;
    logic [LANES-1:0] ok, changed;
    int seq;
    tag = entry[TAG_W-1:0];
    ok = '0;
    changed = '0;
    if (entry[TAG_W]) begin
      seq = seq_of_set[tag[`MGW_TAG_SET]];
      for (int lane = 0; lane < LANES; lane++) begin
        bit lane_ok, lane_changed, lane_vetoed;
        int lane_ones, lane_zeros;
        lane_result(seq, tag[`MGW_TAG_HALF], tag[`MGW_TAG_STRIPE], lane, lane_ok, lane_changed,
                    lane_vetoed, lane_ones, lane_zeros);
        ok[lane] = lane_ok;
        changed[lane] = lane_changed;
      end
    end
    res_early_valid   <= entry[TAG_W];
    res_early_ok      <= ok;
    res_early_changed <= changed;
  endtask

  // Drive the lane reports of one returned stripe
  task automatic drive_result(logic [TAG_W:0] entry);
    logic [TAG_W-1:0] tag;
    logic [LANES-1:0] ok, changed, vetoed;
    logic [LANES*CNT_W-1:0] ones, zeros;
    int seq;
    tag = entry[TAG_W-1:0];
    ok = '0;
    changed = '0;
    vetoed = '0;
    ones = '0;
    zeros = '0;
    if (entry[TAG_W]) begin
      seq = seq_of_set[tag[`MGW_TAG_SET]];
      for (int lane = 0; lane < LANES; lane++) begin
        bit lane_ok, lane_changed, lane_vetoed;
        int lane_ones, lane_zeros;
        lane_result(seq, tag[`MGW_TAG_HALF], tag[`MGW_TAG_STRIPE], lane, lane_ok, lane_changed,
                    lane_vetoed, lane_ones, lane_zeros);
        ok[lane] = lane_ok;
        changed[lane] = lane_changed;
        vetoed[lane] = lane_vetoed;
        ones[lane*CNT_W+:CNT_W] = lane_ones;
        zeros[lane*CNT_W+:CNT_W] = lane_zeros;
      end
    end
    res_valid  <= entry[TAG_W];
    res_tag    <= tag;
    res_ok     <= ok;
    res_vetoed <= vetoed;
    res_ones   <= ones;
    res_zeros  <= zeros;
  endtask

  // Report whether nothing is left to check
  function automatic bit idle();
    return !pend_valid && exp_read.size() == 0 && exp_done.size() == 0 && exp_half.size() == 0;
  endfunction

endmodule
