// Encoder top-level tests

class mgw_enc_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;
  mgw_enc_env       enc;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
    enc      = new(vif, env.apb);
  endfunction

  task run(string name);
    enc.verbose = env.verbose;
    fork
      enc.monitor();
      enc.sink.run();
    join_none
    enc.baseline();
    case (name)
      "enc_random", "enc_random_hard": test_random(40);
      "enc_throughput": test_throughput();
      "enc_codeword": test_codeword();
      "enc_framing": test_framing();
      "enc_reset": test_reset();
      "enc_reset_held": test_reset_held();
      "reset_pulse": test_reset_pulse();
      "enc_loopback", "enc_loopback_hard": test_loopback();
      default: $fatal(1, "tb: unknown encoder test %s", name);
    endcase
    enc.report();
  endtask

  // Draw frames
  function mgw_enc_frame clean_frame(string label, int density_percent = 50);
    mgw_enc_frame frame = new();
    frame.fill(density_percent);
    frame.label = label;
    return frame;
  endfunction

  function mgw_enc_frame stray_beats(int count, bit with_tlast);
    mgw_enc_frame frame = clean_frame("stray");
    frame.with_sof = 0;
    frame.cut(count, with_tlast ? count - 1 : -1);
    return frame;
  endfunction

  // Draw a frame with random timing, malformed about one time in five
  function mgw_enc_frame random_frame();
    int           density = $urandom_range(9, 0);
    mgw_enc_frame frame = clean_frame("random", density == 0 ? 2 : density == 1 ? 98 : 50);
    frame.gap_before = $urandom_range(3, 0) == 0 ? $urandom_range(40, 1) : 0;
    frame.scatter_idle($urandom_range(2, 0) == 0 ? 0 : $urandom_range(60, 1));
    if ($urandom_range(4, 0) == 0)
      case ($urandom_range(4, 0))
        0: frame.cut($urandom_range(ENC_BEATS_IN - 1, 1), -1);
        1: begin
          int last = $urandom_range(ENC_BEATS_IN - 2, 1);
          frame.cut($urandom_range(ENC_BEATS_IN, last + 1), last);
        end
        2: frame.tlast_beat = -1;
        3: frame.cut(1, 0);
        default: begin
          frame.with_sof = 0;
          frame.cut($urandom_range(20, 1), $urandom_range(1, 0) ? 0 : -1);
        end
      endcase
    return frame;
  endfunction

  task set_sink(int mode);
    enc.sink.mode          = mgw_sink_mode_e'(mode);
    enc.sink.ready_percent = $urandom_range(95, 30);
    enc.sink.burst_max     = $urandom_range(150, 4);
    $display("enc: sink mode %0d, ready %0d%%, bursts up to %0d", mode, enc.sink.ready_percent,
             enc.sink.burst_max);
  endtask

  // Require every started frame to come out, matched and counted
  task expect_all_out(string what, int started_before);
    enc.drain();
    enc.check_counters(what);
    if (enc.frames_out != enc.started - started_before)
      $fatal(1, "%s: %0d frames started, %0d out", what, enc.started - started_before,
             enc.frames_out);
  endtask

  // Encode random information under random backpressure on both ports
  task test_random(int frames);
    int started_before = enc.started;
    env.watchdog = 600 * frames + 20000;
    for (int i = 0; i < frames; i++) begin
      if (i % 8 == 0) set_sink(i == 0 ? int'(SINK_RANDOM) : $urandom_range(2, 0));
      enc.src.send(random_frame());
    end
    enc.sink.mode = SINK_READY;

    // Close a frame that the last draw left open
    // A frame cut short without tlast waits for the next start of frame, so the drain
    // would never end. Wait one edge so that the monitor has seen the last beat.
    @(posedge vif.clk);
    if (enc.in_frame) begin
      $display("enc random: closing frame %0d with a start of frame", enc.current.index);
      enc.src.send(clean_frame("close"));
    end
    expect_all_out("enc random", started_before);
    if (enc.exact_beats == 0) $fatal(1, "enc random: no beat was timed exactly");
  endtask

  // Send 64 frames back to back into a ready output
  task test_throughput();
    longint span;
    env.watchdog  = 20000;
    enc.sink.mode = SINK_READY;
    repeat (4) @(posedge vif.clk);
    enc.baseline();
    for (int i = 0; i < 64; i++) enc.src.send(clean_frame("back to back"));
    expect_all_out("enc throughput", 0);
    if (enc.frames_out != 64 || enc.framing_errors != 0 || enc.tlast_cycles.size() != 64)
      $fatal(1, "enc throughput: %0d frames out, %0d framing errors", enc.frames_out,
             enc.framing_errors);

    // Require s_axis_enc_tready low for exactly the eight cycles after every beat 119
    enc.check_closed("enc throughput");
    if (enc.ready_low_cycles.size() != 64 * 8)
      $fatal(1, "enc throughput: s_axis_enc_tready low %0d cycles", enc.ready_low_cycles.size());

    // Time the frames on both ports
    for (int i = 1; i < 64; i++)
      if (enc.seen[i].expected.t_in[0] - enc.seen[i-1].expected.t_in[0] != 128)
        $fatal(1, "enc throughput: frame %0d started %0d cycles after the previous one", i,
               enc.seen[i].expected.t_in[0] - enc.seen[i-1].expected.t_in[0]);
    span = enc.seen[63].t_last - enc.seen[0].t_first + 1;
    $display("enc throughput: 64 frames in %0d cycles on m_axis_enc (%0.1f cycles a frame), s_axis_enc_tready low %0d cycles",
             span, real'(span) / 64.0, enc.ready_low_cycles.size());
    if (span != 64 * 128) $fatal(1, "enc throughput: %0d cycles, expected %0d", span, 64 * 128);
  endtask

  // Check every row and column of every output frame by syndromes
  task test_codeword();
    mgw_enc_frame frames[$];
    mgw_enc_frame frame;
    env.watchdog = 60000;
    enc.check_syndromes = 1;
    frames.push_back(clean_frame("all zero", 0));
    frames.push_back(clean_frame("all one", 100));
    frame = clean_frame("diagonal", 0);
    for (int r = 0; r < 239; r++) frame.info[r*239+r] = 1;
    frames.push_back(frame);
    frame = clean_frame("last column and row", 0);
    for (int i = 0; i < 239; i++) begin
      frame.info[i*239+238] = 1;
      frame.info[238*239+i] = 1;
    end
    frames.push_back(frame);
    frames.push_back(clean_frame("sparse", 2));
    frames.push_back(clean_frame("dense", 98));
    for (int i = 0; i < 4; i++) frames.push_back(clean_frame("random"));
    frame = clean_frame("early tlast");
    frame.cut(30, 29);
    frames.push_back(frame);
    frame = clean_frame("cut by a start of frame");
    frame.cut(77, -1);
    frames.push_back(frame);
    frames.push_back(clean_frame("after the cut"));
    set_sink(int'(SINK_RANDOM));
    foreach (frames[i]) begin
      $display("enc codeword: %s", frames[i].label);
      enc.src.send(frames[i]);
    end
    expect_all_out("enc codeword", 0);
    if (enc.frames_out != frames.size())
      $fatal(1, "enc codeword: %0d frames out", enc.frames_out);
    $display("enc codeword: %0d frames, %0d rows and columns checked by syndromes", enc.frames_out,
             512 * enc.frames_out);
  endtask

  // Run one framing case and check its outputs, counters and interrupt
  task framing_section(string section, mgw_enc_frame frames[$], int errors, int outputs);
    bit [31:0] status;
    $display("enc framing: %s", section);
    env.apb.write(12'h030, 32'h10);
    enc.baseline();
    foreach (frames[i]) enc.src.send(frames[i]);
    enc.drain();
    enc.check_counters({"enc framing: ", section});
    if (enc.framing_errors != errors || enc.frames_out != outputs)
      $fatal(1, "enc framing: %s gave %0d errors and %0d frames, expected %0d and %0d", section,
             enc.framing_errors, enc.frames_out, errors, outputs);
    if (enc.sink.mode == SINK_READY) enc.check_closed({"enc framing: ", section});
    top.read_reg(12'h030, status);
    if (status[4] !== (errors != 0))
      $fatal(1, "enc framing: %s left IRQ_STATUS at 0x%08h", section, status);
    if (errors == 0) return;

    // Raise, mask and clear the interrupt
    env.apb.write(12'h034, 32'h10);
    repeat (2) @(posedge vif.clk);
    if (vif.irq !== 1'b1) $fatal(1, "enc framing: irq %b with bit 4 set and enabled", vif.irq);
    env.apb.write(12'h034, 32'h0);
    repeat (2) @(posedge vif.clk);
    if (vif.irq !== 1'b0) $fatal(1, "enc framing: irq %b with bit 4 masked", vif.irq);
    env.apb.write(12'h034, 32'h10);
    env.apb.write(12'h030, 32'h10);
    top.read_reg(12'h030, status);
    repeat (2) @(posedge vif.clk);
    if (status[4] || vif.irq !== 1'b0)
      $fatal(1, "enc framing: IRQ_STATUS 0x%08h, irq %b after clearing bit 4", status, vif.irq);
    env.apb.write(12'h034, 32'h0);
  endtask

  function mgw_enc_frame early_tlast(int beat, int sent = -1);
    mgw_enc_frame frame = clean_frame($sformatf("tlast on beat %0d", beat));
    frame.cut(sent < 0 ? beat + 1 : sent, beat);
    return frame;
  endfunction

  task test_framing();
    env.watchdog = 150000;
    $display("enc framing: output ready");
    enc.sink.mode = SINK_READY;
    framing_cases();
    $display("enc framing: output in bursts of stalls");
    set_sink(int'(SINK_BURSTS));
    framing_cases();
    enc.sink.mode = SINK_READY;
  endtask

  task framing_cases();
    int cut_beats[3] = '{1, 64, 119};
    int early_beats[4] = '{0, 1, 64, 118};

    // Cut information short with tlast
    foreach (early_beats[i])
      framing_section($sformatf("tlast on beat %0d", early_beats[i]),
                      '{early_tlast(early_beats[i])}, 1, 1);
    framing_section("tlast on beat 30, then the rest of the frame",
                    '{early_tlast(30, ENC_BEATS_IN), clean_frame("next")}, 1, 2);

    // Cut a frame with a start of frame
    foreach (cut_beats[i]) begin
      mgw_enc_frame frame = clean_frame("cut");
      frame.cut(cut_beats[i], -1);
      framing_section($sformatf("start of frame on beat %0d", cut_beats[i]),
                      '{frame, clean_frame("cutting")}, 1, 2);
    end
    begin
      mgw_enc_frame frame = clean_frame("cut");
      mgw_enc_frame single = clean_frame("start of frame with tlast");
      frame.cut(50, -1);
      single.cut(1, 0);
      framing_section("start of frame with tlast on beat 50", '{frame, single, clean_frame("next")},
                      2, 3);
    end

    // Leave out tlast on beat 119
    begin
      mgw_enc_frame frame = clean_frame("no tlast");
      frame.tlast_beat = -1;
      framing_section("no tlast on beat 119, then stray beats", '{frame, stray_beats(6, 1),
                                                                  clean_frame("next")}, 1, 2);
    end

    // Send beats outside a frame
    framing_section("stray beats before any frame", '{stray_beats(3, 1), stray_beats(2, 0)}, 0, 0);
    framing_section("stray beats after a complete frame", '{clean_frame("complete"),
                                                            stray_beats(4, 0), clean_frame("next")},
                    0, 2);
  endtask

  // Pulse rst_n for cycles cycles and present a start of frame as it ends
  task reset_encoder(int cycles, mgw_enc_frame after);
    int started_before;
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    enc.src.stop = 1;
    repeat (cycles) @(posedge vif.clk);
    enc.src.stop = 0;
    vif.rst_n <= 1'b1;
    started_before = enc.started;
    enc.src.send(after);
    if (enc.started != started_before + 1 || enc.last_sof != enc.last_release + 1)
      $fatal(1, "enc reset: start of frame taken in cycle %0d, reset released in cycle %0d",
             enc.last_sof, enc.last_release);
  endtask

  task test_reset();
    mgw_enc_frame frame;
    bit [31:0]    data;
    int           started_before;
    env.watchdog = 60000;

    // Reset in mid-frame while the decoder carries traffic
    $display("enc reset: rst_n at input beat 40 with decoder traffic");
    set_sink(int'(SINK_RANDOM));
    fork
      for (int i = 0; i < 4; i++) env.src.send(top.channel_frame(0, 700));
      begin
        enc.src.send(clean_frame("before"));
        frame = clean_frame("cut by reset");
        frame.scatter_idle(40);
        fork
          enc.src.send(frame);
        join_none
        while (!(enc.in_frame && enc.current.beats_in >= 40)) @(posedge vif.clk);

        // Write and read APB registers across the reset
        fork
          env.apb.write(12'h034, 32'h10);
          begin
            repeat (4) @(posedge vif.clk);
            env.apb.read(12'h034, data);
          end
        join_none
        reset_encoder(6, clean_frame("first after reset"));
        if (data !== 32'h10) $fatal(1, "enc reset: IRQ_ENABLE read 0x%08h across rst_n", data);
      end
    join
    enc.drain();
    env.drain();
    $display("enc reset: %0d encoder and %0d decoder frames discarded in flight", enc.frames_flushed,
             env.frames_flushed);
    if (enc.frames_flushed == 0) $fatal(1, "enc reset: no encoder frame was in flight");

    // Reset while the output frame is half sent
    $display("enc reset: rst_n at output beat 60");
    enc.sink.mode = SINK_READY;
    fork
      enc.src.send(clean_frame("output cut by reset"));
    join_none
    while (enc.out_beat < 60) @(posedge vif.clk);
    reset_encoder(3, clean_frame("first after reset"));
    enc.drain();
    if (enc.frames_cut < 2) $fatal(1, "enc reset: %0d output frames cut", enc.frames_cut);
    enc.check_counters("enc reset");

    // Carry on with both streams
    env.drain();
    env.baseline();
    enc.baseline();
    started_before = enc.started;
    fork
      for (int i = 0; i < 2; i++) env.src.send(top.channel_frame(0, 700));
      for (int i = 0; i < 3; i++) enc.src.send(random_frame());
    join
    env.expect_all_out(2);
    expect_all_out("enc reset", started_before);
    env.apb.write(12'h034, 32'h0);
  endtask

  // Pulse rst_n for one cycle in mid-traffic on both datapaths
  // Rounds 0 to 2 pulse during input, decoding and output, round 3 while both outputs hold a
  // beat under backpressure. Every frame out is compared with the models.
  task test_reset_pulse();
    int started_before;
    int seq_first;
    env.watchdog = 400000;
    set_sink(int'(SINK_RANDOM));
    env.sink.mode          = SINK_RANDOM;
    env.sink.ready_percent = $urandom_range(90, 40);

    for (int round = 0; round < 4; round++) begin
      int delay = round == 0 ? $urandom_range(150, 20) :
          round == 1 ? $urandom_range(420, 250) : $urandom_range(700, 480);
      int flushed_before = env.frames_flushed + enc.frames_flushed;
      fork
        for (int i = 0; i < 3; i++) env.src.send(top.channel_frame(0, 700));
        for (int i = 0; i < 3; i++) enc.src.send(clean_frame("reset pulse"));
        begin
          if (round < 3) begin
            repeat (delay) @(posedge vif.clk);
          end else begin
            while (!vif.info_tvalid) @(posedge vif.clk);
            env.sink.hold = 1;
            enc.sink.hold = 1;
            repeat (4) @(posedge vif.clk);
            if (!vif.info_tvalid || vif.info_tready)
              $fatal(1, "reset pulse: no information beat held before the pulse");
          end
          $display("reset pulse: round %0d, rst_n low for one cycle at cycle %0d%s", round,
                   env.cyc + 1, round == 3 ? ", information beat held" : "");
          top.pulse_rst_n(1);
          env.sink.hold = 0;
          enc.sink.hold = 0;
        end
      join
      enc.drain();
      env.drain();
      $display("reset pulse: round %0d, %0d frames discarded in flight", round,
               env.frames_flushed + enc.frames_flushed - flushed_before);
    end
    if (env.frames_flushed + enc.frames_flushed == 0)
      $fatal(1, "reset pulse: no frame was in flight at any pulse");

    // Carry on with both streams from fresh counts
    env.baseline();
    enc.baseline();
    started_before = enc.started;
    fork
      for (int i = 0; i < 4; i++) env.src.send(top.channel_frame(0, 700));
      for (int i = 0; i < 3; i++) enc.src.send(clean_frame("after pulses"));
    join
    env.expect_all_out(4);
    expect_all_out("reset pulse", started_before);
    if (enc.frames_out != 3) $fatal(1, "reset pulse: %0d encoder frames out, expected 3", enc.frames_out);
    seq_first = env.results[0].expected.seq;
    foreach (env.results[i])
      if (env.results[i].expected.seq != seq_first + i)
        $fatal(1, "reset pulse: sequence number %0d out of order after the pulses",
               env.results[i].expected.seq);
    $display("reset pulse: %0d decoder and %0d encoder frames out after the pulses",
             env.results.size(), enc.frames_out);
  endtask

  // Reset with a beat held or a frame in flight
  longint section_start;
  longint reset_cycle;
  int     cut_before;
  bit     watching = 0;

  task begin_section(string what);
    $display("%s", what);
    env.apb.write(12'h030, 32'h10);
    enc.baseline();
    cut_before    = enc.frames_cut;
    section_start = enc.cyc;
  endtask

  task wait_out_beat(int beat);
    do @(negedge vif.clk); while (enc.out_beat < beat);
  endtask

  // Drive rst_n low and note the last cycle the monitor saw before it
  task assert_reset();
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    enc.src.stop = 1;
    @(negedge vif.clk);
    reset_cycle = enc.cyc;
    $display("enc reset held: rst_n sampled low after cycle %0d at output beat %0d, %0d frames in flight",
             reset_cycle, enc.out_beat, enc.expect_q.size());
  endtask

  // Compare s_axis_enc_tready over a span with the closures that begin in it
  function void check_ready(string what, longint first, longint last);
    int low = 0;
    for (longint c = first; c <= last; c++) begin
      bit expect_low = 0;
      bit seen_low = 0;
      foreach (enc.closed_from[i])
        if (enc.closed_from[i] >= first && c >= enc.closed_from[i] && c <= enc.closed_to[i])
          expect_low = 1;
      foreach (enc.ready_low_cycles[i]) if (enc.ready_low_cycles[i] == c) seen_low = 1;
      if (seen_low != expect_low)
        $fatal(1, "%s: s_axis_enc_tready %s in cycle %0d, expected %s", what,
               seen_low ? "low" : "high", c, expect_low ? "low" : "high");
      low += seen_low;
    end
    $display("%s: s_axis_enc_tready low in %0d of cycles %0d to %0d as the framing rules give",
             what, low, first, last);
  endfunction

  // Fail on any row of the abandoned frames seen on m_axis_enc
  task watch_rows(string what, mgw_enc_frame frames[$]);
    bit [238:0] rows[$];
    foreach (frames[f])
      for (int r = 0; r < 2 * frames[f].beats && r < 239; r++) begin
        bit [238:0] row;
        for (int c = 0; c < 239; c++) row[c] = frames[f].info[r*239+c][0];
        rows.push_back(row);
      end
    while (watching) begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.enc_out_tvalid)
        for (int half = 0; half < 2; half++) begin
          bit [238:0] row = vif.enc_out_tdata[256*half+:239];
          foreach (rows[i])
            if (row == rows[i])
              $fatal(1, "%s: m_axis_enc carries abandoned row %0d in cycle %0d after release (tuser %b, monitor beat %0d)",
                     what, i, enc.cyc, vif.enc_out_tuser[0], enc.out_beat);
        end
    end
  endtask

  // Hold rst_n, release it under a new start of frame and check the section
  task restart(string what, mgw_enc_frame abandoned[$], int errors, int outputs, int flushed,
               int cut_frames = 1);
    mgw_enc_frame after = clean_frame("first after release");
    int           cycles = $urandom_range(6, 2);
    int           exact_before;
    int           index;
    bit [31:0]    status;

    // Check both encoder flags in the cycles after rst_n was sampled low
    for (int i = 0; i < cycles; i++) begin
      @(posedge vif.clk);
      if (i > 0 && (vif.enc_in_tready !== 1'b0 || vif.enc_out_tvalid !== 1'b0))
        $fatal(1, "%s: s_axis_enc_tready %b, m_axis_enc_tvalid %b in reset cycle %0d", what,
               vif.enc_in_tready, vif.enc_out_tvalid, i);
    end

    // Release with a start of frame waiting
    watching = 1;
    fork
      watch_rows(what, abandoned);
    join_none
    exact_before = enc.exact_beats;
    enc.src.stop = 0;
    vif.rst_n <= 1'b1;
    index = enc.started;
    enc.src.send(after);
    if (enc.started != index + 1 || enc.last_sof != enc.last_release + 1)
      $fatal(1, "%s: start of frame taken in cycle %0d, reset released in cycle %0d", what,
             enc.last_sof, enc.last_release);
    enc.drain();
    watching = 0;

    // Check the frames that came out
    if (enc.framing_errors != errors || enc.frames_out != outputs)
      $fatal(1, "%s: %0d framing errors and %0d frames out, expected %0d and %0d", what,
             enc.framing_errors, enc.frames_out, errors, outputs);
    if (enc.frames_cut - cut_before != cut_frames || enc.frames_flushed != flushed)
      $fatal(1, "%s: reset cut %0d output frames and abandoned %0d frames, expected %0d and %0d",
             what, enc.frames_cut - cut_before, enc.frames_flushed, cut_frames, flushed);
    if (enc.seen[$].expected.index != index || enc.seen[$].t_first <= enc.last_release)
      $fatal(1, "%s: last frame out is frame %0d from cycle %0d, expected frame %0d after cycle %0d",
             what, enc.seen[$].expected.index, enc.seen[$].t_first, index, enc.last_release);
    if (enc.exact_beats - exact_before != ENC_BEATS_IN)
      $fatal(1, "%s: %0d beats of the frame after release on exact latency, expected %0d", what,
             enc.exact_beats - exact_before, ENC_BEATS_IN);
    check_ready(what, enc.last_release + 1, enc.cyc);

    // Check the counters and interrupt, which presetn alone clears
    enc.check_counters(what);
    top.read_reg(12'h030, status);
    if (status[4] !== (errors != 0))
      $fatal(1, "%s: IRQ_STATUS 0x%08h after the reset with %0d framing errors", what, status,
             errors);
  endtask

  task test_reset_held();
    mgw_enc_frame cut;
    mgw_enc_frame held;
    int           target;
    string        what;
    env.watchdog  = 40000;
    enc.sink.mode = SINK_READY;

    // Reset while a cutting start of frame is held behind the zero rows
    what = "enc reset held: held start of frame";
    begin_section(what);
    cut  = clean_frame("cut at beat 50");
    held = clean_frame("held start of frame");
    cut.cut(50, -1);
    fork
      begin
        enc.src.send(cut);
        enc.src.send(held);
      end
    join_none
    target = $urandom_range(117, 52);
    wait_out_beat(target);
    assert_reset();
    if (enc.expect_q.size() != 2 || !enc.in_frame || enc.current.beats_in != 1 ||
        enc.out_beat < 50 || enc.out_beat > 119 || enc.frames_out != 0)
      $fatal(1, "%s: reset at output beat %0d with %0d frames queued and %0d beats held", what,
             enc.out_beat, enc.expect_q.size(), enc.in_frame ? enc.current.beats_in : 0);
    check_ready(what, section_start, reset_cycle);
    restart(what, '{cut, held}, 1, 1, 2);

    // Reset during the parity beats
    what = "enc reset held: parity beats";
    begin_section(what);
    cut = clean_frame("cut in parity");
    fork
      enc.src.send(cut);
    join_none
    target = $urandom_range(126, 119);
    wait_out_beat(target);
    assert_reset();
    if (enc.out_beat < ENC_BEATS_IN || enc.expect_q.size() != 1 || enc.frames_out != 0)
      $fatal(1, "%s: reset at output beat %0d with %0d frames queued", what, enc.out_beat,
             enc.expect_q.size());
    check_ready(what, section_start, reset_cycle);

    // Count the frame as sent when beat 127 is taken on the edge that samples the reset
    if (enc.out_beat == ENC_BEATS_OUT - 1 && vif.enc_out_tready) begin
      mgw_enc_frame none[$];
      restart(what, none, 0, 2, 0, 0);
    end else begin
      restart(what, '{cut}, 0, 1, 1);
    end

    // Reset while m_axis_enc is stalled with an input beat held
    what = "enc reset held: stalled output";
    begin_section(what);
    cut = clean_frame("stalled");
    fork
      enc.src.send(cut);
    join_none
    target = $urandom_range(100, 4);
    wait_out_beat(target);
    enc.sink.hold = 1;
    for (int i = 0; i < 8 && !enc.hold_pending; i++) @(negedge vif.clk);
    if (!enc.hold_pending)
      $fatal(1, "%s: no input beat taken in the first cycle of the stall", what);
    repeat ($urandom_range(6, 0)) @(negedge vif.clk);
    assert_reset();
    if (!enc.hold_pending || !enc.beat_valid || enc.expect_q.size() != 1)
      $fatal(1, "%s: reset with hold %b, output beat valid %b, %0d frames queued", what,
             enc.hold_pending, enc.beat_valid, enc.expect_q.size());
    enc.sink.hold = 0;
    restart(what, '{cut}, 0, 1, 1);

    // Reset before a one-beat frame from a cutting start of frame with tlast has gone out
    for (int phase = 0; phase < 2; phase++) begin
      what = phase == 0 ? "enc reset held: start of frame with tlast, held" :
                          "enc reset held: start of frame with tlast, going out";
      begin_section(what);
      cut  = clean_frame("cut at beat 50");
      held = clean_frame("start of frame with tlast");
      cut.cut(50, -1);
      held.cut(1, 0);
      fork
        begin
          enc.src.send(cut);
          enc.src.send(held);
        end
      join_none
      if (phase == 0) wait_out_beat($urandom_range(117, 52));
      else begin
        target = $urandom_range(126, 1);
        do @(negedge vif.clk); while (enc.frames_out == 0 || enc.out_beat < target);
      end
      assert_reset();
      if (enc.framing_errors != 2 || enc.expect_q.size() != 2 - phase || enc.frames_out != phase ||
          enc.out_beat == 0)
        $fatal(1, "%s: reset at output beat %0d with %0d framing errors, %0d frames queued, %0d out",
               what, enc.out_beat, enc.framing_errors, enc.expect_q.size(), enc.frames_out);
      check_ready(what, section_start, reset_cycle);
      restart(what, '{cut, held}, 2, 1 + phase, 2 - phase);
    end
  endtask

  // Build a decoder frame from a coded frame seen on m_axis_enc
  function mgw_frame decoder_frame(mgw_enc_seen coded, int snr_cdb, output bit clean);
    mgw_frame frame = new();
    int       model_cfg[24];
    byte      model_in[FRAME_BITS];
    byte      model_info[INFO_BITS];
    int       model_res[24];
    frame.code = coded.expected.code;
    frame.known_code = 1;
    if (snr_cdb == 0)
      foreach (frame.llr[i]) frame.llr[i] = coded.code[i] ? -12 : 12;
    else mgw_enc_model_awgn(coded.code, snr_cdb, $urandom, frame.llr);

    // Ask the model whether the frame decodes to the encoder input
    foreach (model_in[i]) model_in[i] = hard ? byte'(frame.llr[i] < 0) : frame.llr[i];
    env.active.to_model(hard, model_cfg);
    mgw_model_decode(model_cfg, model_in, model_info, model_res);
    clean = 1;
    foreach (model_info[i]) if (model_info[i] != coded.expected.info[i]) clean = 0;
    frame.expect_clean = clean;
    frame.label = snr_cdb == 0 ? "loopback" : "loopback noisy";
    return frame;
  endfunction

  // Encode, pass through the channel, decode and compare with the encoder input
  task loop_section(int frames, int snr_cdb);
    int first = enc.seen.size();
    int unclean = 0;
    env.baseline();
    fork
      for (int i = 0; i < frames; i++) begin
        mgw_enc_frame frame = clean_frame("loopback");
        frame.gap_before = $urandom_range(30, 0);
        frame.scatter_idle($urandom_range(20, 0));
        enc.src.send(frame);
      end
      for (int i = 0; i < frames; i++) begin
        bit clean;
        while (enc.seen.size() <= first + i) @(posedge vif.clk);
        env.src.send(decoder_frame(enc.seen[first+i], snr_cdb, clean));
        unclean += !clean;
      end
    join
    env.expect_all_out(frames);
    foreach (env.results[i])
      if (env.results[i].stimulus.expect_clean != 0)
        for (int b = 0; b < INFO_BITS; b++)
          if (env.results[i].info[b] != enc.seen[first+i].expected.info[b])
            $fatal(1, "enc loopback: frame %0d bit %0d differs from the encoder input", i, b);
    $display("enc loopback: %0d frames at %s, %0d decoded to the encoder input, %0d compared with the model only",
             frames, snr_cdb == 0 ? "no noise" : $sformatf("%0d.%02d dB", snr_cdb / 100, snr_cdb % 100),
             frames - unclean, unclean);
  endtask

  task test_loopback();
    env.watchdog = 60000;
    set_sink(int'(SINK_RANDOM));
    loop_section(4, 0);
    loop_section(4, hard ? 540 : 460);
    expect_all_out("enc loopback", 0);
  endtask
endclass
