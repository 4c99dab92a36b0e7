// Staircase-mode top-level tests

typedef class mgw_tests;

class mgw_sc_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_sc_env        env;
  string            name;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = new(vif, hard);
  endfunction

  // Take every sc_* test, leaving taken low for any other name
  static task dispatch(mgw_tests top, string test_name, output bit taken);
    mgw_sc_tests tests;
    taken = test_name.len() > 3 && test_name.substr(0, 2) == "sc_";
    if (!taken) return;

    tests = new(top);
    take_over(tests.env);
    tests.run(test_name);
  endtask

  // Stop the product scoreboard and sink, which cannot follow blocks, and start env in their place
  // Every process the caller has forked is stopped with them. Wait for an edge first, because the
  // coverage simulator drops the caller's pending nonblocking writes at disable fork, which would
  // leave the last APB access of the baseline open.
  static task take_over(mgw_sc_env env);
    @(posedge env.vif.clk);
    disable fork;
    env.start();
  endtask

  task run(string test_name);
    name = test_name;
    set_cfg(stair_cfg());
    env.baseline();
    case (name)
      "sc_smoke": test_smoke();
      "sc_targets": test_targets();
      "sc_config_mix": test_config_mix();
      "sc_codeword": test_codeword();
      "sc_hr_window": test_hr_window();
      "sc_breaks": test_breaks();
      "sc_flush_edges": test_flush_edges();
      "sc_single_block": test_single_block();
      "sc_row_check": test_row_check();
      "sc_egress_stall": test_egress_stall();
      "sc_mode_change": test_mode_change(0);
      "sc_mode_change_stall": test_mode_change(1);
      "sc_resets": test_resets();
      "sc_corners": test_corners();
      "sc_random": test_random(300);
      "sc_mode_edges": test_mode_edges();
      "sc_commit_edges": test_commit_edges();
      "sc_chain_reuse": test_chain_reuse();
      default: $fatal(1, "tb: unknown test %s", name);
    endcase
    env.report();
  endtask

  function void fail(string text);
    $fatal(1, "%s: %s", name, text);
  endfunction

  // Draw a staircase configuration as the register file reduces it
  function mgw_sc_cfg stair_cfg(int iters = -1, int window = -1);
    mgw_sc_cfg cfg = new();
    cfg.stair  = 1;
    cfg.iters  = iters < 0 ? $urandom_range(4, 1) : iters;
    cfg.window = window < 0 ? $urandom_range(4, 0) : window;
    cfg.early  = $urandom_range(1, 0);
    cfg.scale  = $urandom_range(8'h20, 8'h08);
    for (int k = 0; k < 4; k++) begin
      cfg.w[k] = $urandom_range(12, 1);
      cfg.t[k] = $urandom_range(14, 3);
    end
    reduce(cfg);
    return cfg;
  endfunction

  function mgw_sc_cfg product_cfg(bit six);
    mgw_sc_cfg cfg = stair_cfg();
    cfg.stair  = 0;
    cfg.mode   = six;
    cfg.iters  = six ? `MGW_ITERS_MAX_6 : $urandom_range(4, 1);
    cfg.window = $urandom_range(cfg.iters, 0);
    for (int k = 4; k < 6; k++) begin
      cfg.w[k] = $urandom_range(12, 1);
      cfg.t[k] = $urandom_range(14, 3);
    end
    reduce(cfg);
    return cfg;
  endfunction

  function void reduce(mgw_sc_cfg cfg);
    cfg.write_ctrl_word(cfg.ctrl_image());
    cfg.write_scale(cfg.scale);
    cfg.write_weights(cfg.weights_word());
    cfg.write_iter56(cfg.iter56_word());
  endfunction

  task set_cfg(mgw_sc_cfg cfg, bit commit = 1);
    env.apb.write(12'h008, cfg.ctrl_image());
    env.apb.write(12'h00C, cfg.scale_word());
    env.apb.write(12'h010, cfg.weights_word());
    env.apb.write(12'h014, cfg.thresh_word());
    if (cfg.mode) env.apb.write(12'h01C, cfg.iter56_word());
    if (commit) env.apb.write(12'h018, 32'd1);
  endtask

  // Build blocks of one chain
  function mgw_frame new_block(string label);
    mgw_frame block = new();
    block.beats      = `MGW_SC_BEATS;
    block.tlast_beat = `MGW_SC_BEATS - 1;
    block.label      = label;
    block.known_code = 1;
    return block;
  endfunction

  // Encode random information from B_{-1} = 0 and pass it through the channel or give every
  // bit a magnitude from low to high when snr_cdb is negative
  function void make_chain(int count, int snr_cdb, int low, int high, ref mgw_frame blocks[$],
                           input string label);
    byte prev[SC_BITS];
    byte info[SC_INFO_BITS];
    byte code[SC_BITS];
    byte llr[SC_BITS];
    prev = '{default: 0};
    for (int b = 0; b < count; b++) begin
      mgw_frame block = new_block(label);
      foreach (info[i]) info[i] = $urandom_range(1, 0);
      mgw_sc_encode_block(prev, info, code);
      if (snr_cdb >= 0) mgw_sc_channel(code, snr_cdb, $urandom, llr);
      else foreach (llr[i]) llr[i] = mgw_frame::signed_llr(code[i], $urandom_range(high, low));
      for (int i = 0; i < SC_BITS; i++) begin
        block.llr[i]  = llr[i];
        block.code[i] = code[i];
      end
      block.expect_clean = snr_cdb < 0;
      blocks.push_back(block);
      prev = code;
    end
  endfunction

  function void channel_chain(int count, int snr_cdb, ref mgw_frame blocks[$],
                              input string label = "channel");
    make_chain(count, snr_cdb, 0, 0, blocks, label);
  endfunction

  function void codeword_chain(int count, int low, int high, ref mgw_frame blocks[$],
                               input string label = "codeword");
    make_chain(count, -1, low, high, blocks, label);
  endfunction

  function bit channel_sign(byte x);
    return hard ? x != 0 : x < 0;
  endfunction

  function int noisy_snr();
    return hard ? $urandom_range(680, 600) : $urandom_range(600, 540);
  endfunction

  // Put extra idle cycles between the starts of blocks index and index + 1, some after beats of
  // block index and the rest before block index + 1, so that starts stay within P of each other
  function void spread(ref mgw_frame blocks[$], input int index, input int extra);
    mgw_frame block = blocks[index];
    int       inner = $urandom_range(extra, 0);
    block.idle_after = '{default: 0};
    for (int i = 0; i < inner; i++) begin
      int beat = $urandom_range(30, 0);
      block.idle_after[beat]++;
    end
    if (index + 1 < blocks.size()) blocks[index+1].gap_before = extra - inner;
  endfunction

  task send_all(mgw_frame blocks[$]);
    foreach (blocks[i]) env.src.send(blocks[i]);
  endtask

  // Return just after the edge numbered t, so that a beat driven now is sampled at t + 1
  task wait_cycle(longint t);
    while (env.cyc < t) begin
      @(posedge vif.clk);
      #1;
    end
  endtask

  // Wait for the next break and the end of its flush
  task wait_break(int seen);
    while (env.breaks == seen) @(posedge vif.clk);
    wait_cycle(env.flush_end);
  endtask

  // Drain and check everything since the baseline. A negative expected_out leaves the count alone.
  task finish(int expected_out);
    env.drain();
    env.check_accounting();
    if (expected_out >= 0 && env.results.size() != expected_out)
      fail($sformatf("%0d blocks and frames out, expected %0d", env.results.size(), expected_out));
  endtask

  // One noisy chain ended by its timeout
  task test_smoke();
    mgw_frame blocks[$];
    env.watchdog = 5000;
    channel_chain(12, noisy_snr(), blocks, "smoke");
    $display("%s: 12 blocks back to back, %s", name, env.shadow.label());
    send_all(blocks);
    finish(12);
    if (env.breaks != 1 || env.exact_count != 12) fail("expected one break and 12 exact latencies");
  endtask

  // Throughput and latency: one chain of 256 blocks back to back, then 256 at the line rate
  task test_targets();
    mgw_frame blocks                [$];
    longint   start = env.cyc;
    int       first = env.sof_count;
    env.watchdog = 40000;
    channel_chain(512, noisy_snr(), blocks, "targets");
    for (int i = 256; i < 512; i++) spread(blocks, i, i % 5 == 0 ? 2 : 3);

    // Commit a new N, window, weights and thresholds every 16 blocks
    fork
      for (int i = 0; i < 512; i++) begin
        env.src.send(blocks[i]);
        if (i == 255) begin
          $display("%s: 256 blocks back to back in %0d cycles", name, env.cyc - start);
          start = env.cyc;
        end
      end
      for (int i = 16; i < 512; i += 16) begin
        while (env.sof_count < first + i) @(posedge vif.clk);
        set_cfg(stair_cfg());
      end
    join
    $display("%s: 256 blocks at the line rate in %0d cycles", name, env.cyc - start);
    finish(512);
    if (env.ready_fell) fail("s_axis_llr_tready fell");
    if (env.drops_flush + env.drops_mode + env.drops_egress != 0) fail("a block was dropped");
    if (env.breaks != 1) fail($sformatf("%0d chain breaks, expected 1", env.breaks));
    if (env.exact_count != 512 || env.latency_max != `MGW_LATENCY_S)
      fail($sformatf(
           "latency %0d to %0d, %0d exact", env.latency_min, env.latency_max, env.exact_count));
    $display("%s: 512 blocks, tready never low, none dropped, latency %0d for every block", name,
             `MGW_LATENCY_S);
  endtask

  // Every N and window, with a commit before every block
  task test_config_mix();
    mgw_frame blocks                [$];
    int       count = 40;
    int       first = env.sof_count;
    bit       seen                  [5] [5];
    env.watchdog = 15000;
    channel_chain(count, noisy_snr(), blocks, "config mix");
    fork
      for (int i = 0; i < count; i++) begin
        spread(blocks, i, 8);
        env.src.send(blocks[i]);
      end
      for (int i = 0; i < count; i++) begin
        int pair = i % 20;
        int taken;
        set_cfg(stair_cfg(pair / 5 + 1, pair % 5));
        taken = env.sof_count;
        while (env.sof_count == taken && env.sof_count < first + count) @(posedge vif.clk);
      end
    join
    finish(count);
    foreach (env.results[i]) seen[env.results[i].cfg.iters][env.results[i].cfg.window] = 1;
    for (int n = 1; n <= 4; n++)
      for (int l = 0; l <= 4; l++)
        if (!seen[n][l]) fail($sformatf("no block ran with N=%0d l=%0d", n, l));
    $display("%s: %0d blocks covered N = 1 to 4 with l = 0 to 4", name, count);
  endtask

  // Chains that are codewords leave unchanged whatever their magnitudes
  task test_codeword();
    int ranges  [4][2] = '{'{1, 31}, '{1, 3}, '{20, 31}, '{0, 1}};
    int out = 0;
    env.watchdog = 20000;
    foreach (ranges[r]) begin
      mgw_frame blocks[$];
      set_cfg(stair_cfg());
      codeword_chain(10, ranges[r][0], ranges[r][1], blocks);
      $display("%s: 10 codeword blocks, magnitudes %0d to %0d", name, ranges[r][0], ranges[r][1]);
      foreach (blocks[i]) spread(blocks, i, $urandom_range(8, 0));
      send_all(blocks);
      out += 10;
      env.drain(100);
    end
    finish(out);
    foreach (env.results[i]) begin
      bit [31:0] status = env.results[i].status;
      if (status[`MGW_STS_FAILS] != 0 || status[`MGW_STS_UNCORR])
        fail($sformatf("codeword block seq %0d has status 0x%08h", env.results[i].seq, status));
    end
  endtask

  // With w = 1, T = 2 and N <= l, bits with a stored magnitude of 3 or more keep their sign
  task test_hr_window();
    mgw_frame  blocks                [$];
    mgw_sc_cfg cfg = stair_cfg(4, 4);
    int        held = 0;
    env.watchdog = 10000;
    cfg.w = '{1, 1, 1, 1, 1, 1};
    cfg.t = '{2, 2, 2, 2, 2, 2};
    set_cfg(cfg);
    channel_chain(16, hard ? 700 : 520, blocks, "reliable");
    send_all(blocks);
    finish(16);
    foreach (env.results[b]) begin
      mgw_sc_item item = env.results[b];
      for (int i = 0; i < SC_INFO_BITS; i++) begin
        int x = item.llr[(i/111)*128+i%111];
        if (hard || (mgw_model_store_llr(x, cfg.scale) & 7) < 3) continue;
        held++;
        if (item.info[i] != (x < 0))
          fail($sformatf(
               "seq %0d row %0d column %0d changed with LLR %0d", item.seq, i / 111, i % 111, x));
      end
    end
    $display("%s: %0d reliable information bits kept their channel sign", name, held);
  endtask

  // Make a cut block: early tlast on beat b, no tlast, a start of frame on beat b, or an overrun
  function mgw_frame cut_block(mgw_frame block, int kind, int b);
    case (kind)
      0: begin
        block.beats = b + 1;
        block.tlast_beat = b;
      end
      1: block.tlast_beat = -1;
      2: begin
        block.beats = b;
        block.tlast_beat = -1;
      end
      default: begin
        block.idle_after = '{default: 0};
        block.idle_after[b] = `MGW_SC_GAP + 1;
      end
    endcase
    return block;
  endfunction

  // Breaks by timeout and by every kind of abort, at several chain lengths
  task test_breaks();
    int lengths[6] = '{1, 2, 3, 5, 7, 9};
    string kinds[5] = '{"timeout", "early tlast", "no tlast", "cutting start of frame", "overrun"};
    int out = 0;
    int breaks;
    env.watchdog = 60000;
    foreach (kinds[k]) begin
      foreach (lengths[l]) begin
        mgw_frame blocks                    [$];
        int       b = $urandom_range(30, 1);
        channel_chain(lengths[l] + 1, noisy_snr(), blocks, kinds[k]);
        foreach (blocks[i]) spread(blocks, i, $urandom_range(8, 0));
        if (k == 0) void'(blocks.pop_back());
        else void'(cut_block(blocks[lengths[l]], k - 1, b));
        $display("%s: chain of %0d ended by %s (beat %0d)", name, lengths[l], kinds[k], b);
        breaks = env.breaks;
        send_all(blocks);

        // Cut with a start of frame that is itself dropped, then send a whole block into the flush
        if (k == 3) begin
          mgw_frame extra[$];
          channel_chain(1, noisy_snr(), extra, "dropped");
          send_all(extra);
        end
        out += lengths[l];
        wait_break(breaks);
        repeat ($urandom_range(40, 0)) @(posedge vif.clk);
      end
    end

    // An aborted first block breaks nothing
    begin
      mgw_frame blocks[$];
      channel_chain(4, noisy_snr(), blocks, "aborted first");
      void'(cut_block(blocks[0], 0, 10));
      send_all(blocks);
      out += 3;
    end
    finish(out);
    if (env.breaks != 5 * 6 + 1) fail($sformatf("%0d breaks, expected 31", env.breaks));
  endtask

  // Starts of frame at t0_e + 40 and + 41, and at F - 1 and F
  task test_flush_edges();
    mgw_frame blocks[$];
    mgw_frame probe;
    longint flush_end;
    env.watchdog = 15000;

    // Take beat 31 at t0 + 39 in every other block, so that steps come 48 and 32 cycles apart
    channel_chain(6, noisy_snr(), blocks, "slow beat 31");
    foreach (blocks[i]) begin
      blocks[i].idle_after[30] = i % 2 ? `MGW_SC_GAP : 0;
      blocks[i].gap_before = i % 2 ? `MGW_SC_GAP : 0;
    end
    send_all(blocks);
    wait_break(0);

    // Keep a chain alive with a start exactly 40 cycles after the last one
    blocks.delete();
    channel_chain(4, noisy_snr(), blocks, "edges");
    foreach (blocks[i]) blocks[i].gap_before = i > 0 ? `MGW_SC_GAP : 0;
    send_all(blocks);

    // Start one cycle late, which the timeout has already broken
    blocks.delete();
    channel_chain(1, noisy_snr(), blocks, "late");
    blocks[0].gap_before = `MGW_SC_GAP + 1;
    send_all(blocks);
    if (env.breaks != 2 || env.drops_flush != 1)
      fail("start at t0_e + 41 not dropped by the flush");

    // Probe F - 1 with a lone start of frame, then start a chain at F
    flush_end = env.flush_end;
    wait_cycle(flush_end - 2);
    probe = new_block("probe");
    probe.beats = 1;
    probe.tlast_beat = -1;
    blocks.delete();
    channel_chain(3, noisy_snr(), blocks, "after flush");
    env.src.send(probe);
    send_all(blocks);
    if (env.drops_flush != 2) fail("start of frame at F - 1 not dropped");
    finish(6 + 4 + 3);
  endtask

  // A chain of one block leaves with its channel signs, no decode and the uncorrectable flag
  task test_single_block();
    int out = 0;
    int breaks;
    env.watchdog = 20000;
    for (int trial = 0; trial < 4; trial++) begin
      mgw_frame blocks[$];
      channel_chain(2, noisy_snr(), blocks, "single");
      foreach (blocks[0].llr[i]) if (i < SC_BITS && blocks[0].llr[i] == 0) blocks[0].llr[i] = 1;
      if (trial % 2 == 0) void'(blocks.pop_back());
      else void'(cut_block(blocks[1], trial == 1 ? 0 : 3, $urandom_range(20, 1)));
      $display("%s: one block ended by %s", name, trial % 2 ? "an abort" : "a timeout");
      breaks = env.breaks;
      send_all(blocks);
      out++;
      wait_break(breaks);
    end
    finish(out);
    foreach (env.results[r]) begin
      mgw_sc_item item = env.results[r];
      bit [31:0] status = item.status;
      if (status[`MGW_STS_DECODES] != 0 || !status[`MGW_STS_UNCORR] ||
          !status[`MGW_STS_CHAIN_START] || !status[`MGW_STS_CHAIN_END] ||
          status[`MGW_STS_FAILS] != 0)
        fail($sformatf("single block seq %0d has status 0x%08h", item.seq, status));
      for (int i = 0; i < SC_INFO_BITS; i++)
      if (item.info[i] != channel_sign(item.llr[(i/111)*128+i%111]))
        fail($sformatf(
             "single block seq %0d row %0d column %0d is not the channel sign",
             item.seq,
             i / 111,
             i % 111
             ));
    end
  endtask

  // A miscorrection in B_j's last decode that only the row check of pair j can see
  task test_row_check();
    mgw_frame  blocks                     [$];
    mgw_sc_cfg cfg = stair_cfg(1, 0);
    int        j = 3;
    int        r = $urandom_range(127, 0);
    int        pos                        [3];
    int        d;
    int        e;
    env.watchdog = 10000;

    // Find three errors of row r in B_{j+1} that complete to {errors, d, e, 255} with d, e in B_j
    do begin
      foreach (pos[i]) pos[i] = $urandom_range(254, 128);
    end while (pos[0] == pos[1] || pos[1] == pos[2] || pos[0] == pos[2] || !mgw_gf::weight_six(
        pos[0], pos[1], pos[2], d, e
    ) || e >= 128);
    $display("%s: row %0d of pair %0d, errors at %0d %0d %0d, miscorrection onto %0d %0d and 255",
             name, r, j + 1, pos[0], pos[1], pos[2], d, e);

    // Send strong zero blocks with the three errors and a weak overall parity bit
    cfg.scale = 'h10;
    cfg.w = '{4, 4, 4, 4, 4, 4};
    cfg.t = '{6, 6, 6, 6, 6, 6};
    set_cfg(cfg);
    for (int b = 0; b < 8; b++) begin
      mgw_frame block = new_block("row check");
      foreach (block.code[i]) block.code[i] = 0;
      for (int i = 0; i < SC_BITS; i++) block.llr[i] = 7;
      if (b == j + 1) begin
        foreach (pos[i]) block.llr[r*128+pos[i]-128] = -7;
        block.llr[r*128+127] = 1;
      end
      blocks.push_back(block);
    end
    send_all(blocks);
    finish(8);
    begin
      mgw_sc_item item = env.results[j];
      if (item.res[SC_RES_ROW_CHECK] != 1 || item.status[`MGW_STS_FAILS] != 0)
        fail($sformatf(
             "model gives row check %0d and %0d fails for B_%0d; construction did not hold",
             item.res[SC_RES_ROW_CHECK],
             item.status[`MGW_STS_FAILS],
             j
             ));
      if (!item.status[`MGW_STS_UNCORR]) fail("B_j left without the uncorrectable flag");
    end
  endtask

  // Egress stalls within the tolerance at the line rate, then past it
  task test_egress_stall();
    int     stalls      [2] = '{130, 700};
    int     at          [2] = '{10, 50};
    int     count = 100;
    longint start;
    env.watchdog = 40000;
    foreach (stalls[s]) begin
      mgw_frame blocks                   [$];
      int       drops = env.drops_egress;
      channel_chain(count, noisy_snr(), blocks, "stall");
      foreach (blocks[i]) spread(blocks, i, i % 5 == 0 ? 2 : 3);
      start = env.cyc;
      fork
        send_all(blocks);

        // Stall at blocks 10 and 50, leaving 40 blocks of line-rate gaps to catch up
        foreach (at[k]) begin
          wait_cycle(start + at[k] * 35);
          env.sink.hold = 1;
          repeat (stalls[s]) @(posedge vif.clk);
          env.sink.hold = 0;
        end
      join
      env.drain(100);
      $display(
          "%s: two stalls of %0d cycles, %0d blocks dropped at egress (%0d behind a dropped block), last latency %0d",
          name, stalls[s], env.drops_egress - drops, env.drops_behind_drop,
          env.results[env.results.size()-1].t_first - env.results[env.results.size()-1].t0);
      if (s == 0 && env.drops_egress != 0) fail("stalls within the tolerance dropped blocks");
      if (s == 0 && env.results[env.results.size()-1].t_first -
          env.results[env.results.size()-1].t0 != `MGW_LATENCY_S)
        fail("latency did not recover after the stalls");
      if (s == 1 && env.drops_egress == drops) fail("stalls past the tolerance dropped nothing");
      if (s == 1 && env.drops_behind_drop == 0) fail("no block was dropped behind a dropped block");
    end
    finish(2 * count - env.drops_egress);
  endtask

  // Send frames of one mode back to back, six-iteration frames at their full rate
  task send_mode(mgw_run_mode_e mode, int count);
    mgw_frame frames[$];
    if (mode == MODE_STAIR) begin
      channel_chain(count, noisy_snr(), frames, "mode change");
      foreach (frames[i]) spread(frames, i, $urandom_range(8, 0));
    end else begin
      for (int i = 0; i < count; i++) begin
        frames.push_back(top.channel_frame(0, hard ? 800 : 650, "mode change"));
        frames[i].gap_before = mode == MODE_SIX ? 70 : $urandom_range(10, 0);
      end
    end
    send_all(frames);
  endtask

  // Change between every pair of modes under traffic, with backpressure when stall is set
  task test_mode_change(bit stall);
    mgw_run_mode_e order[7] = '{
        MODE_STAIR,
        MODE_FOUR,
        MODE_STAIR,
        MODE_SIX,
        MODE_FOUR,
        MODE_SIX,
        MODE_STAIR
    };
    env.watchdog = 60000;
    foreach (order[m]) begin
      mgw_sc_cfg cfg = order[m] == MODE_STAIR ? stair_cfg() : product_cfg(order[m] == MODE_SIX);
      int        count = order[m] == MODE_STAIR ? 45 : 10;
      set_cfg(cfg);
      $display("%s: change to %s", name, order[m].name());

      // Keep sending the new mode while the old one drains
      fork
        send_mode(order[m], count);
        if (stall) begin
          env.sink.hold = 1;
          repeat ($urandom_range(300, 100)) @(posedge vif.clk);
          env.sink.hold = 0;
        end
      join
    end
    finish(-1);
    if (env.drops_mode == 0) fail("no start of frame was dropped for its mode");
    foreach (order[m]) begin
      bit seen = 0;
      foreach (env.results[i]) if (env.results[i].mode == order[m]) seen = 1;
      if (!seen) fail($sformatf("no %s frame came out", order[m].name()));
    end
    $display("%s: %0d frames and blocks out, %0d dropped for their mode", name, env.results.size(),
             env.drops_mode);
  endtask

  // rst_n and presetn in mid-chain, each followed by an access in the first cycle
  task test_resets();
    mgw_frame        blocks[$];
    bit       [31:0] data;
    bit              error;
    int              first;
    env.watchdog = 30000;

    // Reset the datapath at a random point of a chain, its flush or its output, and start a
    // block in the first cycle after
    for (int round = 0; round < 3; round++) begin
      int cut = $urandom_range(1100, 100);
      int pulse;
      blocks.delete();
      channel_chain(20, noisy_snr(), blocks, "before rst_n");
      foreach (blocks[i]) spread(blocks, i, $urandom_range(8, 0));
      fork
        begin
          fork
            send_all(blocks);
          join_none
          repeat (cut) @(posedge vif.clk);
          disable fork;
        end
      join
      env.src.idle();
      pulse = $urandom_range(6, 1);
      $display(
          "%s: rst_n low for %0d cycles from cycle %0d, %0d cycles into a chain, %0d blocks out",
          name, pulse, env.cyc + 2, cut, env.results.size());
      top.pulse_rst_n(pulse);
      blocks.delete();
      channel_chain(10, noisy_snr(), blocks, "after rst_n");
      first = env.items.size();
      send_all(blocks);
      if (env.items[first].seq != 0 || env.items[first].t0 != env.reset_release + 1)
        fail("the block after rst_n was not accepted in the first cycle with seq 0");
    end
    env.drain(100);
    env.check_accounting(1);

    // Reset the register file in mid-chain, read CTRL in the first cycle after, and keep sending
    // Counters restart at presetn, so this part is checked by the scoreboard alone.
    blocks.delete();
    channel_chain(30, noisy_snr(), blocks, "around presetn");
    fork
      send_all(blocks);
      begin
        repeat (10 * 32 + 5) @(posedge vif.clk);
        top.pulse_presetn(3);
        env.apb.transfer(1'b0, 12'h008, 32'd0, 4'd0, data, error);
        if (data != 32'h144 || error) fail($sformatf("CTRL reads 0x%08h after presetn", data));
      end
    join
    env.drain(100);
    $display("%s: after presetn, %0d dropped for their mode, %0d framing errors", name,
             env.drops_mode, env.framing_errors);
    if (env.drops_mode == 0) fail("no block was dropped for its mode after presetn");

    // Return to the mode and run a chain with the counters checked
    set_cfg(stair_cfg());
    env.baseline();
    blocks.delete();
    channel_chain(10, noisy_snr(), blocks, "after presetn");
    send_all(blocks);
    finish(10);
  endtask

  // Send a lone start of frame in the cycle the last frame held leaves, then a frame in the next
  task probe_leave(longint leave, mgw_frame frame);
    mgw_frame probe = new_block("probe");
    probe.beats      = 1;
    probe.tlast_beat = -1;
    frame.gap_before = 0;
    wait_cycle(leave - 1);
    env.src.send(probe);
    env.src.send(frame);
  endtask

  // Starts of frame of the other mode in the cycle the decoder empties and in the next
  task test_mode_edges();
    mgw_frame blocks[$];
    mgw_frame frame;
    mgw_sc_cfg cfg = product_cfg(0);
    env.watchdog = 12000;

    // Leave the staircase mode as its last block's beat 31 is accepted
    channel_chain(3, noisy_snr(), blocks, "edges");
    send_all(blocks);
    set_cfg(cfg);
    frame = top.channel_frame(0, hard ? 800 : 650, "first four-iteration");
    probe_leave(env.items[env.items.size()-1].t0 + `MGW_LATENCY_S + `MGW_SC_BEATS - 1, frame);
    if (env.drops_mode != 1 || env.items[env.items.size()-1].fate != SC_KEPT)
      fail("decoder not empty in the cycle after the last block left");

    // Return to it as the last frame's beat 119 is accepted
    set_cfg(stair_cfg());
    blocks.delete();
    channel_chain(3, noisy_snr(), blocks, "edges");
    probe_leave(env.items[env.items.size()-1].t0 + latency_of(0) + 119, blocks[0]);
    void'(blocks.pop_front());
    send_all(blocks);
    if (env.drops_mode != 2) fail("start of frame in the cycle the last frame left was kept");
    finish(3 + 1 + 3);
  endtask

  // Complete an APB write at edge t, its setup phase starting at edge t - 1
  task write_at(longint t, bit [11:0] address, bit [31:0] data);
    bit [31:0] unused;
    bit        error;
    wait_cycle(t - 2);
    env.apb.transfer(1'b1, address, data, 4'hF, unused, error);
  endtask

  // Commits and CTRL writes in the cycle of a block's start of frame and the cycle before
  task test_commit_edges();
    mgw_frame  blocks                   [$];
    mgw_sc_cfg one = stair_cfg(1, 0);
    mgw_sc_cfg four = stair_cfg(4, 4);
    mgw_sc_cfg two = one.dup();
    int        first = env.items.size();
    int        expected                 [8] = '{1, 1, 1, 1, 4, 4, 1, 1};
    env.watchdog = 8000;
    two.iters = 2;
    set_cfg(one);
    channel_chain(8, noisy_snr(), blocks, "commit edges");
    fork
      send_all(blocks);
      begin
        longint t0;
        while (env.items.size() == first) @(posedge vif.clk);
        t0 = env.items[first].t0;

        // Block 3 keeps N = 1 against a commit in its own cycle, block 4 takes N = 4
        set_cfg(four, 0);
        write_at(t0 + 3 * 32, 12'h018, 32'd1);

        // Block 6 takes N = 1 from a commit one cycle ahead
        wait_cycle(t0 + 4 * 32);
        set_cfg(one, 0);
        write_at(t0 + 6 * 32 - 1, 12'h018, 32'd1);

        // Block 7 takes the pending N = 1, not the N = 2 written in its own cycle
        env.apb.write(12'h018, 32'd1);
        write_at(t0 + 7 * 32, 12'h008, two.ctrl_image());
      end
    join
    finish(8);
    foreach (expected[k])
      if (env.items[first+k].cfg.iters != expected[k])
        fail($sformatf(
             "block %0d took N=%0d, expected %0d", k, env.items[first+k].cfg.iters, expected[k]));
    $display("%s: blocks took N = 1, 1, 1, 1, 4, 4, 1, 1 as the collision rules give", name);
  endtask

  // Random gaps, timeouts, aborts, commits and backpressure in one long stream
  task test_random(int count);
    mgw_frame blocks                [$];
    int       first = env.sof_count;
    env.watchdog = 30000;
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_percent = 94;
    channel_chain(count, noisy_snr(), blocks, "random");
    fork
      for (int i = 0; i < count; i++) begin
        int choice = $urandom_range(99, 0);

        // Stall egress in bursts for the second half, which drops blocks at their copy
        if (i == count / 2) begin
          env.sink.mode      = SINK_BURSTS;
          env.sink.burst_max = 60;
        end
        spread(blocks, i, $urandom_range(8, 0));
        if (choice < 4) blocks[i].gap_before += $urandom_range(80, 9);
        else if (choice < 7)
          void'(cut_block(blocks[i], $urandom_range(3, 0), $urandom_range(30, 1)));
        else if (choice < 8) begin
          blocks[i].beats = 1;
          blocks[i].tlast_beat = 0;
        end
        env.src.send(blocks[i]);
      end
      while (env.sof_count < first + count) begin
        repeat ($urandom_range(600, 100)) @(posedge vif.clk);
        set_cfg(stair_cfg());
      end
    join
    env.sink.mode = SINK_READY;
    finish(-1);
    $display("%s: %0d blocks out, %0d breaks, %0d framing errors, drops %0d flush, %0d egress",
             name, env.results.size(), env.breaks, env.framing_errors, env.drops_flush,
             env.drops_egress);
    if (env.breaks == 0 || env.framing_errors == 0 || env.drops_egress == 0)
      fail("no break, framing error or egress drop happened");
  endtask

  // Ties, zero LLRs and errors confined to the parity columns
  task test_corners();
    mgw_frame blocks[$];
    env.watchdog = 20000;

    // Zero LLRs and equal magnitudes
    channel_chain(10, noisy_snr(), blocks, "ties and zeros");
    foreach (blocks[b])
      for (int i = 0; i < SC_BITS; i++) begin
        int choice = $urandom_range(9, 0);
        if (choice == 0) blocks[b].llr[i] = 0;
        else if (choice < 4) blocks[b].llr[i] = blocks[b].llr[i] < 0 ? -4 : 4;
      end
    send_all(blocks);
    env.drain(100);

    // Errors in columns 111 to 127 only, in every fifth row
    set_cfg(stair_cfg());
    blocks.delete();
    codeword_chain(10, 6, 31, blocks, "parity errors");
    foreach (blocks[b])
      for (int r = 0; r < 128; r += 5) begin
        int i = r * 128 + $urandom_range(127, 111);
        blocks[b].llr[i] = mgw_frame::signed_llr(!blocks[b].code[i], $urandom_range(6, 1));
      end
    send_all(blocks);
    finish(20);
  endtask

  // Draw the noise of the blocks ahead of a chain's last
  function int reuse_snr();
    return hard ? $urandom_range(590, 570) : $urandom_range(510, 490);
  endfunction

  // Draw the last block from a noisier channel, so that the block ending the chain keeps failed
  // codewords whatever the configuration
  function void reuse_chain(int count, ref mgw_frame blocks[$], input string label);
    byte      code[SC_BITS];
    byte      llr [SC_BITS];
    mgw_frame last;
    channel_chain(count, reuse_snr(), blocks, label);
    last = blocks[blocks.size()-1];
    for (int i = 0; i < SC_BITS; i++) code[i] = last.code[i];
    mgw_sc_channel(code, hard ? $urandom_range(520, 500) : $urandom_range(460, 440), $urandom, llr);
    for (int i = 0; i < SC_BITS; i++) last.llr[i] = llr[i];
  endfunction

  function mgw_frame cut_start(int beats);
    mgw_frame probe = new_block("aborted");
    probe.beats      = beats;
    probe.tlast_beat = -1;
    return probe;
  endfunction

  // Wait for break number breaks since the baseline, then send the cut starts of frame from F and
  // the next chain right behind them, checking the numbers and start cycles that the spec gives
  task after_flush(int breaks, int probe_beats[$], mgw_frame next[$], int hold, output int offset,
                   output longint flush_end);
    mgw_sc_item end_item;
    int         first;
    int         beats = 0;
    while (env.breaks < breaks) @(posedge vif.clk);
    end_item  = env.chain[env.chain.size()-1];
    flush_end = env.flush_end;
    first     = env.items.size();
    foreach (probe_beats[i]) beats += probe_beats[i];

    fork
      begin
        wait_cycle(flush_end - 1);
        foreach (probe_beats[i]) env.src.send(cut_start(probe_beats[i]));
        send_all(next);
      end

      // Hold egress while the old chain's last blocks leave
      if (hold > 0) begin
        wait_cycle(flush_end + 90);
        env.sink.hold = 1;
        repeat (hold) @(posedge vif.clk);
        env.sink.hold = 0;
      end
    join

    foreach (probe_beats[i]) begin
      mgw_sc_item item = env.items[first+i];
      if (item.fate != SC_ABORT || item.number != end_item.number + 1 + i)
        fail($sformatf("cut start of frame %0d after F is %s", i, item.text()));
    end
    begin
      mgw_sc_item head = env.items[first+probe_beats.size()];
      offset = head.number - end_item.number;
      if (head.number != end_item.number + probe_beats.size() + 1 ||
          head.t0 != flush_end + beats || head.position != 0 ||
          head.t_last != head.t0 + `MGW_SC_BEATS - 1 + next[0].idle_inside())
        fail($sformatf("next chain starts with %s, completed at %0d, after F = %0d and end %s",
                       head.text(), head.t_last, flush_end, end_item.text()));
    end
  endtask

  // Check the noisy end blocks and the order of everything sent since the baseline
  function void check_reuse(int kept[$]);
    int ends = 0;
    if (env.results.size() != kept.size())
      fail($sformatf("%0d blocks out, expected %0d", env.results.size(), kept.size()));
    foreach (env.results[i]) begin
      mgw_sc_item item = env.results[i];
      if (item.number != kept[i])
        fail($sformatf("output %0d is %s, expected block %0d", i, item.text(), kept[i]));
      if (item.t_first - item.t0 != `MGW_LATENCY_S &&
          (i == 0 || item.t_first != env.results[i-1].t_leave + 1))
        fail($sformatf("%s first beat in %0d", item.text(), item.t_first));
      if (!item.status[`MGW_STS_CHAIN_END]) continue;
      ends++;
      if (item.status[`MGW_STS_FAILS] == 0 || item.res[SC_RES_ONES] + item.res[SC_RES_ZEROS] == 0)
        fail($sformatf("%s ends its chain with no fails or no corrections; construction did not hold",
                       item.text()));
    end
    if (env.drops_egress != 0 || env.drops_flush != 0 || env.drops_mode != 0)
      fail("a block was dropped");
    $display("%s: %0d blocks out in order, %0d chain ends, each with fails and corrections", name,
             kept.size(), ends);
  endfunction

  // Send blocks 0 to 2, aborted starts of frame in F to F + aborted - 1, then a chain of three
  task reuse_named(int aborted);
    mgw_frame  first[$];
    mgw_frame  next[$];
    int        probes[$];
    int        kept[$];
    int        offset;
    longint    flush_end;
    int        base;
    mgw_sc_cfg cfg = new();
    cfg.stair = 1;
    reduce(cfg);
    set_cfg(cfg);
    env.baseline();
    if (env.number_next != 0) fail("blocks were numbered before the first chain");
    base = env.items.size();

    reuse_chain(3, first, "first chain");
    reuse_chain(3, next, "next chain");
    repeat (aborted) probes.push_back(1);
    $display("%s: blocks 0 to 2, %0d aborted from F, then blocks %0d to %0d, reset weights", name,
             aborted, aborted + 3, aborted + 5);
    send_all(first);
    after_flush(1, probes, next, 0, offset, flush_end);
    if (flush_end != env.items[base+2].t0 + 228)
      fail($sformatf("flush of blocks 0 to 2 ends at %0d, expected t0_2 + 228 = %0d", flush_end,
                     env.items[base+2].t0 + 228));
    finish(6);
    for (int b = 0; b < 3; b++) kept.push_back(b);
    for (int b = 0; b < 3; b++) kept.push_back(aborted + 3 + b);
    check_reuse(kept);
    begin
      mgw_sc_item last = env.results[2];
      if (last.t_first != last.t0 + `MGW_LATENCY_S)
        fail($sformatf("block 2 first beat in %0d, expected %0d", last.t_first,
                       last.t0 + `MGW_LATENCY_S));
      $display("%s: block 2 left in t0 + 348 with status 0x%08h, then blocks %0d to %0d", name,
               last.status, aborted + 3, aborted + 5);
    end
  endtask

  task test_chain_reuse();
    mgw_frame blocks[$];
    int       counts[$];
    int       kept  [$];
    int       number;
    int       cases = 25;
    bit       offsets[16];
    env.watchdog = 40000;

    // Run the cases of 7 and 15 aborted blocks, each from rst_n
    reuse_named(7);
    top.pulse_rst_n(3);
    reuse_named(15);

    // Sweep 0 to 24 aborted blocks in random order on one stream of chains, so that the next
    // chain's first block takes every number e + m mod 16
    env.baseline();
    for (int a = 0; a < cases; a++) counts.push_back(a);
    counts.shuffle();
    set_cfg(stair_cfg());
    number = env.number_next;
    reuse_chain($urandom_range(5, 2), blocks, "sweep");
    foreach (blocks[i]) kept.push_back(number++);
    send_all(blocks);
    foreach (counts[c]) begin
      int probes[$];
      int hold = c % 4 == 3 ? $urandom_range(60, 20) : 0;
      int offset;
      longint flush_end;
      for (int i = 0; i < counts[c]; i++) probes.push_back(c % 2 ? $urandom_range(3, 1) : 1);
      number += counts[c];
      blocks.delete();
      reuse_chain($urandom_range(5, 2), blocks, "sweep");
      if (c % 3 == 2) for (int i = 1; i < blocks.size(); i++) spread(blocks, i, $urandom_range(8, 0));
      foreach (blocks[i]) kept.push_back(number++);
      set_cfg(stair_cfg(), 1);
      $display("%s: %0d aborted after the chain end, then %0d blocks, egress held %0d cycles", name,
               counts[c], blocks.size(), hold);
      after_flush(c + 1, probes, blocks, hold, offset, flush_end);
      offsets[offset%16] = 1;
    end
    finish(kept.size());
    check_reuse(kept);
    foreach (offsets[m])
      if (!offsets[m]) fail($sformatf("no next chain started at e + %0d mod 16", m));
    $display("%s: next chains started at every residue of e + m mod 16", name);
  endtask
endclass
