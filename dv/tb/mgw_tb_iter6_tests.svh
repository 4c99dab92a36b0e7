// Six-iteration mode top-level tests

class mgw_iter6_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
  endfunction

  // Run a test of this class, leaving taken low for any other name
  task run(string name, output bit taken);
    taken = 1;
    case (name)
      "mode6_smoke": test_smoke();
      "mode6_stall": test_stall();
      "mode6_latency": test_latency();
      "mode6_iters": test_iters();
      "mode6_early_weight": test_early_weight();
      "mode6_writes": test_writes();
      "mode6_idle_overrun": test_idle_overrun();
      "ctrl_bytes": test_ctrl_bytes();
      default: taken = 0;
    endcase
  endtask

  // Draw a six-iteration configuration, with rising weights so that early stop can happen
  function mgw_cfg random_cfg(bit rising = 0);
    mgw_cfg cfg = new();
    cfg.mode   = 1;
    cfg.iters  = $urandom_range(6, 1);
    cfg.window = $urandom_range(6, 0);
    cfg.early  = $urandom_range(1, 0);
    cfg.scale  = $urandom_range(8'h20, 8'h08);
    for (int k = 0; k < 6; k++) begin
      cfg.w[k] = $urandom_range(12, 1);
      cfg.t[k] = $urandom_range(14, 3);
      if (rising && k > 0 && cfg.w[k] < cfg.w[k-1]) cfg.w[k] = cfg.w[k-1];
    end
    cfg.normalise();
    return cfg;
  endfunction

  function mgw_frame noisy_frame(string label);
    return top.channel_frame(0, hard ? $urandom_range(560, 420) : $urandom_range(640, 480), label);
  endfunction

  // Space a frame's start of frame from the previous one, sent just before it
  function void space_after(mgw_frame frame, mgw_frame previous, int spacing);
    int length = previous == null ? 0 : 128 + previous.idle_inside();
    frame.gap_before = previous == null ? 0 : (spacing > length ? spacing - length : 0);
  endfunction

  // Decode a frame in the model under a configuration
  function void model_run(mgw_cfg cfg, mgw_frame frame, output int res[24],
                          output longint unsigned digest);
    int  model_cfg[24];
    byte info[INFO_BITS];
    byte bits[FRAME_BITS];
    cfg.to_model(hard, model_cfg);
    if (hard) begin
      foreach (bits[i]) bits[i] = frame.llr[i] < 0;
      mgw_model_decode(model_cfg, bits, info, res);
    end else mgw_model_decode(model_cfg, frame.llr, info, res);
    digest = 0;
    foreach (info[i]) digest = digest * 3 + info[i] + 1;
  endfunction

  // Send one low-noise frame in the six-iteration mode
  task test_smoke();
    mgw_cfg   cfg = new();
    int       snr = hard ? 750 : 700;
    mgw_frame frame = top.channel_frame(0, snr, "six-iteration smoke");
    cfg.mode   = 1;
    cfg.iters  = 6;
    cfg.window = 6;
    cfg.normalise();
    top.set_cfg(cfg);
    frame.expect_clean = 1;
    env.watchdog = env.cyc + 6000;
    $display("mode6_smoke: one frame at Eb/N0 %0d.%02d dB, %s", snr / 100, snr % 100, cfg.text());
    env.src.send(frame);
    env.expect_all_out(1);
    check_mode6_results(0);
  endtask

  // Hold egress inside the first six-iteration frame
  // A hold of 120 cycles makes the next frame wait for its predecessor's last beat, while every
  // set is still freed in time for the frames behind it.
  task test_stall();
    mgw_cfg   cfg = random_cfg(1);
    mgw_frame previous;
    int       frames = 8;
    int       late = 0;
    cfg.iters = 6;
    cfg.normalise();
    top.set_cfg(cfg);
    env.baseline();
    env.watchdog = env.cyc + 260 * frames + 6000;
    fork
      for (int i = 0; i < frames; i++) begin
        mgw_frame frame = noisy_frame("stalled six");
        space_after(frame, previous, 192);
        env.src.send(frame);
        previous = frame;
      end
      begin
        do @(posedge vif.clk); while (env.out_beat != 5);
        env.sink.hold = 1;
        $display("mode6_stall: egress held at cycle %0d for 120 cycles", env.cyc);
        repeat (120) @(posedge vif.clk);
        env.sink.hold = 0;
      end
    join
    env.expect_all_out(frames);
    foreach (env.results[i]) begin
      if (!env.results[i].expected.cfg.mode)
        $fatal(1, "mode6_stall: seq %0d ran in the four-iteration mode", env.results[i].expected.seq);
      if (!env.results[i].latency_exact) late++;
    end
    if (late == 0) $fatal(1, "mode6_stall: no frame waited for the held one");
    $display("mode6_stall: %0d of %0d frames left behind the hold, latency %0d to %0d", late, frames,
             env.latency_min, env.latency_max);
  endtask

  // Require the six-iteration latency and spacing of every frame out
  function void check_mode6_results(int first);
    for (int i = first; i < env.results.size(); i++) begin
      mgw_result result = env.results[i];
      if (!result.expected.cfg.mode)
        $fatal(1, "%s: seq %0d ran in the four-iteration mode", top.name, result.expected.seq);
      if (result.latency != `MGW_LATENCY_6 || !result.latency_exact)
        $fatal(1, "%s: seq %0d took %0d cycles, expected %0d", top.name, result.expected.seq,
               result.latency, `MGW_LATENCY_6);
      if (i > first && result.expected.t_sof - env.results[i-1].expected.t_sof < 192)
        $fatal(1, "%s: starts of frame %0d cycles apart, the stimulus needs 192", top.name,
               result.expected.t_sof - env.results[i-1].expected.t_sof);
    end
  endfunction

  // Send six-iteration frames with gaps up to the idle allowance
  task test_latency();
    mgw_frame previous;
    bit       seen[int];
    int       widest = 0;
    int       stopped = 0;
    int       count = 24;

    mgw_cfg   cfgs[$];
    env.watchdog = 260 * count + 5000;

    // Draw every N with early stop off and on
    for (int i = 0; i < count; i++) begin
      mgw_cfg cfg = random_cfg(1);
      cfg.iters = i % 6 + 1;
      cfg.early = (i / 6) % 2;
      cfgs.push_back(cfg);
    end
    top.set_cfg(cfgs[0]);

    for (int i = 0; i < count; i++) begin
      mgw_frame frame = noisy_frame("six-iteration");
      int       start = env.sof_count;
      case (i % 4)
        0: frame.scatter_idle(0);
        1: frame.scatter_idle(`MGW_IDLE_MAX_6);
        2: frame.idle_after[126] = `MGW_IDLE_MAX_6;
        default: frame.scatter_idle($urandom_range(`MGW_IDLE_MAX_6, 1));
      endcase
      space_after(frame, previous, i % 3 == 0 ? 192 : $urandom_range(260, 192));

      // Commit the next frame's configuration once this frame has started
      $display("mode6 latency: frame %0d, %0d idle cycles inside, %0d before, %s", i,
               frame.idle_inside(), frame.gap_before, cfgs[i].text());
      fork
        env.src.send(frame);
        if (i + 1 < count) begin
          while (env.sof_count <= start) @(posedge vif.clk);
          top.set_cfg(cfgs[i+1]);
        end
      join
      previous = frame;
    end
    env.expect_all_out(count);
    check_mode6_results(0);

    // Check the spread of the stimulus
    foreach (env.results[i]) begin
      mgw_cfg cfg = env.results[i].expected.cfg;
      seen[10*cfg.iters+cfg.early] = 1;
      stopped += env.results[i].status[`MGW_STS_EARLY];
    end
    foreach (env.src.sent[i]) if (env.src.sent[i].idle_inside() > widest) widest = env.src.sent[i].idle_inside();
    for (int n = 1; n <= 6; n++)
      for (int early = 0; early <= 1; early++)
        if (!seen.exists(10 * n + early))
          $fatal(1, "mode6 latency: no frame with N=%0d and early stop %0d", n, early);
    if (widest != `MGW_IDLE_MAX_6) $fatal(1, "mode6 latency: widest gap %0d", widest);
    if (stopped == 0) $fatal(1, "mode6 latency: no frame stopped early");
    $display("mode6 latency: %0d frames, all %0d cycles, %0d stopped early, widest gap %0d",
             env.results.size(), `MGW_LATENCY_6, stopped, widest);
  endtask

  // Sign a stored magnitude at scale 0x10
  function byte level(byte value, int magnitude);
    if (magnitude == 7) magnitude = $urandom_range(31, 7);
    return mgw_frame::signed_llr(value, magnitude);
  endfunction

  // Encode random information with right signs of magnitude 2 to 7
  function mgw_frame built_frame(string label);
    mgw_frame frame = new();
    byte      info[INFO_BITS];
    foreach (info[i]) info[i] = $urandom_range(1, 0);
    mgw_model_encode(info, frame.code);
    frame.known_code = 1;
    foreach (frame.llr[i]) frame.llr[i] = level(frame.code[i], $urandom_range(7, 2));
    frame.label = label;
    return frame;
  endfunction

  function void set_wrong(mgw_frame frame, int row, int column, int magnitude);
    int index = row * 256 + column;
    frame.llr[index] = level(byte'(frame.code[index] == 0), magnitude);
  endfunction

  function void set_right(mgw_frame frame, int row, int column, int magnitude);
    int index = row * 256 + column;
    frame.llr[index] = level(frame.code[index], magnitude);
  endfunction

  // Draw distinct values below limit
  function void distinct(int count, int limit, ref int picked[$]);
    int order[$];
    for (int i = 0; i < limit; i++) order.push_back(i);
    order.shuffle();
    picked.delete();
    for (int i = 0; i < count; i++) picked.push_back(order[i]);
  endfunction

  // Tell whether a word with these errors lies within two flips of a codeword
  // A match of one or two locators counts whatever the parity, which rejects a few patterns that
  // would fail but never passes one that decodes.
  function bit near_codeword(int positions[$]);
    int s1 = 0;
    int s3 = 0;
    foreach (positions[i]) begin
      s1 ^= mgw_gf::locator(positions[i]);
      s3 ^= mgw_gf::locator_cube(positions[i]);
    end
    if (s1 == 0) return s3 == 0;
    if (mgw_gf::locator_cube(mgw_gf::position_of(s1)) == s3) return 1;
    for (int x = 0; x < 255; x++) begin
      int rest = s1 ^ mgw_gf::locator(x);
      if (rest != 0 && (mgw_gf::locator_cube(x) ^ mgw_gf::locator_cube(mgw_gf::position_of(rest))) == s3)
        return 1;
    end
    return 0;
  endfunction

  // Allow a stop after the given halves
  function mgw_cfg stop_cfg(int halves);
    mgw_cfg cfg = random_cfg();
    cfg.iters = $urandom_range(6, (halves + 2) / 2);
    cfg.early = 1;
    cfg.scale = 'h10;
    return cfg;
  endfunction

  // Keep w_1 to w_j below 7, w_(j+1) at 7 or more and every later weight above it
  function void step_weights(mgw_cfg cfg, int j, int low, int high);
    for (int k = 0; k < 6; k++)
      if (k < j) cfg.w[k] = $urandom_range(high, low);
      else if (k == j) cfg.w[k] = $urandom_range(10, 7);
      else cfg.w[k] = $urandom_range(12, cfg.w[j] + 1);
  endfunction

  // Give every later weight the stop's own weight, with all six iterations in play
  // The rule allows a stop on equal weights, so this copy tells a stop held back by a strict
  // comparison from a stop allowed.
  function mgw_cfg flat_after_stop(mgw_cfg cfg, int halves);
    mgw_cfg flat = cfg.copy();
    int     stop_index = (halves - 2) / 2;
    flat.iters = 6;
    for (int k = stop_index + 1; k < 6; k++) flat.w[k] = flat.w[stop_index];
    flat.normalise();
    return flat;
  endfunction

  // Stop after 2j+2 halves with one wrong bit of stored magnitude 7 (soft build)
  // The bit comes back wrong in every half whose weight is below 7, so half 2j+1 is the first quiet one.
  function void wrong_bit_case(int j, int low, int error_magnitude, output mgw_frame frame,
                                output mgw_cfg cfg);
    cfg = stop_cfg(2 * j + 2);
    cfg.window = 0;
    step_weights(cfg, j, low, 6);
    cfg.normalise();
    frame = built_frame($sformatf("one wrong bit for %0d halves", 2 * j + 2));
    begin
      int index = $urandom_range(FRAME_BITS - 1, 0);
      frame.llr[index] = mgw_frame::signed_llr(byte'(frame.code[index] == 0), error_magnitude);
    end
    frame.expect_clean = 1;
  endfunction

  // Fail one row until its columns leave the window (soft build)
  // The row holds three wrong bits of magnitude 7 and a right bit of magnitude 1. Attempt A fails
  // on three errors, and attempt B flips the weak right bit into four errors that no codeword lies
  // within two flips of. Each column holds one wrong bit, vetoed while the window lasts.
  function void failing_row(mgw_frame frame);
    int row = $urandom_range(255, 0);
    int columns[$];
    do distinct(4, 255, columns); while (near_codeword(columns));
    for (int i = 0; i < 3; i++) set_wrong(frame, row, columns[i], 7);
    set_right(frame, row, columns[3], 1);
  endfunction

  // Stop after 2j+3 halves: columns vetoed in iterations 1 to j correct the row in half 2j+1
  function void failing_row_case(int j, int low, output mgw_frame frame, output mgw_cfg cfg);
    cfg = stop_cfg(2 * j + 3);
    cfg.window = j;
    step_weights(cfg, j, low, 5);
    for (int k = 0; k < j; k++) cfg.t[k] = $urandom_range(7, 2);
    cfg.normalise();
    frame = built_frame($sformatf("failing row for %0d halves", 2 * j + 3));
    failing_row(frame);
    frame.expect_clean = 1;
  endfunction

  // Stop after g+2 halves with a band of rows of three wrong bits each (hard build)
  // Row i holds band columns i to i+2, so only the two columns at each end hold fewer than three
  // wrong bits. Columns and rows then correct the band from both ends, the last of them in half g.
  // A single wrong bit, corrected in half 0, stands for g = 0.
  function void band_case(int halves, output mgw_frame frame, output mgw_cfg cfg);
    int rows[$];
    int columns[$];
    int g = halves - 2;
    cfg = stop_cfg(halves);
    cfg.normalise();
    frame = built_frame($sformatf("band for %0d halves", halves));
    if (g == 0) set_wrong(frame, $urandom_range(255, 0), $urandom_range(255, 0), 7);
    else begin
      distinct(2 * g - 1, 256, rows);
      distinct(2 * g + 1, 256, columns);
      foreach (rows[i])
        for (int d = 0; d < 3; d++) set_wrong(frame, rows[i], columns[i+d], 7);
    end
    frame.expect_clean = 1;
  endfunction

  // Build a stop after the given halves
  function void stop_case(int halves, output mgw_frame frame, output mgw_cfg cfg);
    if (hard) band_case(halves, frame, cfg);
    else if (halves % 2 == 0) wrong_bit_case(halves / 2 - 1, 1, $urandom_range(31, 7), frame, cfg);
    else failing_row_case((halves - 3) / 2, 1, frame, cfg);
  endfunction

  // Fail and veto in iterations 5 and 6
  function void late_failure_case(output mgw_frame frame, output mgw_cfg cfg);
    cfg = random_cfg();
    cfg.iters = 6;
    cfg.scale = 'h10;
    frame = built_frame("failing through iteration 6");
    if (hard) begin
      int rows[$];
      int columns[$];
      distinct(3, 256, rows);
      distinct(3, 256, columns);
      foreach (rows[i])
        foreach (columns[k]) set_wrong(frame, rows[i], columns[k], 7);
    end else begin
      cfg.window = 6;
      for (int k = 0; k < 6; k++) begin
        cfg.w[k] = $urandom_range(5, 1);
        cfg.t[k] = $urandom_range(7, 2);
      end
      failing_row(frame);
    end
    cfg.normalise();
  endfunction

  // Check the stop in the model
  function void expect_stop(mgw_cfg cfg, mgw_frame frame, int halves);
    int              res[24];
    longint unsigned digest;
    model_run(cfg, frame, res, digest);
    if (!res[RES_EARLY] || res[RES_HALVES] != halves)
      $fatal(1, "%s: frame built to stop after %0d halves gave %0d halves, early %0d (%s)",
             top.name, halves, res[RES_HALVES], res[RES_EARLY], cfg.text());
  endfunction

  // Hold early stop back with a last weight below the others
  // Each frame is built to stop after 2 to 11 halves under rising weights, so that every one of
  // w_1 to w_5 holds a stop. With w_6 below w_1 to w_5 half 11 weighs less than any stop's half,
  // so the same frame must run all 12 halves.
  task test_early_weight();
    mgw_frame frames[$];
    mgw_cfg   rising[$];
    mgw_cfg   falling[$];
    int       built[$];
    mgw_frame previous;
    if (hard) $fatal(1, "mode6_early_weight: the hard build has no weights");
    env.watchdog = env.cyc + 30000;

    // Build the stops and check both settings in the model
    for (int halves = 2; halves <= 11; halves++) begin
      mgw_frame        frame;
      mgw_cfg          cfg;
      mgw_cfg          low_last;
      int              lowest = 12;
      int              res[24];
      longint unsigned digest;
      if (halves % 2 == 0) wrong_bit_case(halves / 2 - 1, 2, $urandom_range(31, 7), frame, cfg);
      else failing_row_case((halves - 3) / 2, 2, frame, cfg);
      cfg.iters = 6;
      cfg.normalise();
      expect_stop(cfg, frame, halves);
      low_last = cfg.copy();
      for (int k = 0; k < 5; k++) if (low_last.w[k] < lowest) lowest = low_last.w[k];
      low_last.w[5] = $urandom_range(lowest - 1, 1);
      low_last.normalise();
      model_run(low_last, frame, res, digest);
      if (res[RES_EARLY] || res[RES_HALVES] != 12)
        $fatal(1, "mode6_early_weight: the model stops a frame after %0d halves with %s",
               res[RES_HALVES], low_last.text());
      frame.label = $sformatf("stops after %0d halves", halves);
      frames.push_back(frame);
      rising.push_back(cfg);
      falling.push_back(low_last);
      built.push_back(halves);
    end

    // Send every frame with its rising weights, then with w_6 lowered
    env.baseline();
    for (int pass_index = 0; pass_index < 2; pass_index++)
      foreach (frames[i]) begin
        mgw_cfg cfg = pass_index ? falling[i] : rising[i];
        top.set_cfg(cfg);
        space_after(frames[i], previous, 192);
        $display("mode6_early_weight: %s, sent with %s", frames[i].label, cfg.text());
        env.src.send(frames[i]);
        previous = frames[i];
      end
    env.expect_all_out(2 * frames.size());
    check_mode6_results(0);
    foreach (frames[i]) begin
      bit [31:0] stopped = env.results[i].status;
      bit [31:0] held = env.results[i+frames.size()].status;
      if (stopped[`MGW_STS_HALVES] != built[i] || !stopped[`MGW_STS_EARLY])
        $fatal(1, "mode6_early_weight: frame built to stop after %0d halves gave status 0x%08h",
               built[i], stopped);
      if (held[`MGW_STS_HALVES] != 12 || held[`MGW_STS_EARLY])
        $fatal(1, "mode6_early_weight: seq %0d stopped with w_6 below w_1 to w_5, status 0x%08h",
               held[15:0], held);
    end
    $display("mode6_early_weight: stops after 2 to 11 halves, all 12 halves with w_6 lowered");
  endtask

  // Sweep iterations and windows, fail late and stop early after every half
  task test_iters();
    mgw_frame        previous;
    mgw_frame        late_frame;
    mgw_cfg          late_cfg;
    mgw_frame        picked[int];
    mgw_cfg          picked_cfg[int];
    mgw_cfg          flat_cfg[int];
    int              wanted[$];
    int              sent = 0;
    env.watchdog = 400000;

    // Sweep every iteration count against every window, or early stop in the hard build
    for (int n = 1; n <= 6; n++)
      for (int variant = 0; variant <= (hard ? 1 : 6); variant++) begin
        mgw_cfg   cfg = random_cfg();
        mgw_frame frame = noisy_frame("sweep");
        cfg.iters = n;
        if (hard) cfg.early = variant;
        else cfg.window = variant;

        // Lower the late thresholds so that the windows of iterations 5 and 6 veto
        if (cfg.window >= 5) begin
          cfg.t[4] = $urandom_range(2, 0);
          cfg.t[5] = $urandom_range(2, 0);
        end
        space_after(frame, previous, 192);
        top.set_cfg(cfg);
        $display("mode6 iters: %s", cfg.text());
        env.src.send(frame);
        previous = frame;
        sent++;
      end

    // Send a frame that still fails, and vetoes in the soft build, in iterations 5 and 6
    late_failure_case(late_frame, late_cfg);
    space_after(late_frame, previous, 192);
    top.set_cfg(late_cfg);
    $display("mode6 iters: %s, %s", late_frame.label, late_cfg.text());
    env.src.send(late_frame);
    sent++;
    env.expect_all_out(sent);
    check_mode6_results(0);
    foreach (env.results[i]) begin
      $display("mode6 iters: N=%0d l=%0d es=%0d gave status 0x%08h", env.results[i].expected.cfg.iters,
               env.results[i].expected.cfg.window, env.results[i].expected.cfg.early,
               env.results[i].status);
    end
    for (int k = 5; k <= 6; k++) begin
      int fails = env.results[sent-1].expected.res[res_fail(k)];
      int vetoes = env.results[sent-1].expected.res[res_veto(k)];
      $display("mode6 iters: iteration %0d, %0d failed and %0d vetoed codewords", k, fails, vetoes);
      if (fails == 0 || (!hard && vetoes == 0))
        $fatal(1, "mode6 iters: the failing frame left iteration %0d without failures or vetoes", k);
    end

    // Build a frame for every early stop, after 2 to 11 halves
    for (int halves = 2; halves <= 11; halves++) wanted.push_back(halves);
    wanted.shuffle();
    foreach (wanted[i]) begin
      stop_case(wanted[i], picked[wanted[i]], picked_cfg[wanted[i]]);
      flat_cfg[wanted[i]] = flat_after_stop(picked_cfg[wanted[i]], wanted[i]);
      expect_stop(picked_cfg[wanted[i]], picked[wanted[i]], wanted[i]);
      expect_stop(flat_cfg[wanted[i]], picked[wanted[i]], wanted[i]);
    end
    wanted.sort();

    // Send the built frames with early stop on, then off, then on with flat later weights
    env.baseline();
    previous = null;
    for (int pass_index = 0; pass_index < 3; pass_index++) begin
      foreach (picked[halves]) begin
        mgw_cfg cfg = pass_index == 2 ? flat_cfg[halves] : picked_cfg[halves].copy();
        cfg.early = pass_index != 1;
        top.set_cfg(cfg);
        space_after(picked[halves], previous, 192);
        $display("mode6 iters: %s, %s", picked[halves].label, cfg.text());
        env.src.send(picked[halves]);
        previous = picked[halves];
      end
    end
    env.expect_all_out(3 * picked.size());
    check_mode6_results(0);
    begin
      int index = 0;
      foreach (picked[halves]) begin
        mgw_result on = env.results[index];
        mgw_result off = env.results[index+picked.size()];
        mgw_result flat = env.results[index+2*picked.size()];
        if (on.status[`MGW_STS_HALVES] != halves || !on.status[`MGW_STS_EARLY])
          $fatal(1, "mode6 iters: frame built for %0d halves gave status 0x%08h", halves,
                 on.status);
        if (flat.status[`MGW_STS_HALVES] != halves || !flat.status[`MGW_STS_EARLY])
          $fatal(1, "mode6 iters: frame built for %0d halves gave status 0x%08h with flat weights",
                 halves, flat.status);
        if (off.status[`MGW_STS_HALVES] != 2 * picked_cfg[halves].iters || off.status[`MGW_STS_EARLY])
          $fatal(1, "mode6 iters: frame without early stop gave status 0x%08h", off.status);
        if (on.status[31:21] != off.status[31:21])
          $fatal(1, "mode6 iters: status 0x%08h with early stop, 0x%08h without", on.status,
                 off.status);
        for (int b = 0; b < INFO_BITS; b++)
          if (on.info[b] != off.info[b])
            $fatal(1, "mode6 iters: decisions after %0d halves differ without early stop", halves);
        index++;
      end
    end
    $display("mode6 iters: early stops after each of %0d to %0d halves, the same decisions without early stop",
             wanted[0], wanted[$]);
  endtask

  // Write the configuration while six-iteration frames are in flight
  task write_random(int choice);
    mgw_cfg cfg = random_cfg();
    case (choice)
      0: env.apb.write(12'h010, cfg.weights_word());
      1: env.apb.write(12'h014, cfg.thresh_word());
      2: env.apb.write(12'h01C, cfg.iter56_word());
      3: env.apb.write(12'h008, cfg.ctrl_word());
      4: env.apb.write(12'h00C, cfg.scale_word());
      default: env.apb.write(12'h018, 32'd1);
    endcase
  endtask

  function bit [31:0] register_word(mgw_cfg cfg, int kind);
    case (kind)
      0: return cfg.ctrl_word();
      1: return cfg.scale_word();
      2: return cfg.weights_word();
      3: return cfg.thresh_word();
      default: return cfg.iter56_word();
    endcase
  endfunction

  function bit same_cfg(mgw_cfg a, mgw_cfg b);
    for (int kind = 0; kind < 5; kind++)
      if (register_word(a, kind) != register_word(b, kind)) return 0;
    return 1;
  endfunction

  function bit same_output(mgw_result a, mgw_result b);
    if (a.status[31:16] != b.status[31:16]) return 0;
    for (int i = 0; i < INFO_BITS; i++) if (a.info[i] != b.info[i]) return 0;
    return 1;
  endfunction

  function void take_register(mgw_cfg cfg, mgw_cfg source, int kind);
    case (kind)
      0: cfg.write_ctrl(source.ctrl_word());
      1: cfg.write_scale(source.scale_word());
      2: cfg.write_weights(source.weights_word());
      3: cfg.write_thresh(source.thresh_word());
      default: cfg.write_iter56(source.iter56_word());
    endcase
  endfunction

  // Build a frame and a change of one register that changes the frame's result
  // In the hard build only CTRL can change a result, so a change of any other register is built to
  // leave it as it was.
  function void write_case(int kind, output mgw_frame frame, output mgw_cfg own_cfg,
                           output mgw_cfg new_cfg);
    int halves = $urandom_range(11, 2);
    int j = kind == 1 ? $urandom_range(4, 1) : (kind == 2 ? $urandom_range(3, 0) : (kind == 3 ? 0 : 4));
    if (kind == 0 || hard) stop_case(halves, frame, own_cfg);
    else wrong_bit_case(j, kind == 1 ? 4 : 1, kind == 1 ? $urandom_range(8, 7) : $urandom_range(31, 7),
                         frame, own_cfg);
    new_cfg = own_cfg.copy();
    if (hard && kind != 0) begin
      do begin
        new_cfg = own_cfg.copy();
        take_register(new_cfg, random_cfg(), kind);
      end while (register_word(new_cfg, kind) == register_word(own_cfg, kind));
    end else case (kind)

      // Stop early no more, or end before the stop, which can leave wrong bits
      0: if ($urandom_range(1, 0)) new_cfg.early = 0;
         else begin
           new_cfg.iters = $urandom_range(halves / 2, 1);
           frame.expect_clean = 0;
         end

      // Store the wrong bit at 4 or less, which no weight is below
      1: new_cfg.scale = $urandom_range(8'h08, 8'h04);

      // Lower the first weight of 7 or more, so that its halves change the bit again
      2: new_cfg.w[j] = $urandom_range(6, 1);

      // Open a window of one iteration and bring T_1 down to the wrong bit, which is vetoed
      3: begin
        own_cfg.window = 1;
        own_cfg.t[0] = $urandom_range(14, 8);
        new_cfg = own_cfg.copy();
        new_cfg.t[0] = $urandom_range(7, 2);
      end

      // Lower w_5 below the wrong bit, so that no half can stop
      default: new_cfg.w[4] = $urandom_range(6, 1);
    endcase
    own_cfg.normalise();
    new_cfg.normalise();
  endfunction

  // Write each register while a frame is in flight, then send the frame again after the commit
  task test_writes();
    bit [11:0]       address[5] = '{12'h008, 12'h00C, 12'h010, 12'h014, 12'h01C};
    string           register_name[5] = '{"CTRL", "SCALE", "WEIGHTS", "THRESH", "ITER56"};
    int              kinds[$] = '{0, 1, 2, 3, 4};
    int              later = $urandom_range(4, 0);
    int              first[5];
    int              copies[5];
    bit              changes[5];
    mgw_cfg          own_cfgs[5];
    mgw_cfg          new_cfgs[5];
    mgw_frame        previous;
    int              sent = 0;
    int              count = 16;
    int              sensitive = 0;
    int              writes = 0;
    bit              running = 1;
    env.watchdog = env.cyc + 20000;

    kinds.shuffle();
    foreach (kinds[i]) begin
      int              kind = kinds[i];
      mgw_frame        frame;
      int              own_res[24];
      int              new_res[24];
      longint unsigned own_digest;
      longint unsigned new_digest;
      write_case(kind, frame, own_cfgs[kind], new_cfgs[kind]);
      model_run(own_cfgs[kind], frame, own_res, own_digest);
      model_run(new_cfgs[kind], frame, new_res, new_digest);
      changes[kind] = own_digest != new_digest || own_res[RES_HALVES] != new_res[RES_HALVES] ||
                      own_res[RES_EARLY] != new_res[RES_EARLY] ||
                      own_res[RES_FAILS] != new_res[RES_FAILS];
      if (changes[kind] != (kind == 0 || !hard))
        $fatal(1, "mode6 writes: %s change built to %s the result %s it (%0d halves, then %0d)",
               register_name[kind], hard && kind != 0 ? "keep" : "change",
               changes[kind] ? "changes" : "keeps", own_res[RES_HALVES], new_res[RES_HALVES]);
      $display("mode6 writes: %s in flight%s, %0d halves before, %0d after, %s then %s",
               register_name[kind], kind == later ? ", committed one frame later" : "",
               own_res[RES_HALVES], new_res[RES_HALVES], own_cfgs[kind].text(),
               new_cfgs[kind].text());

      // Write and commit in the frame's ingress, or commit in the next copy's
      // Both land before beat 127, so a frame that took a setting at its decode start or later
      // would decode like the copy after the commit.
      top.set_cfg(own_cfgs[kind]);
      first[kind]  = sent;
      copies[kind] = kind == later ? 3 : 2;
      for (int copy = 0; copy < copies[kind]; copy++) begin
        int start = env.sof_count;
        space_after(frame, previous, $urandom_range(240, 192));
        fork
          env.src.send(frame);
          if (copy < copies[kind] - 1) begin
            while (env.sof_count <= start) @(posedge vif.clk);
            repeat ($urandom_range(100, 1)) @(posedge vif.clk);
            if (copy == 0) env.apb.write(address[kind], register_word(new_cfgs[kind], kind));
            if (copy == copies[kind] - 2) env.apb.write(12'h018, 32'd1);
          end
        join
        previous = frame;
        sent++;
      end
    end
    env.expect_all_out(sent);
    check_mode6_results(0);

    // Check the configuration and output of every copy
    for (int kind = 0; kind < 5; kind++) begin
      int last = first[kind] + copies[kind] - 1;
      for (int copy = 0; copy < copies[kind]; copy++) begin
        mgw_cfg wanted = copy == copies[kind] - 1 ? new_cfgs[kind] : own_cfgs[kind];
        if (!same_cfg(env.results[first[kind]+copy].expected.cfg, wanted))
          $fatal(1, "mode6 writes: %s copy %0d took %s, expected %s", register_name[kind], copy,
                 env.results[first[kind]+copy].expected.cfg.text(), wanted.text());
      end
      if (copies[kind] == 3 && !same_output(env.results[first[kind]], env.results[first[kind]+1]))
        $fatal(1, "mode6 writes: %s written without a commit changed the next frame",
               register_name[kind]);
      if (same_output(env.results[first[kind]], env.results[last]) == changes[kind])
        $fatal(1, "mode6 writes: %s commit gave status 0x%08h, then 0x%08h", register_name[kind],
               env.results[first[kind]].status, env.results[last].status);
      env.coverage.sample_write(kind, copies[kind] == 3);
    end
    $display("mode6 writes: CTRL, SCALE, WEIGHTS, THRESH and ITER56 each written in flight, %s committed a frame later",
             register_name[later]);

    // Write at random while frames are in flight
    env.baseline();
    env.watchdog = env.cyc + 300 * count + 8000;
    previous = null;
    top.set_cfg(random_cfg());
    fork
      begin
        for (int i = 0; i < count; i++) begin
          mgw_frame frame = noisy_frame("written in flight");
          frame.scatter_idle($urandom_range(`MGW_IDLE_MAX_6, 0));
          space_after(frame, previous, $urandom_range(240, 192));
          env.src.send(frame);
          previous = frame;
        end
        repeat (`MGW_LATENCY_6) @(posedge vif.clk);
        running = 0;
      end
      while (running) begin
        repeat ($urandom_range(40, 4)) @(posedge vif.clk);
        write_random($urandom_range(5, 0));
        writes++;
      end
    join

    // Keep the configuration each frame took at its start of frame
    env.expect_all_out(count);
    check_mode6_results(0);
    for (int i = 0; i + 2 < env.results.size(); i++) begin
      mgw_result       result = env.results[i];
      mgw_cfg          other = env.results[i+2].expected.cfg;
      int              res[24];
      longint unsigned digest;
      longint unsigned own_digest;
      int              own[24];
      model_run(result.expected.cfg, result.stimulus, own, own_digest);
      model_run(other, result.stimulus, res, digest);
      if (digest != own_digest || res[RES_HALVES] != own[RES_HALVES] ||
          res[RES_FAILS] != own[RES_FAILS])
        sensitive++;
    end
    $display("mode6 writes: %0d random writes, %0d frames that a later configuration would change",
             writes, sensitive);
  endtask

  // Build a frame with idle cycles after one beat, or scattered where place is negative
  function mgw_frame idle_frame(int place, int idle, string label);
    mgw_frame frame = noisy_frame(label);
    if (place < 0) frame.scatter_idle(idle);
    else frame.idle_after[place] = idle;
    frame.gap_before = 20;
    return frame;
  endfunction

  // Send frames and require each start of frame to be kept
  task send_kept(mgw_frame frames[$]);
    foreach (frames[i]) begin
      int sof = env.sof_count;
      $display("mode6 idle overrun: seq %0d, %s, %0d idle cycles inside, %0d beats", env.seq_next,
               frames[i].label, frames[i].idle_inside(), frames[i].beats);
      env.src.send(frames[i]);
      if (env.sof_fate[sof] != FATE_KEPT)
        $fatal(1, "mode6 idle overrun: start of frame of %s not kept (%s)", frames[i].label,
               env.sof_fate[sof].name());
    end
  endtask

  // Read IRQ_STATUS bits 0 and 1, drop and framing error
  task expect_framing_irq(bit framing, string what);
    bit [31:0] status;
    top.read_reg(12'h030, status);
    if (status[1:0] !== {framing, 1'b0})
      $fatal(1, "mode6 idle overrun: IRQ_STATUS 0x%08h %s, expected framing bit %0d and no drop",
             status, what, framing);
  endtask

  // Idle G and G + 1 cycles in six-iteration frames, and a start of frame right after an overrun
  task test_idle_overrun();
    longint unsigned delta[`MGW_COUNTERS];
    int              places[3] = '{0, 63, 126};
    mgw_frame        frames[$];
    bit              kept[$];
    int              first_seq;
    int              next = 0;
    int              overruns = 0;
    int              out = 0;
    mgw_frame        cut;
    mgw_frame        after;
    mgw_cfg          cfg = random_cfg(1);
    top.set_cfg(cfg);
    env.apb.write(12'h030, 32'h3F);
    env.baseline();
    env.watchdog = env.cyc + 40000;
    first_seq = env.seq_next;
    $display("mode6 idle overrun: %s, allowance %0d cycles", cfg.text(), `MGW_IDLE_MAX_6);

    // Meet the allowance at three places and scattered
    foreach (places[p]) frames.push_back(idle_frame(places[p], `MGW_IDLE_MAX_6, "idle allowance"));
    frames.push_back(idle_frame(-1, `MGW_IDLE_MAX_6, "idle allowance scattered"));
    foreach (frames[i]) kept.push_back(1);
    send_kept(frames);
    env.expect_all_out(frames.size());
    check_mode6_results(0);
    expect_framing_irq(0, "after frames within the allowance");
    next = frames.size();

    // Exceed the allowance, each overrun followed by a frame that meets it
    // A gap after beat 0 or 63 puts beat 126 in the overrun cycle, and one after beat 126 leaves
    // that cycle idle. The frame with 136 idle cycles stays idle for 40 cycles past the overrun.
    foreach (places[p]) begin
      frames.push_back(idle_frame(places[p], `MGW_IDLE_MAX_6 + 1, "idle allowance exceeded"));
      frames.push_back(idle_frame((places[p] + 64) % 127, `MGW_IDLE_MAX_6, "idle allowance"));
    end
    frames.push_back(idle_frame(126, `MGW_IDLE_MAX_6 + 40, "idle allowance exceeded by 40"));
    frames.push_back(idle_frame(-1, `MGW_IDLE_MAX_6, "idle allowance scattered"));
    frames.push_back(idle_frame(-1, `MGW_IDLE_MAX_6 + 1, "idle allowance exceeded, scattered"));

    // Stop after beat 126 and start the next frame in the cycle after the overrun
    cut = idle_frame(126, 0, "stopped after beat 126");
    cut.beats = 127;
    after = idle_frame(-1, `MGW_IDLE_MAX_6, "start of frame after the overrun");
    after.gap_before = `MGW_IDLE_MAX_6 + 1;
    frames.push_back(cut);
    frames.push_back(after);
    for (int i = next; i < frames.size(); i++) begin
      kept.push_back(frames[i].idle_inside() <= `MGW_IDLE_MAX_6 && frames[i].beats == 128);
      if (!kept[i]) overruns++;
    end

    env.baseline();
    frames = frames[next:$];
    send_kept(frames);
    env.drain();
    env.check_accounting(delta);
    expect_framing_irq(1, "after the overruns");

    // Check the errors and the frames kept, by sequence number
    if (env.framing_errors != overruns || delta[CNT_FRAMING_ERR] != overruns)
      $fatal(1, "mode6 idle overrun: %0d framing errors predicted, FRAMING_ERR rose by %0d, %0d overruns sent",
             env.framing_errors, delta[CNT_FRAMING_ERR], overruns);
    if (env.frames_missing != 0 || env.results.size() != frames.size() - overruns)
      $fatal(1, "mode6 idle overrun: %0d frames out, %0d missing, %0d expected", env.results.size(),
             env.frames_missing, frames.size() - overruns);
    for (int i = next; i < kept.size(); i++)
      if (kept[i]) begin
        if (env.results[out].expected.seq != first_seq + i)
          $fatal(1, "mode6 idle overrun: output frame %0d is seq %0d, expected %0d", out,
                 env.results[out].expected.seq, first_seq + i);
        out++;
      end
    check_mode6_results(0);
    env.apb.write(12'h030, 32'h02);
    expect_framing_irq(0, "after the framing bit was cleared");
    $display("mode6 idle overrun: %0d overruns aborted, %0d frames within the allowance out at %0d cycles",
             overruns, env.results.size(), `MGW_LATENCY_6);
  endtask

  // Write CTRL by bytes and decode a frame under each setting
  task ctrl_step(bit [31:0] data, bit [3:0] strobe, bit [31:0] expected, string what);
    int first = env.results.size();
    int sof = env.sof_count;
    env.apb.write(12'h008, data, strobe);
    top.expect_reg(12'h008, expected, what);
    if (env.shadow.ctrl_word() != expected)
      $fatal(1, "ctrl bytes: %s, the register image gives 0x%08h", what, env.shadow.ctrl_word());
    env.apb.write(12'h018, 32'd1);
    env.src.send(top.channel_frame(0, hard ? 700 : 560, what));
    repeat (8) @(posedge vif.clk);
    top.expect_reg(12'h020, expected, {what, ", active"});
    env.drain();
    if (env.sof_fate[sof] != FATE_KEPT || env.results.size() != first + 1 || env.frames_missing != 0)
      $fatal(1, "ctrl bytes: %s, start of frame %s, %0d frames out", what, env.sof_fate[sof].name(),
             env.results.size() - first);
    if (env.results[first].expected.cfg.ctrl_word() != expected)
      $fatal(1, "ctrl bytes: %s, frame took 0x%08h", what,
             env.results[first].expected.cfg.ctrl_word());
    $display("ctrl bytes: %s, CTRL 0x%03h, status 0x%08h, latency %0d", what, expected,
             env.results[first].status, env.results[first].latency);
  endtask

  task test_ctrl_bytes();
    longint unsigned delta[`MGW_COUNTERS];
    int              first;
    env.watchdog = 40000;

    // Expected values follow the CTRL write rule, byte 0 clamped by its own mode bit
    ctrl_step(32'h0000_01E6, 4'b1111, 32'h0000_01E6, "six iterations, window 6");
    ctrl_step(32'h0000_0000, 4'b0010, 32'h0000_00E6, "byte 1 alone clears early stop");
    ctrl_step(32'h0000_0066, 4'b0001, 32'h0000_0044, "mode bit cleared clamps N and l to 4");
    ctrl_step(32'h0000_00F7, 4'b0001, 32'h0000_00E6, "mode bit set clamps 7 to 6");
    ctrl_step(32'hFFFF_FF00, 4'b1110, 32'h0000_01E6, "upper bytes set early stop only");
    ctrl_step(32'h0000_0080, 4'b0001, 32'h0000_0181, "zero iterations written as 1");
    ctrl_step(32'h0000_0055, 4'b0001, 32'h0000_0144, "five iterations without the mode bit");
    ctrl_step(32'h0000_00D5, 4'b0011, 32'h0000_00D5, "five iterations with the mode bit");
    ctrl_step(32'h0000_0173, 4'b0011, 32'h0000_0143, "four-iteration mode, window 7 clamped");

    // Commit the six-iteration mode while a four-iteration frame is held
    env.baseline();
    env.apb.write(12'h008, 32'h0000_01E6, 4'b0001);
    env.src.send(top.channel_frame(0, 600, "last four-iteration frame"));
    env.apb.write(12'h018, 32'd1);
    first = env.sof_count;
    env.src.send(top.channel_frame(0, 600, "dropped for its mode"));
    env.drain();
    if (env.sof_fate[first] != FATE_MODE_DROP || env.frames_mode_dropped != 1)
      $fatal(1, "ctrl bytes: the start of frame during the drain was not dropped for its mode");
    top.expect_reg(12'h020, 32'h0000_01E6, "commit taken by the dropped start of frame");
    env.src.send(top.channel_frame(0, 600, "first six-iteration frame"));
    env.drain();
    env.check_accounting(delta);
    if (env.sof_fate[first+1] != FATE_KEPT || env.results.size() != 2 || env.frames_missing != 0 ||
        env.results[1].latency != `MGW_LATENCY_6)
      $fatal(1, "ctrl bytes: %0d frames out after the drain, latency %0d", env.results.size(),
             env.results.size() > 1 ? env.results[1].latency : -1);
    if (delta[CNT_DROP_SOF] != 1)
      $fatal(1, "ctrl bytes: DROP_SOF rose by %0d over the mode change", delta[CNT_DROP_SOF]);
    $display("ctrl bytes: mode change dropped one start of frame, then decoded in the new mode");
  endtask
endclass
