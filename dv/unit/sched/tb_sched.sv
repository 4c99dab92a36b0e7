// Scheduler unit testbench

`include "mgw_defs.vh"

module tb_sched;

  localparam int SLOT = `MGW_SLOT;
  localparam int SETTLE = 320;
  localparam int SETTLE_6 = 560;
  localparam int FILL_MIN = `MGW_BEATS_IN - 1 + `MGW_FILL_LAT - 1;
  localparam int FILL_MAX_6 = `MGW_START_6 - 1;
  localparam int REQ_LEAD = `MGW_FB_REQ_LEAD;

  logic                      clk;
  logic                      rst_n;
  logic                      fill_done;
  logic   [  `MGW_SET_W-1:0] fill_rec_set;
  logic   [  `MGW_SEQ_W-1:0] fill_rec_seq;
  logic   [`MGW_STAMP_W-1:0] fill_rec_stamp;
  logic   [  `MGW_CFG_W-1:0] fill_rec_cfg;
  logic   [            11:0] plan_ok;
  logic   [            11:0] plan_changed;
  logic   [             3:0] plan_stripe;
  logic   [   `MGW_SETS-1:0] force_busy;

  longint                    cycle;
  int                        first_wait_ages[4] = '{FILL_MAX_6, FILL_MAX_6 - 1, 212, 211};
  int                        next_seq;
  int                        next_set;
  string                     case_name;

  tb_sched_env #(
      .HARD(0)
  ) u_soft (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_done     (fill_done),
      .fill_rec_set  (fill_rec_set),
      .fill_rec_seq  (fill_rec_seq),
      .fill_rec_stamp(fill_rec_stamp),
      .fill_rec_cfg  (fill_rec_cfg),
      .plan_ok       (plan_ok),
      .plan_changed  (plan_changed),
      .plan_stripe   (plan_stripe),
      .force_busy    (force_busy)
  );

  tb_sched_env #(
      .HARD(1)
  ) u_hard (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_done     (fill_done),
      .fill_rec_set  (fill_rec_set),
      .fill_rec_seq  (fill_rec_seq),
      .fill_rec_stamp(fill_rec_stamp),
      .fill_rec_cfg  (fill_rec_cfg),
      .plan_ok       (plan_ok),
      .plan_changed  (plan_changed),
      .plan_stripe   (plan_stripe),
      .force_busy    (force_busy)
  );

  tb_sched_stair_env #(
      .HARD(0),
      .SALT(11)
  ) u_stair_soft (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_sched_stair_env #(
      .HARD(1),
      .SALT(23)
  ) u_stair_hard (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Build a frame configuration
  function automatic logic [`MGW_CFG_W-1:0] make_cfg(int iters, int window, int early, int w1 = 4,
                                                     int w2 = 6, int w3 = 8, int w4 = 12,
                                                     int w5 = 14, int w6 = 16, int mode = 0);
    logic [`MGW_CFG_W-1:0] cfg;
    cfg = '0;
    cfg[`MGW_CFG_ITERS] = iters;
    cfg[`MGW_CFG_WINDOW] = window;
    cfg[`MGW_CFG_ES] = early;
    cfg[`MGW_CFG_SCALE] = 8'h10;
    cfg[`MGW_CFG_W1] = w1;
    cfg[`MGW_CFG_W2] = w2;
    cfg[`MGW_CFG_W3] = w3;
    cfg[`MGW_CFG_W4] = w4;
    cfg[`MGW_CFG_T1] = 6;
    cfg[`MGW_CFG_T2] = 8;
    cfg[`MGW_CFG_T3] = 10;
    cfg[`MGW_CFG_T4] = 12;
    cfg[`MGW_CFG_MODE] = mode;
    if (mode != 0) begin
      cfg[`MGW_CFG_W5] = w5;
      cfg[`MGW_CFG_W6] = w6;
      cfg[`MGW_CFG_T5] = 14;
      cfg[`MGW_CFG_T6] = 17;
    end
    return cfg;
  endfunction

  // Build a six-iteration configuration
  function automatic logic [`MGW_CFG_W-1:0] make_cfg_6(int iters, int window, int early, int w1 = 4,
                                                       int w2 = 6, int w3 = 8, int w4 = 12,
                                                       int w5 = 14, int w6 = 16);
    return make_cfg(iters, window, early, w1, w2, w3, w4, w5, w6, 1);
  endfunction

  // Wait until the given phase of a slot
  task automatic wait_phase(int phase);
    do @(negedge clk); while (cycle % SLOT != phase);
  endtask

  // Wait until the cycle before the given phase, so that a send lands its fill_done on the phase
  task automatic wait_fill(int phase);
    wait_phase((phase + SLOT - 1) % SLOT);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Present a frame record now and pulse fill_done for it in the next cycle
  // The ingress record is stable before its fill_done, and the scheduler relies on that. A
  // six-iteration frame without a given stamp gets a fill that lands within its idle allowance.
  task automatic send(logic [`MGW_CFG_W-1:0] cfg, logic [11:0] ok, logic [11:0] changed, int stripe,
                      output int seq, input int stamp = -1);
    longint fill_cycle;
    fill_cycle = cycle + 1;
    if (stamp < 0) begin
      if (cfg[`MGW_CFG_MODE] == `MGW_MODE_6)
        stamp = int'((fill_cycle - FILL_MIN - $urandom_range(0, `MGW_IDLE_MAX_6)) % 4096);
      else stamp = int'((fill_cycle * 7) % 4096);
    end
    seq = next_seq;
    fill_rec_set = next_set;
    fill_rec_seq = seq;
    fill_rec_stamp = 12'(stamp);
    fill_rec_cfg = cfg;
    plan_ok = ok;
    plan_changed = changed;
    plan_stripe = stripe;
    next_seq++;
    next_set = (next_set + 1) % `MGW_SETS;
    @(negedge clk);
    fill_done = 1'b1;
    @(negedge clk);
    fill_done = 1'b0;
  endtask

  // Check what both builds did with a frame
  task automatic expect_run(int seq, int soft_halves, int soft_early, int hard_halves,
                            int hard_early);
    if (u_soft.outcome_halves[seq] != soft_halves || u_soft.outcome_early[seq] != soft_early)
      $fatal(
          1,
          "tb_sched %s: soft build ran %0d halves (early %0d), expected %0d (%0d)",
          case_name,
          u_soft.outcome_halves[seq],
          u_soft.outcome_early[seq],
          soft_halves,
          soft_early
      );
    if (u_hard.outcome_halves[seq] != hard_halves || u_hard.outcome_early[seq] != hard_early)
      $fatal(
          1,
          "tb_sched %s: hard build ran %0d halves (early %0d), expected %0d (%0d)",
          case_name,
          u_hard.outcome_halves[seq],
          u_hard.outcome_early[seq],
          hard_halves,
          hard_early
      );
  endtask

  task automatic expect_start(int seq, int wait_cycles_expected);
    longint waited;
    waited = u_soft.start_time[seq] - u_soft.fill_time[seq];
    if (u_soft.start_time[seq] < 0 || waited != wait_cycles_expected)
      $fatal(
          1,
          "tb_sched %s: frame %0d started after %0d cycles, expected %0d",
          case_name,
          seq,
          waited,
          wait_cycles_expected
      );
    if (waited > `MGW_WAIT_MAX + REQ_LEAD - 1)
      $fatal(1, "tb_sched %s: wait from the last write over bound", case_name);
  endtask

  task automatic expect_drop(int seq, int wait_cycles_expected);
    if (u_soft.drop_time[seq] - u_soft.fill_time[seq] != wait_cycles_expected ||
        u_hard.drop_time[seq] < 0)
      $fatal(
          1,
          "tb_sched %s: frame %0d not dropped after %0d cycles",
          case_name,
          seq,
          wait_cycles_expected
      );
  endtask

  // Run one isolated frame and check its halves
  task automatic early_case(string name, logic [`MGW_CFG_W-1:0] cfg, logic [11:0] ok,
                            logic [11:0] changed, int stripe, int soft_halves, int soft_early,
                            int hard_halves, int hard_early);
    int seq;
    case_name = name;
    wait_fill(5);
    send(cfg, ok, changed, stripe, seq);
    wait_cycles(cfg[`MGW_CFG_MODE] ? SETTLE_6 : SETTLE);
    expect_run(seq, soft_halves, soft_early, hard_halves, hard_early);
    $display("tb_sched: %s: soft %0d halves, hard %0d halves", name, soft_halves, hard_halves);
  endtask

  // Apply the datapath reset
  task automatic reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Send a six-iteration frame from the cycle before its fill and work out its first candidate
  // The first candidate is the first slot start strictly after t0 + START_6. With busy 1 the
  // frame's set is held busy over that slot start, with busy 2 over both candidates.
  task automatic window_run(logic [`MGW_CFG_W-1:0] cfg, int fill_age, int busy, output int seq,
                            output longint first_slot);
    longint fill_cycle;
    longint ready;
    int set;
    fill_cycle = cycle + 1;
    ready = fill_cycle - fill_age + `MGW_START_6;
    if (ready < fill_cycle + 1) ready = fill_cycle + 1;
    first_slot = (ready / SLOT + 1) * SLOT;
    set = next_set;
    if (busy > 0) force_busy[set] = 1'b1;
    send(cfg, 12'hFFF, 12'h000, 15, seq, int'((fill_cycle - fill_age) % 4096));
    if (busy > 0) begin
      while (cycle < first_slot + SLOT * (busy - 1) + SLOT / 2) @(negedge clk);
      force_busy[set] = 1'b0;
    end
  endtask

  task automatic expect_start_at(int seq, longint slot);
    if (u_soft.start_time[seq] != slot || u_hard.start_time[seq] != slot)
      $fatal(
          1,
          "tb_sched %s: frame %0d started at %0d (hard %0d), expected %0d",
          case_name,
          seq,
          u_soft.start_time[seq],
          u_hard.start_time[seq],
          slot
      );
  endtask

  task automatic expect_drop_at(int seq, longint slot);
    if (u_soft.drop_time[seq] != slot || u_hard.drop_time[seq] != slot)
      $fatal(
          1,
          "tb_sched %s: frame %0d dropped at %0d (hard %0d), expected %0d",
          case_name,
          seq,
          u_soft.drop_time[seq],
          u_hard.drop_time[seq],
          slot
      );
  endtask

  initial begin
    int seq;
    int first_wait;
    int frames;
    longint first_slot;

    fill_done = 1'b0;
    fill_rec_set = '0;
    fill_rec_seq = '0;
    fill_rec_stamp = '0;
    fill_rec_cfg = '0;
    plan_ok = '0;
    plan_changed = '0;
    plan_stripe = '0;
    force_busy = '0;
    next_seq = 0;
    next_set = 0;
    rst_n = 1'b0;
    @(negedge clk);
    reset(4);
    $display("tb_sched: reset released");

    // Read pattern for one to four iterations
    for (int iters = 1; iters <= 4; iters++) begin
      early_case($sformatf("read pattern N=%0d", iters), make_cfg(iters, 2, 0), 12'hFFF, 12'h000,
                 15, 2 * iters, 0, 2 * iters, 0);
    end
    early_case("window 0", make_cfg(4, 0, 0), 12'h055, 12'h0AA, 3, 8, 0, 8, 0);
    early_case("window 4", make_cfg(4, 4, 0), 12'h00F, 12'h0F0, 9, 8, 0, 8, 0);

    // Early stop rule
    early_case("stop after half 1", make_cfg(4, 2, 1), 12'hFFF, 12'h000, 15, 2, 1, 2, 1);
    early_case("change in half 1", make_cfg(4, 2, 1), 12'hFFF, 12'h002, 15, 3, 1, 3, 1);
    early_case("change at stripe 0", make_cfg(4, 2, 1), 12'hFFF, 12'h006, 0, 4, 1, 4, 1);
    early_case("fail in half 0", make_cfg(4, 2, 1), 12'hFFE, 12'h000, 15, 3, 1, 3, 1);
    early_case("fail in half 1", make_cfg(4, 2, 1), 12'hFFD, 12'h000, 15, 4, 1, 4, 1);
    early_case("fail at stripe 0", make_cfg(4, 2, 1), 12'hFFD, 12'h000, 0, 4, 1, 4, 1);
    early_case("stop disabled", make_cfg(4, 2, 0), 12'hFFF, 12'h000, 15, 8, 0, 8, 0);
    early_case("one iteration", make_cfg(1, 2, 1), 12'hFFF, 12'h000, 15, 2, 0, 2, 0);
    early_case("stop at half 2N-2", make_cfg(2, 2, 1), 12'hFFE, 12'h000, 15, 3, 1, 3, 1);
    early_case("no stop at half 2N-1", make_cfg(2, 2, 1), 12'hFFA, 12'h000, 15, 4, 0, 4, 0);
    early_case("stop at half 4 of 3", make_cfg(3, 2, 1), 12'hFFF, 12'h00E, 15, 5, 1, 5, 1);
    early_case("never ok", make_cfg(4, 2, 1), 12'h000, 12'h000, 7, 8, 0, 8, 0);
    early_case("later weight smaller", make_cfg(4, 4, 1, 8, 4, 8, 8), 12'hFFF, 12'h000, 15, 4, 1, 2,
               1);
    early_case("equal weights", make_cfg(4, 2, 1, 6, 6, 6, 6), 12'hFFF, 12'h000, 15, 2, 1, 2, 1);
    early_case("small weight beyond N", make_cfg(2, 2, 1, 8, 8, 4, 4), 12'hFFF, 12'h000, 15, 2, 1,
               2, 1);
    early_case("small weight within N", make_cfg(3, 2, 1, 8, 8, 4, 4), 12'hFFF, 12'h000, 15, 6, 0,
               2, 1);
    early_case("last weight smaller", make_cfg(4, 2, 1, 4, 6, 8, 7), 12'hFFF, 12'h01E, 15, 8, 0, 6,
               1);

    // Due flag at the launch time in both channels
    // A frame sent at the same place in the 32-cycle channel period as a first frame finishes
    // after the same delay, so its stamp can put its age at decode end exactly at the launch time.
    case_name = "due at the launch time";
    for (int chan = 0; chan < 2; chan++) begin
      int first_seq;
      longint first_cycle;
      longint delay;
      wait_fill(5);
      if ((((cycle + 1) / SLOT) % 2) != chan) wait_fill(5);
      first_cycle = cycle + 1;
      send(make_cfg(4, 2, 0), 12'hFFF, 12'h000, 15, first_seq);
      wait_cycles(SETTLE);
      delay = u_soft.done_time[first_seq] - u_soft.fill_time[first_seq];
      if (u_soft.done_time[first_seq] < 0) $fatal(1, "tb_sched %s: no decode end", case_name);
      for (int age = `MGW_LAUNCH - 1; age <= `MGW_LAUNCH; age++) begin
        do @(negedge clk); while ((cycle + 1 - first_cycle) % (2 * SLOT) != 0);
        send(make_cfg(4, 2, 0), 12'hFFF, 12'h000, 15, seq, int'((cycle + 1 + delay - age) % 4096));
        wait_cycles(SETTLE);
        if (u_soft.done_time[seq] - u_soft.fill_time[seq] != delay)
          $fatal(1, "tb_sched %s: frame %0d took another path", case_name, seq);
      end
    end
    $display("tb_sched: %s: ages %0d and %0d checked in both channels", case_name, `MGW_LAUNCH - 1,
             `MGW_LAUNCH);

    // Drop when the set stays busy at both candidates
    case_name = "drop on busy set";
    wait_phase(8);
    force_busy[next_set] = 1'b1;
    wait_fill(4);
    send(make_cfg(4, 2, 1), 12'hFFF, 12'h000, 15, seq);
    wait_phase(8);
    wait_phase(8);
    wait_phase(8);
    force_busy = '0;
    expect_drop(seq, 28);
    wait_cycles(SETTLE);
    $display("tb_sched: %s", case_name);

    // Set busy at the first candidate only
    case_name = "start at second candidate";
    wait_phase(8);
    force_busy[next_set] = 1'b1;
    wait_fill(10);
    send(make_cfg(2, 2, 1), 12'hFFF, 12'h000, 15, seq);
    wait_phase(8);
    force_busy = '0;
    wait_cycles(SETTLE);
    expect_start(seq, 22);
    $display("tb_sched: %s", case_name);

    // Both channels busy: frames A and B hold them when C arrives
    case_name = "drop on busy channels";
    begin
      int frame_a, frame_b, frame_c;
      wait_fill(5);
      send(make_cfg(4, 2, 0), 12'hFFF, 12'h000, 15, frame_a);
      wait_cycles(39);
      send(make_cfg(3, 2, 1), 12'hFF7, 12'h001, 15, frame_b);
      wait_cycles(39);
      send(make_cfg(1, 2, 1), 12'hFFF, 12'h000, 15, frame_c);
      wait_cycles(2 * SETTLE);
      expect_start(frame_a, 11);
      if (u_soft.start_time[frame_b] < 0) $fatal(1, "tb_sched %s: frame B not started", case_name);
      if (u_soft.drop_time[frame_c] < 0) $fatal(1, "tb_sched %s: frame C not dropped", case_name);
    end
    $display("tb_sched: %s", case_name);

    // First channel busy, second free
    case_name = "channel busy at first candidate";
    begin
      int frame_a, frame_b;
      wait_fill(5);
      send(make_cfg(4, 2, 1), 12'hFFF, 12'h002, 15, frame_a);
      wait_cycles(29);
      send(make_cfg(4, 2, 1), 12'hFFF, 12'h000, 3, frame_b);
      wait_cycles(2 * SETTLE);
      expect_start(frame_a, 11);
      expect_start(frame_b, 28);
    end
    $display("tb_sched: %s", case_name);

    // Set busy at the first candidate, channel busy at the second
    case_name = "drop on set then channel";
    begin
      int frame_a, frame_b;
      wait_fill(5);
      send(make_cfg(4, 2, 0), 12'hFFF, 12'h000, 15, frame_a);
      wait_cycles(14);
      force_busy[next_set] = 1'b1;
      send(make_cfg(4, 2, 1), 12'hFFF, 12'h000, 3, frame_b);
      wait_phase(8);
      wait_phase(8);
      wait_phase(8);
      force_busy = '0;
      wait_cycles(2 * SETTLE);
      expect_start(frame_a, 11);
      expect_drop(frame_b, 27);
    end
    $display("tb_sched: %s", case_name);

    // Wait bound over every phase of fill_done
    for (int phase = 0; phase < SLOT; phase++) begin
      case_name  = $sformatf("wait from phase %0d", phase);
      first_wait = (SLOT - phase - REQ_LEAD + SLOT) % SLOT + REQ_LEAD;
      wait_fill(phase);
      send(make_cfg(1 + phase % 4, 2, 1), 12'hFFF, 12'h000, phase, seq);
      wait_cycles(SETTLE);
      expect_start(seq, first_wait);

      // Hold the set busy over the first candidate only
      wait_phase(8);
      force_busy[next_set] = 1'b1;
      wait_fill(phase);
      send(make_cfg(1 + phase % 4, 2, 1), 12'hFFF, 12'h000, phase, seq);
      wait_phase(8);
      if (phase < 7 || phase > SLOT - REQ_LEAD) wait_phase(8);
      force_busy = '0;
      wait_cycles(SETTLE);
      expect_start(seq, first_wait + SLOT);
      $display("tb_sched: %s: waits %0d and %0d", case_name, first_wait, first_wait + SLOT);
    end

    // Frames at the input rate with random settings
    case_name = "random frames";
    frames = 0;
    for (int index = 0; index < 80; index++) begin
      logic [`MGW_CFG_W-1:0] cfg;
      logic [11:0] ok, changed;
      int weights[4];
      for (int j = 0; j < 4; j++) weights[j] = 1 + $urandom_range(0, 15);
      cfg = make_cfg(
          $urandom_range(
              1, 4
          ),
          $urandom_range(
              0, 4
          ),
          $urandom_range(
              0, 3
          ) != 0,
          weights[0],
          weights[1],
          weights[2],
          weights[3]
      );
      ok = 12'($urandom()) | 12'($urandom()) | 12'($urandom());
      changed = 12'($urandom()) & 12'($urandom()) & 12'($urandom());
      if ($urandom_range(0, 9) == 0) begin
        wait_phase(8);
        force_busy[next_set] = 1'b1;
        send(cfg, ok, changed, $urandom_range(0, 15), seq);
        wait_cycles($urandom_range(10, 40));
        wait_phase(8);
        force_busy = '0;
      end else begin
        send(cfg, ok, changed, $urandom_range(0, 15), seq);
      end
      frames++;
      wait_cycles(`MGW_BEATS_IN + $urandom_range(0, 40));
    end
    wait_cycles(2 * SETTLE);
    $display("tb_sched: %s: %0d frames, soft %0d starts %0d drops, hard %0d starts %0d drops",
             case_name, frames, u_soft.starts, u_soft.drops, u_hard.starts, u_hard.drops);

    // Six-iteration mode: read pattern and channel hold for one to six iterations
    for (int iters = 1; iters <= 6; iters++) begin
      early_case($sformatf("six-iteration read pattern N=%0d", iters), make_cfg_6(iters, 6, 0),
                 12'hFFF, 12'h000, 15, 2 * iters, 0, 2 * iters, 0);
    end
    early_case("six-iteration window 0", make_cfg_6(6, 0, 0), 12'h555, 12'hAAA, 3, 12, 0, 12, 0);
    early_case("six-iteration window 5", make_cfg_6(6, 5, 0), 12'hF0F, 12'h0F0, 9, 12, 0, 12, 0);

    // Six-iteration mode: early stop up to half 2N-2
    early_case("six-iteration stop after half 1", make_cfg_6(6, 3, 1), 12'hFFF, 12'h000, 15, 2, 1,
               2, 1);
    early_case("stop after half 9", make_cfg_6(6, 3, 1), 12'hFFF, 12'h1FF, 15, 10, 1, 10, 1);
    early_case("stop after half 10", make_cfg_6(6, 3, 1), 12'hFFF, 12'h3FF, 15, 11, 1, 11, 1);
    early_case("no stop after half 11", make_cfg_6(6, 3, 1), 12'hFFF, 12'h7FF, 15, 12, 0, 12, 0);
    early_case("fail in half 9", make_cfg_6(6, 3, 1), 12'hDFF, 12'h1FF, 15, 12, 0, 12, 0);
    early_case("stop at half 8 of 5", make_cfg_6(5, 3, 1), 12'hFFF, 12'h0FF, 15, 9, 1, 9, 1);
    early_case("no stop at half 9 of 5", make_cfg_6(5, 3, 1), 12'hFFF, 12'h1FF, 15, 10, 0, 10, 0);
    early_case("sixth weight smaller", make_cfg_6(6, 3, 1, 4, 6, 8, 12, 14, 10), 12'hFFF, 12'h1FF,
               15, 12, 0, 10, 1);
    early_case("fifth weight smaller", make_cfg_6(5, 3, 1, 4, 6, 8, 12, 10, 2), 12'hFFF, 12'h0FF,
               15, 10, 0, 9, 1);
    early_case("fifth weight beyond N", make_cfg_6(4, 3, 1, 4, 6, 8, 12, 2, 2), 12'hFFF, 12'h03F,
               15, 7, 1, 7, 1);
    early_case("sixth weight beyond N", make_cfg_6(5, 3, 1, 4, 6, 8, 12, 14, 2), 12'hFFF, 12'h07F,
               15, 8, 1, 8, 1);
    early_case("first weight above fifth", make_cfg_6(6, 3, 1, 15, 15, 15, 15, 14, 15), 12'hFFF,
               12'h000, 15, 10, 1, 2, 1);

    // Six-iteration mode: decode start from t0 + START_6
    case_name = "six-iteration start window";
    for (int age = FILL_MIN; age <= FILL_MAX_6; age += 7) begin
      for (int phase = 5; phase <= 15; phase += 10) begin
        wait_fill(phase);
        window_run(make_cfg_6(1 + age % 6, 2, 1), age, 0, seq, first_slot);
        wait_cycles(SETTLE_6);
        expect_start_at(seq, first_slot);
      end
    end
    foreach (first_wait_ages[index]) begin
      for (int phase = 0; phase < SLOT; phase++) begin
        wait_fill(phase);
        window_run(make_cfg_6(2, 2, 1), first_wait_ages[index], 0, seq, first_slot);
        wait_cycles(SETTLE_6);
        expect_start_at(seq, first_slot);
      end
    end
    $display("tb_sched: %s", case_name);

    // Six-iteration mode: set busy at the first candidate, then at both
    case_name = "six-iteration busy set";
    for (int phase = 0; phase < SLOT; phase += 3) begin
      wait_fill(phase);
      window_run(make_cfg_6(3, 2, 1), 200 + phase, 1, seq, first_slot);
      wait_cycles(SETTLE_6);
      expect_start_at(seq, first_slot + SLOT);
      wait_fill(phase);
      window_run(make_cfg_6(3, 2, 1), 219 + phase / 2, 2, seq, first_slot);
      wait_cycles(SETTLE_6);
      expect_drop_at(seq, first_slot + SLOT);
    end
    $display("tb_sched: %s", case_name);

    // Six-iteration mode: due flag at ages 642 and 643 in both channels
    // A frame that starts at its second candidate 16 cycles after t0 + START_6 + 16 reaches its
    // decode end at age LAUNCH_6 exactly.
    case_name = "six-iteration due at the launch time";
    for (int chan = 0; chan < 2; chan++) begin
      for (int age_end = `MGW_LAUNCH_6 - 1; age_end <= `MGW_LAUNCH_6; age_end++) begin
        int fill_age;
        fill_age = 200;
        do
        @(negedge clk);
        while (((cycle + 1 - fill_age + age_end - `MGW_DECODE_CYCLES_6) % SLOT != 0) ||
               (((cycle + 1 - fill_age + age_end - `MGW_DECODE_CYCLES_6) / SLOT) % 2 != chan));
        window_run(make_cfg_6(6, 2, 0), fill_age, 1, seq, first_slot);
        wait_cycles(SETTLE_6);
        expect_start_at(seq, first_slot + SLOT);
        if (u_soft.done_time[seq] - (u_soft.fill_time[seq] - fill_age) != age_end)
          $fatal(
              1,
              "tb_sched %s: frame %0d ended at age %0d, expected %0d",
              case_name,
              seq,
              u_soft.done_time[seq] - (u_soft.fill_time[seq] - fill_age),
              age_end
          );
      end
    end
    $display("tb_sched: %s: ages %0d and %0d checked in both channels", case_name,
             `MGW_LAUNCH_6 - 1, `MGW_LAUNCH_6);

    // Six-iteration mode: both channels busy when a third frame comes
    case_name = "six-iteration drop on busy channels";
    begin
      int frame_a, frame_b, frame_c;
      wait_fill(5);
      send(make_cfg_6(6, 2, 0), 12'hFFF, 12'h000, 15, frame_a,
           int'((cycle + 1 - FILL_MAX_6) % 4096));
      wait_cycles(99);
      send(make_cfg_6(6, 2, 0), 12'hFFF, 12'h000, 15, frame_b,
           int'((cycle + 1 - FILL_MAX_6) % 4096));
      wait_cycles(99);
      send(make_cfg_6(1, 2, 1), 12'hFFF, 12'h000, 15, frame_c,
           int'((cycle + 1 - FILL_MAX_6) % 4096));
      wait_cycles(2 * SETTLE_6);
      if (u_soft.start_time[frame_a] < 0 || u_soft.start_time[frame_b] < 0)
        $fatal(1, "tb_sched %s: frame A or B not started", case_name);
      if (u_soft.drop_time[frame_c] < 0) $fatal(1, "tb_sched %s: frame C not dropped", case_name);
    end
    $display("tb_sched: %s", case_name);

    // Six-iteration mode at full rate: no drop with starts of frame 192 or more cycles apart
    case_name = "six-iteration random frames";
    begin
      int drops_before;
      longint start_of_frame;
      drops_before = u_soft.drops + u_hard.drops;
      start_of_frame = cycle + 8;
      frames = 0;
      for (int index = 0; index < 60; index++) begin
        logic [`MGW_CFG_W-1:0] cfg;
        logic [11:0] ok, changed;
        int weights  [6];
        int fill_age;
        for (int j = 0; j < 6; j++) weights[j] = 1 + $urandom_range(0, 15);
        cfg = make_cfg_6(
            $urandom_range(
                1, 6
            ),
            $urandom_range(
                0, 6
            ),
            $urandom_range(
                0, 3
            ) != 0,
            weights[0],
            weights[1],
            weights[2],
            weights[3],
            weights[4],
            weights[5]
        );
        ok = 12'($urandom()) | 12'($urandom()) | 12'($urandom());
        changed = 12'($urandom()) & 12'($urandom()) & 12'($urandom());
        fill_age = (index % 8 == 0) ? FILL_MAX_6 : FILL_MIN + $urandom_range(0, `MGW_IDLE_MAX_6);
        while (cycle + 1 < start_of_frame + fill_age) @(negedge clk);
        send(cfg, ok, changed, $urandom_range(0, 15), seq, int'(start_of_frame % 4096));
        frames++;
        start_of_frame += 192 + ((index % 3 == 0) ? 0 : $urandom_range(0, 64));
      end
      wait_cycles(2 * SETTLE_6);
      if (u_soft.drops + u_hard.drops != drops_before)
        $fatal(
            1,
            "tb_sched %s: %0d frames dropped at the full rate",
            case_name,
            u_soft.drops + u_hard.drops - drops_before
        );
      $display("tb_sched: %s: %0d frames without a drop", case_name, frames);
    end

    // Reset while two frames decode, then run one more frame of each mode
    case_name = "reset in flight";
    send(make_cfg_6(6, 2, 0), 12'hFFF, 12'h000, 15, seq);
    wait_cycles(200);
    send(make_cfg_6(6, 2, 0), 12'hFFF, 12'h000, 15, seq);
    wait_cycles(300);
    reset(3);
    wait_cycles(SETTLE);
    early_case("four-iteration frame after reset", make_cfg(4, 2, 1), 12'hFFF, 12'h000, 15, 2, 1, 2,
               1);
    early_case("six-iteration frame after a drain", make_cfg_6(6, 2, 1), 12'hFFF, 12'h3FF, 15, 11,
               1, 11, 1);

    if (!u_soft.idle() || !u_hard.idle()) $fatal(1, "tb_sched: expectations left over");

    // Staircase steps on their own instances, both builds side by side
    fork
      u_stair_soft.run_cases();
      u_stair_hard.run_cases();
    join

    // Reset in mid-chain
    fork
      u_stair_soft.run_open(9);
      u_stair_hard.run_open(9);
    join
    reset(3);
    fork
      u_stair_soft.run_after_reset();
      u_stair_hard.run_after_reset();
    join
    $display("tb_sched: %0d reads and %0d half reports checked in each build", u_soft.reads,
             u_soft.halves_seen);
    $display("PASS tb_sched");
    $finish;
  end

endmodule
