// Frame store and egress top-level tests

class mgw_store_tests;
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
      "store_row_check_pairs": test_row_check_pairs();
      "store_queue_status": test_queue_status();
      "store_late_decode": test_late_decode();
      default: taken = 0;
    endcase
  endtask

  // Leave the rows of a last-half miscorrection with two errors
  // The two columns lie 85 or 170 positions apart, so their locators differ by a cube root of
  // unity. Each damaged row then has s3 = 0 and even parity, and only s1 marks it.
  task test_row_check_pairs();
    env.watchdog = 40000;
    if (hard) $fatal(1, "row check pairs: soft build only");
    for (int spacing = 85; spacing <= 170; spacing += 85) begin
      int         positions[5];
      int         rows[6];
      int         first;
      int         second;
      int         s1;
      int         s3;
      bit         parity;
      bit [255:0] pair = 0;
      mgw_frame   frame = new();
      mgw_cfg     cfg = new();
      mgw_result  result;

      // Draw the codeword and the column pair
      top.weight_six_in_info(positions);
      first  = $urandom_range(238 - spacing, 0);
      second = first + spacing;
      pair[first]  = 1'b1;
      pair[second] = 1'b1;
      mgw_gf::syndromes(pair, s1, s3, parity);
      if (s1 == 0 || s3 != 0 || parity)
        $fatal(1, "row check pairs: columns %0d and %0d give s1 %0d, s3 %0d, parity %0d", first,
               second, s1, s3, parity);
      foreach (positions[i]) rows[i] = positions[i];
      rows[5] = 255;
      $display("row check pairs: columns %0d and %0d, rows %0d %0d %0d %0d %0d 255", first,
               second, rows[0], rows[1], rows[2], rows[3], rows[4]);

      // Let rows veto the strong errors that both columns then miscorrect
      frame.label = "row check pairs";
      foreach (frame.code[i]) frame.code[i] = 0;
      foreach (frame.llr[i]) frame.llr[i] = 7;
      foreach (pair[column]) begin
        if (!pair[column]) continue;
        for (int i = 0; i < 4; i++) frame.set_llr(positions[i], column, -7);
        frame.set_llr(positions[4], column, 1);
        frame.set_llr(255, column, 1);
      end
      cfg.scale  = 'h10;
      cfg.iters  = 1;
      cfg.window = 1;
      cfg.early  = 0;
      cfg.w      = '{4, 4, 4, 4, 4, 4};
      cfg.t      = '{6, 6, 6, 6, 6, 6};
      top.set_cfg(cfg);
      env.baseline();
      env.src.send(frame);
      env.expect_all_out(1);

      // Check that the model left both errors in every information row
      result = env.results[0];
      if (result.expected.res[RES_FAILS] != 0 || !result.expected.res[RES_UNCORR])
        $fatal(1, "row check pairs: model gives %0d fails, uncorrectable %0d",
               result.expected.res[RES_FAILS], result.expected.res[RES_UNCORR]);
      for (int i = 0; i < 5; i++)
        if (!result.expected.info[rows[i]*239+first] || !result.expected.info[rows[i]*239+second])
          $fatal(1, "row check pairs: model corrected row %0d", rows[i]);
      $display("row check pairs: spacing %0d, status 0x%08h, uncorrectable with no failed column",
               spacing, result.status);
    end
  endtask

  // Queue frames of different lengths behind a stalled output
  // Consecutive frames take 2, 4, 6 and 8 halves, so a record taken from anything but the
  // queue head shows in the status word.
  task test_queue_status();
    int              frames = 16;
    bit              running = 1;
    longint unsigned delta[`MGW_COUNTERS];
    env.watchdog = 60000;
    fork
      begin
        repeat (700) @(posedge vif.clk);
        for (int stall = 0; stall < 4 && running; stall++) begin
          int cycles = $urandom_range(300, 200);
          $display("queue status: output held for %0d cycles at cycle %0d", cycles, env.cyc);
          env.sink.hold = 1;
          repeat (cycles) @(posedge vif.clk);
          env.sink.hold = 0;
          repeat ($urandom_range(600, 400)) @(posedge vif.clk);
        end
      end
      begin
        for (int i = 0; i < frames; i++) begin
          mgw_cfg   cfg = top.random_cfg();
          mgw_frame frame = top.channel_frame(0, $urandom_range(700, 560));
          cfg.iters = (i + 1) % 4 + 1;
          cfg.early = 0;
          fork
            env.src.send(frame);
            top.set_cfg(cfg);
          join
          $display("queue status: frame %0d sent, next frame takes %s", i, cfg.text());
        end
        env.drain();
        running = 0;
      end
    join

    // Check the drops against the counters and that frames waited behind the stalls
    // Stalls this long fill every set, so some frames are dropped at start of frame or decode.
    env.check_accounting(delta);
    $display("queue status: %0d frames out, %0d at the fixed latency, %0d behind a stall",
             env.results.size(), env.latency_exact_count, env.latency_delayed_count);
    if (env.results.size() < frames / 2)
      $fatal(1, "queue status: only %0d of %0d frames out", env.results.size(), frames);
    if (env.latency_delayed_count < 2)
      $fatal(1, "queue status: only %0d frames waited behind a stall", env.latency_delayed_count);
  endtask

  // Finish decodes at the launch deadline while the output is slow
  // Each frame uses the whole idle allowance and four iterations, and the start-of-frame phase
  // walks through the slot, so some decodes start on their second slot edge and reach egress in
  // the cycle they fall due, with earlier frames still queued or leaving.
  task test_late_decode();
    int              frames = 32;
    mgw_cfg          cfg = new();
    longint unsigned delta[`MGW_COUNTERS];
    env.watchdog = 80000;
    cfg.iters = 4;
    cfg.early = 0;
    top.set_cfg(cfg);
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_percent = 60;
    for (int i = 0; i < frames; i++) begin
      mgw_frame frame = top.channel_frame(0, $urandom_range(700, 600));
      frame.gap_before = i % `MGW_SLOT;
      frame.scatter_idle(`MGW_IDLE_MAX);
      env.src.send(frame);
      if (i % 8 == 7) $display("late decode: %0d frames sent, %0d out", i + 1, env.results.size());
    end
    env.drain();
    env.sink.mode = SINK_READY;
    env.check_accounting(delta);
    $display("late decode: %0d frames out, %0d dropped at start of frame, %0d at decode start",
             env.results.size(), delta[CNT_DROP_SOF], delta[CNT_DROP_DECODE]);
    if (env.results.size() < frames / 2)
      $fatal(1, "late decode: only %0d of %0d frames out", env.results.size(), frames);
  endtask
endclass
