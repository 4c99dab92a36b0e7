// Early-stop tests

class mgw_stop_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;
  mgw_iter6_tests   builder;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
    builder  = new(top);
  endfunction

  // Run a test of this class, leaving taken low for any other name
  task run(string name, output bit taken);
    taken = 1;
    case (name)
      "stop_every_half": test_every_half(0);
      "mode6_stop_every_half": test_every_half(1);
      default: taken = 0;
    endcase
  endtask

  // Tell whether the model runs a frame for the given halves, with the given early flag
  function bit model_gives(mgw_cfg cfg, mgw_frame frame, int halves, bit early);
    int              res[24];
    longint unsigned digest;
    builder.model_run(cfg, frame, res, digest);
    return res[RES_HALVES] == halves && res[RES_EARLY] == early;
  endfunction

  // Build a frame whose decisions settle in half last, in the mode asked for
  // The frame is quiet for the first time in half last, so it stops early there, or runs every
  // half when last is the mode's final half. A final-half frame of the four-iteration mode must
  // stop after eight halves when six iterations are allowed, which shows that half 7 is needed.
  function void settle_case(bit mode6, int last, output mgw_frame frame, output mgw_cfg cfg);
    int halves_max = mode6 ? 2 * `MGW_ITERS_MAX_6 : 2 * `MGW_ITERS_MAX;
    for (int attempt = 0; attempt < 40; attempt++) begin
      bit early = last + 1 < halves_max;
      builder.stop_case(last + 1, frame, cfg);
      cfg.early = 1;
      if (!mode6) begin
        mgw_cfg wider = cfg.copy();
        wider.mode  = 1;
        wider.iters = `MGW_ITERS_MAX_6;
        wider.normalise();
        cfg.mode = 0;
        cfg.normalise();
        if (!early && !model_gives(wider, frame, last + 1, 1)) continue;
      end
      if (!early) cfg.iters = halves_max / 2;
      cfg.normalise();
      if (model_gives(cfg, frame, last + 1, early)) begin
        frame.label = $sformatf("settles in half %0d", last);
        return;
      end
    end
    $fatal(1, "%s: no frame built in 40 attempts settles in half %0d", top.name, last);
  endfunction

  // Stop after every half of the mode, and run every half of a frame that needs the last one
  // Each half is reached twice in random order, and half 1 once more by a codeword.
  task test_every_half(bit mode6);
    int       last_half = mode6 ? 2 * `MGW_ITERS_MAX_6 - 1 : 2 * `MGW_ITERS_MAX - 1;
    int       spacing = mode6 ? 192 : 128;
    int       targets[$];
    mgw_frame frames[$];
    mgw_cfg   cfgs[$];
    mgw_frame previous;
    int       reached[int];

    // Build the frames in the model, the last of them a codeword
    for (int round = 0; round < 2; round++)
      for (int last = 1; last <= last_half; last++) targets.push_back(last);
    targets.shuffle();
    targets.push_back(1);
    foreach (targets[i]) begin
      mgw_frame frame;
      mgw_cfg   cfg;
      settle_case(mode6, targets[i], frame, cfg);
      if (i == targets.size() - 1) begin
        frame = top.codeword_frame(1, 31, "codeword");
        if (!model_gives(cfg, frame, 2, 1))
          $fatal(1, "%s: a codeword does not stop after half 1 (%s)", top.name, cfg.text());
      end
      frames.push_back(frame);
      cfgs.push_back(cfg);
      $display("%s: frame %0d (%s) settles in half %0d with %s", top.name, i,
               i == targets.size() - 1 ? "codeword" : "built", targets[i], cfg.text());
    end

    // Send them, each with its own configuration
    env.baseline();
    env.watchdog = env.cyc + (spacing + 64) * frames.size() + 8000;
    previous = null;
    foreach (frames[i]) begin
      top.set_cfg(cfgs[i]);
      builder.space_after(frames[i], previous, spacing + $urandom_range(40, 0));
      env.src.send(frames[i]);
      previous = frames[i];
    end
    env.expect_all_out(frames.size());
    if (mode6) builder.check_mode6_results(0);

    // Check the halves and early flag of every status word
    foreach (env.results[i]) begin
      bit [31:0] status = env.results[i].status;
      int        halves = targets[i] + 1;
      bit        early = targets[i] < last_half;
      if (status[`MGW_STS_HALVES] != halves || status[`MGW_STS_EARLY] != early)
        $fatal(1, "%s: frame %0d built to settle in half %0d gave status 0x%08h", top.name, i,
               targets[i], status);
      if (env.results[i].expected.cfg.mode != mode6)
        $fatal(1, "%s: frame %0d ran in the wrong mode", top.name, i);
      reached[targets[i]] = reached.exists(targets[i]) ? reached[targets[i]] + 1 : 1;
    end
    for (int last = 1; last <= last_half; last++)
      if (!reached.exists(last)) $fatal(1, "%s: no frame settled in half %0d", top.name, last);
    $display("%s: %0d frames ended after each half from 1 to %0d, as the model predicts",
             top.name, env.results.size(), last_half);
  endtask
endclass
