// Six-iteration mode top-level tests

typedef class mgw_tests;

class mgw_mode_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;
  mgw_sched_model   sched;
  string            name;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
  endfunction

  // Build the class for one test and run it, leaving taken low for any other name
  static task dispatch(mgw_tests top, string test_name, output bit taken);
    mgw_mode_tests tests = new(top);
    tests.run(test_name, taken);
  endtask

  task run(string test_name, output bit taken);
    taken = 1;
    name  = test_name;
    case (name)
      "mode6_throughput", "mode_change", "mode_change_stall", "mode6_presetn", "mode6_rst_n",
          "mode6_close_starts", "decode_last_reads", "set_free_edges":
      start_model();
      default: begin
        taken = 0;
        return;
      end
    endcase
    case (name)
      "mode6_throughput": test_throughput();
      "mode_change": test_mode_change();
      "mode_change_stall": test_change_stall();
      "mode6_presetn": test_presetn();
      "mode6_rst_n": test_rst_n();
      "decode_last_reads": test_last_reads();
      "set_free_edges": test_set_free_edges();
      default: test_close_starts();
    endcase
  endtask

  // Share the scoreboard's predictor, which has followed every cycle since time zero
  task start_model();
    sched = env.sched;
    sched.verbose = env.verbose;
  endtask

  function void fail(string text);
    $fatal(1, "%s: %s", name, text);
  endfunction

  // Draw configurations of either mode
  function mgw_cfg mode_cfg(bit mode, int early = -1);
    mgw_cfg cfg = top.random_cfg();
    cfg.mode  = mode;
    cfg.iters = mode ? `MGW_ITERS_MAX_6 : `MGW_ITERS_MAX;
    cfg.window = $urandom_range(cfg.iters, 0);
    cfg.early = early < 0 ? $urandom_range(1, 0) : early;
    for (int k = 4; k < 6; k++) begin
      cfg.w[k] = $urandom_range(12, 1);
      cfg.t[k] = $urandom_range(14, 3);
    end
    cfg.normalise();
    return cfg;
  endfunction

  function mgw_frame next_frame(string label);
    return top.channel_frame($urandom_range(1, 0), hard ? $urandom_range(900, 760) :
                             $urandom_range(700, 600), label);
  endfunction

  // Send a frame so that its start of frame lands spacing cycles after the previous one
  task send_spaced(mgw_frame frame, mgw_frame previous, int spacing);
    int used = previous == null ? 0 : 128 + previous.idle_inside();
    frame.gap_before = previous == null ? 0 : spacing - used;
    if (frame.gap_before < 0) fail($sformatf("spacing %0d below the previous frame's %0d cycles",
                                             spacing, used));
    env.src.send(frame);
  endtask

  // Wait for the start of frame that follows frame index
  task wait_sof(int index);
    while (sched.frames.size() <= index) @(posedge vif.clk);
  endtask

  // Wait until just after the clock edge the scoreboard numbers cycle
  task wait_cycle(longint cycle);
    do begin
      @(posedge vif.clk);
      #1;
    end while (env.cyc < cycle);
  endtask

  task commit();
    env.apb.write(12'h018, 32'd1);
  endtask

  // Snapshot and read the counters of the frame flow
  task read_counts(output longint unsigned counts[5]);
    bit [31:0] low;
    bit [31:0] high;
    env.apb.write(12'h038, 32'd1);
    for (int i = 0; i < 5; i++) begin
      env.apb.read(12'h040 + 12'(8 * i), low);
      env.apb.read(12'h044 + 12'(8 * i), high);
      counts[i] = {high[15:0], low};
    end
  endtask

  // Compare the counter changes since cycle first with the predicted events
  task check_counts(longint unsigned start_counts[5], longint first);
    longint unsigned after[5];
    longint unsigned expected[5];
    string           names[5] = '{"FRAMES_IN", "DROP_SOF", "DROP_DECODE", "FRAMING_ERR", "FRAMES_OUT"};
    read_counts(after);
    expected[CNT_FRAMES_IN]   = sched.count_filled(first);
    expected[CNT_DROP_SOF]    = sched.count(SCHED_DROP_SET, first) + sched.count(SCHED_DROP_MODE, first);
    expected[CNT_DROP_DECODE] = sched.count(SCHED_DROP_DECODE, first);
    expected[CNT_FRAMING_ERR] = sched.count(SCHED_ABORT, first);
    expected[CNT_FRAMES_OUT]  = sched.count(SCHED_OUT, first);
    $display("%s: counters in %0d, drop_sof %0d, drop_decode %0d, framing %0d, out %0d", name,
             after[0] - start_counts[0], after[1] - start_counts[1], after[2] - start_counts[2], after[3] - start_counts[3],
             after[4] - start_counts[4]);
    for (int i = 0; i < 5; i++)
      if (after[i] - start_counts[i] != expected[i])
        fail($sformatf("%s rose by %0d, predicted %0d", names[i], after[i] - start_counts[i],
                       expected[i]));
  endtask

  // Match the output sequence numbers since result first with the predicted survivors
  function void check_outputs(int mark, int first);
    int    kept[$];
    string dropped = "";
    for (int i = mark; i < sched.frames.size(); i++)
      if (sched.frames[i].fate == SCHED_OUT) kept.push_back(sched.frames[i].seq);
      else dropped = {dropped, $sformatf(" %0d", sched.frames[i].seq)};
    if (sched.check(mark) != 0)
      fail($sformatf("%0d schedule errors, first: %s", sched.errors.size(), sched.errors[0]));
    if (env.results.size() - first != kept.size())
      fail($sformatf("%0d frames out, %0d predicted", env.results.size() - first, kept.size()));
    foreach (kept[i])
      if (env.results[first+i].status[15:0] != kept[i])
        fail($sformatf("output frame %0d has seq %0d, predicted %0d", i,
                       env.results[first+i].status[15:0], kept[i]));
    $display("%s: %0d frames out, missing seqs%s", name, kept.size(), dropped == "" ? " none" : dropped);
    $display("%s: fates%s", name, sched.fates(mark));
  endfunction

  function mgw_result result_of(int seq);
    foreach (env.results[i]) if (env.results[i].status[15:0] == seq) return env.results[i];
    return null;
  endfunction

  // Find the first frame from index mark on in a mode that left whole
  function mgw_sched_frame first_out(int mark, bit mode);
    for (int i = mark; i < sched.frames.size(); i++)
      if (sched.frames[i].fate == SCHED_OUT && sched.frames[i].mode == mode) return sched.frames[i];
    return null;
  endfunction

  function void expect_exact(mgw_sched_frame frame, string what);
    if (frame == null) fail($sformatf("no %s left", what));
    if (frame.latency != mgw_sched_model::latency_of_mode(frame.mode))
      fail($sformatf("%s, %s, took %0d cycles", what, frame.text(), frame.latency));
    if (result_of(frame.seq) == null) fail($sformatf("%s, seq %0d, not in the scoreboard", what, frame.seq));
    $display("%s: %s, seq %0d, left after %0d cycles", name, what, frame.seq, frame.latency);
  endfunction

  function int count_since(int mark, mgw_sched_fate_e fate, int mode = -1);
    int total = 0;
    for (int i = mark; i < sched.frames.size(); i++)
      if (sched.frames[i].fate == fate && (mode < 0 || sched.frames[i].mode == mode)) total++;
    return total;
  endfunction

  // Run six-iteration frames at 192-cycle spacing, back to back and at two thirds of a beat a cycle
  task test_throughput();
    int              frames = 64;
    longint unsigned start_counts[5];
    longint          first;
    int              mark;
    mgw_frame        previous;
    mgw_cfg          cfg = mode_cfg(1, 0);

    env.watchdog = env.cyc + 2 * frames * 192 + 20000;
    top.set_cfg(cfg);
    $display("%s: %s", name, cfg.text());
    env.baseline();
    read_counts(start_counts);
    first = sched.cyc;
    mark  = sched.mark();

    for (int pass = 0; pass < 2; pass++) begin
      $display("%s: %0d frames with beats %s", name, frames, pass ? "spread" : "back to back");
      for (int i = 0; i < frames; i++) begin
        mgw_frame frame = next_frame(pass ? "spread" : "back to back");
        if (pass) for (int k = 1; k < 127; k += 2) frame.idle_after[k] = 1;
        send_spaced(frame, previous, 192);
        previous = frame;
      end
    end
    env.expect_all_out(2 * frames);

    // Check that nothing fell or was dropped, at the fixed latency
    check_outputs(mark, 0);
    check_counts(start_counts, first);
    if (env.ingress_ready_low) fail("s_axis_llr_tready fell");
    if (count_since(mark, SCHED_OUT) != 2 * frames) fail("frames predicted to be dropped");
    if (env.latency_min != `MGW_LATENCY_6 || env.latency_max != `MGW_LATENCY_6)
      fail($sformatf("latency %0d to %0d cycles", env.latency_min, env.latency_max));
    foreach (env.results[i])
      if (env.results[i].status[`MGW_STS_HALVES] > 12 ||
          !env.results[i].status[`MGW_STS_EARLY] && env.results[i].status[`MGW_STS_HALVES] != 12)
        fail($sformatf("seq %0d ran %0d halves", env.results[i].status[15:0],
                       env.results[i].status[`MGW_STS_HALVES]));
  endtask

  // Change the mode by commit each way under line-rate traffic
  task test_mode_change();
    longint unsigned start_counts[5];
    longint          first;
    int              mark;
    int              mark_back;
    mgw_frame        previous;
    mgw_cfg          four = mode_cfg(0);
    mgw_cfg          six = mode_cfg(1);
    bit [31:0]       status;
    mgw_sched_frame  last_six;
    mgw_sched_frame  boundary;

    env.watchdog = env.cyc + 40000;
    top.set_cfg(four);
    env.apb.write(12'h030, 32'h1F);
    env.baseline();
    read_counts(start_counts);
    first = sched.cyc;
    mark  = sched.mark();

    // Commit the six-iteration mode during the eighth four-iteration frame
    $display("%s: four-iteration frames at 128 cycles, %s", name, four.text());
    for (int i = 0; i < 8; i++) begin
      mgw_frame frame = next_frame("four");
      int index = sched.mark();
      if (i < 7) send_spaced(frame, previous, 128);
      else fork
        send_spaced(frame, previous, 128);
        begin
          wait_sof(index);
          repeat (10) @(posedge vif.clk);
          top.set_cfg(six);
          $display("%s: commit at cycle %0d, %s", name, env.cyc, six.text());
        end
      join
      previous = frame;
    end
    for (int i = 0; i < 12; i++) begin
      mgw_frame frame = next_frame("six");
      send_spaced(frame, previous, i == 0 ? 128 : 192);
      previous = frame;
    end

    // Commit back to four iterations during the last six-iteration frame
    mark_back = sched.mark();
    four = mode_cfg(0);
    for (int i = 0; i < 12; i++) begin
      mgw_frame frame = next_frame(i == 0 ? "last six" : "four");
      if (i == 0) fork
        send_spaced(frame, previous, 192);
        begin
          wait_sof(mark_back);
          repeat (10) @(posedge vif.clk);
          top.set_cfg(four);
          $display("%s: commit at cycle %0d, %s", name, env.cyc, four.text());
        end
      join
      else send_spaced(frame, previous, 128);
      previous = frame;
    end
    env.drain();

    // Check the drops, the order and the first frame of each new mode
    env.apb.read(12'h030, status);
    if (!status[0]) fail($sformatf("IRQ_STATUS 0x%08h lacks the drop bit after mode drops", status));
    check_outputs(mark, 0);
    check_counts(start_counts, first);
    if (count_since(mark, SCHED_DROP_MODE, 1) == 0) fail("no six-iteration frame dropped for its mode");
    if (count_since(mark_back, SCHED_DROP_MODE, 0) == 0)
      fail("no four-iteration frame dropped for its mode");
    if (count_since(mark, SCHED_DROP_SET) + count_since(mark, SCHED_DROP_DECODE) != 0)
      fail("line-rate traffic predicted other drops");
    expect_exact(first_out(mark, 1), "first six-iteration frame");
    expect_exact(first_out(mark_back + 1, 0), "first four-iteration frame after the change back");
    last_six = sched.frames[mark_back];
    expect_exact(last_six, "last six-iteration frame");
    boundary = null;
    foreach (sched.frames[i])
      if (i > mark_back && sched.frames[i].t_sof == last_six.t_leave) boundary = sched.frames[i];
    if (boundary == null || boundary.fate != SCHED_DROP_MODE)
      fail("no start of frame dropped in the cycle the last six-iteration frame left");
    for (int i = mark; i < sched.frames.size(); i++)
      if (sched.frames[i].fate == SCHED_OUT)
        expect_exact(sched.frames[i], "frame at line rate");
  endtask

  // Change the mode while egress holds every set, then let it drain
  task test_change_stall();
    longint unsigned start_counts[5];
    longint          first;
    int              mark;
    mgw_frame        previous;
    mgw_cfg          six = mode_cfg(1);
    longint          stall_start;
    bit              released = 0;

    env.watchdog = env.cyc + 40000;
    top.set_cfg(mode_cfg(0));
    env.baseline();
    read_counts(start_counts);
    first = sched.cyc;
    mark  = sched.mark();

    fork
      // Send four-iteration frames, commit on the sixth and go on in the new mode
      begin
        for (int i = 0; i < 6; i++) begin
          mgw_frame frame = next_frame("four");
          int       index = sched.mark();
          fork
            send_spaced(frame, previous, 128);
            if (i == 1) begin
              wait_sof(index);
              repeat (10) @(posedge vif.clk);
              top.set_cfg(six, 0);
            end
            if (i == 5) begin
              wait_sof(index);
              repeat (3) @(posedge vif.clk);
              commit();
              $display("%s: commit at cycle %0d with egress held, %s", name, env.cyc, six.text());
            end
          join
          previous = frame;
        end
        for (int i = 0; i < 16; i++) begin
          mgw_frame frame = next_frame("six");
          send_spaced(frame, previous, i == 0 ? 128 : 192);
          previous = frame;
        end
      end

      // Hold egress from beat 5 of the first frame until every four-iteration frame is settled
      begin
        do @(posedge vif.clk); while (env.out_beat != 5);
        env.sink.hold = 1;
        stall_start = env.cyc;
        $display("%s: egress held at cycle %0d", name, stall_start);
        forever begin
          bit settled = 1;
          bit six_seen = 0;
          @(posedge vif.clk);
          for (int i = mark; i < sched.frames.size(); i++) begin
            if (sched.frames[i].mode) six_seen = 1;
            else if (sched.frames[i].fate inside {SCHED_FILL, SCHED_WAIT}) settled = 0;
          end
          if (settled && six_seen && env.cyc - stall_start > 800) break;
        end
        env.sink.hold = 0;
        $display("%s: egress released at cycle %0d", name, env.cyc);
      end
    join
    env.drain();

    // Check the drops of each kind and the recovery in the new mode
    check_outputs(mark, 0);
    check_counts(start_counts, first);
    $display("%s: %0d dropped for no set, %0d at decode start, %0d for the mode", name,
             count_since(mark, SCHED_DROP_SET), count_since(mark, SCHED_DROP_DECODE),
             count_since(mark, SCHED_DROP_MODE));
    if (count_since(mark, SCHED_DROP_SET) == 0) fail("no start of frame found every set full");
    if (count_since(mark, SCHED_DROP_DECODE) == 0) fail("no frame dropped at decode start");
    if (count_since(mark, SCHED_DROP_MODE) == 0) fail("no frame dropped for its mode");
    if (count_since(mark, SCHED_OUT, 0) < 3) fail("frames held behind the stall were lost");
    expect_exact(first_out(mark, 1), "first six-iteration frame after the drain");
  endtask

  // Pulse presetn among six-iteration frames and follow with the reset configuration
  task test_presetn();
    mgw_frame        previous;
    mgw_cfg          six = mode_cfg(1, 0);
    longint unsigned zero[5] = '{default: 0};
    int              mark;
    int              length = $urandom_range(12, 2);
    bit [31:0]       data;
    mgw_sched_frame  last_six;
    mgw_sched_frame  first_four;
    mgw_result       result;

    env.watchdog = env.cyc + 30000;
    top.set_cfg(six);
    $display("%s: %s", name, six.text());
    mark = sched.mark();
    for (int i = 0; i < 6; i++) begin
      mgw_frame frame = next_frame("six");
      send_spaced(frame, previous, 192);
      previous = frame;
    end

    // Release presetn with an access and a start of frame in the first cycle after it
    repeat (3) @(posedge vif.clk);
    #1;
    vif.presetn <= 1'b0;
    repeat (length) @(posedge vif.clk);
    #1;
    vif.presetn <= 1'b1;
    $display("%s: presetn low for %0d cycles up to cycle %0d", name, length, env.cyc);
    fork
      env.apb.transfer(1'b0, 12'h008, 32'd0, 4'd0, data, env.apb.last_error);
      begin
        mgw_frame frame = next_frame("after presetn");
        @(posedge vif.clk);
        env.src.send(frame);
        previous = frame;
      end
    join
    if (data !== 32'h0000_0144) fail($sformatf("CTRL reads 0x%08h as presetn ends", data));
    for (int i = 0; i < 10; i++) begin
      mgw_frame frame = next_frame("four");
      send_spaced(frame, previous, 128);
      previous = frame;
    end
    env.drain();

    // Check that no four-iteration frame passes the last six-iteration one
    if (sched.count_filled(sched.presetn_low + 1, sched.presetn_high) +
        sched.count(SCHED_OUT, sched.presetn_low + 1, sched.presetn_high) +
        sched.count(SCHED_DROP_MODE, sched.presetn_low + 1, sched.presetn_high) != 0)
      fail("an event fell inside presetn, so the counters cannot be predicted");
    check_outputs(mark, 0);
    check_counts(zero, sched.presetn_high + 1);
    last_six = null;
    for (int i = mark; i < sched.frames.size(); i++)
      if (sched.frames[i].mode && sched.frames[i].fate == SCHED_OUT) last_six = sched.frames[i];
    first_four = first_out(mark, 0);
    expect_exact(last_six, "frame Z, the last six-iteration frame");
    expect_exact(first_four, "first four-iteration frame after presetn");
    result = result_of(last_six.seq);
    if (result.status[`MGW_STS_HALVES] != 12)
      fail($sformatf("frame Z ran %0d halves, not 12", result.status[`MGW_STS_HALVES]));
    if (first_four.t_sof <= last_six.t_leave)
      fail("four-iteration frame accepted before frame Z left");
    if (count_since(mark, SCHED_DROP_MODE, 0) == 0) fail("no start of frame dropped after presetn");
    if (sched.frames[mark+6].fate != SCHED_DROP_MODE || sched.frames[mark+6].t_sof != sched.presetn_high + 1)
      fail($sformatf("start of frame after presetn: %s, presetn sampled high at %0d",
                     sched.frames[mark+6].text(), sched.presetn_high));
  endtask

  // Pulse rst_n among frames of one mode and restart in the mode of the configuration
  task test_rst_n();
    bit modes[3][2] = '{'{1, 1}, '{1, 0}, '{0, 1}};
    env.watchdog = env.cyc + 60000;
    foreach (modes[trial]) begin
      longint unsigned start_counts[5];
      longint          first;
      longint          release_cycle;
      int              mark;
      int              flushed;
      int              kept;
      mgw_frame        previous;
      mgw_cfg          old_cfg = mode_cfg(modes[trial][0]);
      mgw_cfg          new_cfg = mode_cfg(modes[trial][1]);
      int              spacing = modes[trial][1] ? 192 : 128;
      bit [31:0]       data;
      mgw_sched_frame  restart;

      top.set_cfg(old_cfg);
      env.baseline();
      read_counts(start_counts);
      first = sched.cyc;
      mark  = sched.mark();
      $display("%s: trial %0d, %0d-iteration frames, then rst_n and %0d-iteration frames", name, trial,
               modes[trial][0] ? 6 : 4, modes[trial][1] ? 6 : 4);
      for (int i = 0; i < 4; i++) begin
        mgw_frame frame = next_frame("before rst_n");
        send_spaced(frame, previous, modes[trial][0] ? 192 : 128);
        previous = frame;
      end

      // Reset in mid-traffic and change the configuration while the datapath is held
      repeat ($urandom_range(60, 2 * `MGW_FILL_LAT)) @(posedge vif.clk);
      #1;
      $display("%s: rst_n low from cycle %0d, last fill at %0d", name, env.cyc + 1,
               sched.frames[sched.frames.size()-1].t_fill);
      vif.rst_n <= 1'b0;
      repeat ($urandom_range(10, 1)) @(posedge vif.clk);
      if (modes[trial][1] != modes[trial][0]) top.set_cfg(new_cfg);
      else new_cfg = old_cfg;
      #1;
      release_cycle = env.cyc + 1;
      vif.rst_n <= 1'b1;
      fork
        env.apb.transfer(1'b0, 12'h008, 32'd0, 4'd0, data, env.apb.last_error);
        begin
          mgw_frame frame = next_frame("first after rst_n");
          env.src.send(frame);
          previous = frame;
        end
      join
      if (data !== new_cfg.ctrl_word())
        fail($sformatf("CTRL reads 0x%08h after rst_n, expected 0x%08h", data, new_cfg.ctrl_word()));
      for (int i = 0; i < 3; i++) begin
        mgw_frame frame = next_frame("after rst_n");
        send_spaced(frame, previous, spacing);
        previous = frame;
      end
      env.drain();

      // Check that the first frame after rst_n runs in the mode of its configuration
      check_outputs(mark, 0);
      check_counts(start_counts, first);
      flushed = count_since(mark, SCHED_FLUSH);
      restart = null;
      for (int i = mark; i < sched.frames.size(); i++)
        if (sched.frames[i].t_sof > release_cycle) begin
          restart = sched.frames[i];
          break;
        end
      if (flushed == 0) fail("rst_n found no frame in flight");
      if (restart == null || restart.seq != 0 || restart.t_sof != release_cycle + 1 ||
          restart.mode != modes[trial][1])
        fail($sformatf("first frame after rst_n: %s, rst_n sampled high at %0d",
                       restart == null ? "none" : restart.text(), release_cycle));
      expect_exact(restart, "first frame after rst_n");
      kept = 0;
      for (int i = mark; i < sched.frames.size(); i++)
        kept += sched.frames[i].t_sof > release_cycle && sched.frames[i].fate == SCHED_OUT;
      if (kept != 4) fail($sformatf("%0d frames out after rst_n, expected 4", kept));
      $display("%s: trial %0d, %0d frames discarded by rst_n", name, trial, flushed);
    end
  endtask

  // Send six-iteration starts of frame closer than 192 cycles
  task test_close_starts();
    int              frames = 48;
    longint unsigned start_counts[5];
    longint          first;
    int              mark;
    mgw_frame        previous;
    mgw_cfg          cfg = mode_cfg(1);

    env.watchdog = env.cyc + frames * 200 + 20000;
    top.set_cfg(cfg);
    $display("%s: %s", name, cfg.text());
    env.baseline();
    read_counts(start_counts);
    first = sched.cyc;
    mark  = sched.mark();

    for (int i = 0; i < frames; i++) begin
      mgw_frame frame = next_frame("close");
      int       spacing;
      case ($urandom_range(5, 0))
        0, 1: spacing = 128;
        2: spacing = 192 + $urandom_range(64, 0);
        default: spacing = $urandom_range(191, 129);
      endcase
      if (i % 8 == 5) frame.scatter_idle($urandom_range(`MGW_IDLE_MAX_6, 1));
      if (previous != null && spacing < 128 + previous.idle_inside())
        spacing = 128 + previous.idle_inside();
      send_spaced(frame, previous, spacing);
      previous = frame;
    end
    env.drain();

    check_outputs(mark, 0);
    check_counts(start_counts, first);
    $display("%s: %0d dropped for no set, %0d at decode start", name,
             count_since(mark, SCHED_DROP_SET), count_since(mark, SCHED_DROP_DECODE));
    if (count_since(mark, SCHED_DROP_SET) == 0) fail("no start of frame found every set full");
    if (count_since(mark, SCHED_DROP_DECODE) == 0) fail("no frame dropped at decode start");
    if (count_since(mark, SCHED_DROP_MODE) != 0) fail("frames dropped for their mode");
    if (count_since(mark, SCHED_OUT) < frames / 3) fail("fewer than a third of the frames out");
  endtask

  // Start decodes around the cycle in which egress finishes reading the set they need
  // Frame A is held on the beat before the one that ends the read of its set, and frame B, four
  // starts later, fills the same set. Egress is released so that the read ends at a chosen offset
  // from B's first slot start. B comes late enough for both channels to be free at both of its
  // slot starts.
  task test_last_reads();
    int offsets[6] = '{-2, -1, 0, 1, 16, 17};
    int kept = 0;
    int dropped = 0;
    env.watchdog = env.cyc + 60000;
    for (int mode = 0; mode < 2; mode++) begin
      mgw_cfg cfg = mode_cfg(mode);
      top.set_cfg(cfg);
      $display("%s: %s", name, cfg.text());
      foreach (offsets[i]) read_trial(mode, offsets[i], kept, dropped);
    end
    $display("%s: %0d late decodes kept, %0d dropped", name, kept, dropped);
  endtask

  task read_trial(bit mode, int offset, ref int kept, ref int dropped);
    longint unsigned start_counts[5];
    longint          first;
    int              mark;
    mgw_frame        previous;
    mgw_sched_frame  reader;
    mgw_sched_frame  frame;
    longint          slot;
    longint          read_end;
    longint          expected_start;

    env.baseline();
    read_counts(start_counts);
    first = sched.cyc;
    mark  = sched.mark();

    // Hold the reader at its last read and release it at the offset
    env.sink.budget = mgw_sched_model::READ_BEAT - 1;
    fork
      for (int i = 0; i < 5; i++) begin
        mgw_frame next = next_frame(i == 0 ? "reader" : (i == 4 ? "late decode" : "filler"));
        send_spaced(next, previous, i < 4 ? (mode ? 192 : 128) : (mode ? 450 : 300));
        previous = next;
      end
      begin
        do begin
          @(posedge vif.clk);
          #1;
        end while (sched.frames.size() < mark + 5);
        reader   = sched.frames[mark];
        frame    = sched.frames[mark+4];
        slot     = sched.slot_after(mode ? frame.t_sof + `MGW_START_6 :
                                           frame.t_sof + 127 + `MGW_FILL_LAT);
        read_end = slot - mgw_sched_model::READ_LEAD + offset;
        if (frame.set != reader.set || env.out_beat != mgw_sched_model::READ_BEAT - 1 ||
            !vif.info_tvalid)
          fail($sformatf("%s in set %0d, reader in set %0d held at beat %0d", frame.text(),
                         frame.set, reader.set, env.out_beat));
        wait_cycle(read_end - 3);
        env.sink.budget = -1;
      end
    join
    env.drain();

    // Check the outcome the offset calls for, then every frame and counter
    if (offset <= 0) expected_start = slot;
    else if (offset <= `MGW_SLOT) expected_start = slot + `MGW_SLOT;
    else expected_start = -1;
    $display("%s: read of set %0d ends %0d cycles from slot start %0d, %s", name, frame.set,
             read_end - slot, slot, frame.text());
    if (frame.slot_first != slot) fail($sformatf("%s, first slot %0d expected", frame.text(), slot));
    if (reader.t_read != read_end)
      fail($sformatf("read of %s ended in cycle %0d, not %0d", reader.text(), reader.t_read, read_end));
    if (expected_start < 0 && frame.fate != SCHED_DROP_DECODE ||
        expected_start >= 0 && (frame.fate != SCHED_OUT || frame.t_start != expected_start))
      fail($sformatf("%s started in cycle %0d, expected %0d", frame.text(), frame.t_start,
                     expected_start));
    check_outputs(mark, 0);
    check_counts(start_counts, first);
    if (frame.fate == SCHED_OUT) kept++;
    else dropped++;
  endtask

  // Send a start of frame in the cycle its set is freed by a launch, and in the cycle after
  // Frame F0 is launched either on time (six-iteration mode, with its three followers 128 cycles
  // apart) or in the cycle after its predecessor's last beat, which egress holds. F4 then wants
  // F0's set.
  task test_set_free_edges();
    int kept = 0;
    int dropped = 0;
    env.watchdog = env.cyc + 60000;
    for (int mode = 0; mode < 2; mode++) begin
      mgw_cfg cfg = mode_cfg(mode);
      top.set_cfg(cfg);
      $display("%s: %s", name, cfg.text());
      for (int late = 0; late < 2; late++) begin
        launch_trial(mode, 1, late, kept, dropped);
        if (mode) launch_trial(mode, 0, late, kept, dropped);
      end
    end
    $display("%s: %0d starts of frame kept, %0d dropped at the launch edge", name, kept, dropped);
  endtask

  task launch_trial(bit mode, bit held, int late, ref int kept, ref int dropped);
    longint unsigned start_counts[5];
    longint          first;
    int              mark;
    int              base;
    int              spacing = held ? (mode ? 192 : 128) : 128;
    mgw_frame        previous;
    mgw_sched_frame  owner;
    mgw_sched_frame  frame;
    longint          launch;
    bit              expect_drop = late == 0;

    env.baseline();
    read_counts(start_counts);
    first = sched.cyc;
    mark  = sched.mark();
    base  = held ? mark + 1 : mark;

    // Hold the predecessor on its last beat and release it just before F4 arrives
    if (held) env.sink.budget = 119;
    fork
      for (int i = 0; i < (held ? 6 : 5); i++) begin
        mgw_frame next = next_frame(held && i == 0 ? "held" : "set owner");
        int       gap = spacing;
        if (i == 0) gap = 0;
        else if (!held && i == 4) gap = `MGW_LAUNCH_6 + late - 3 * 128;
        send_spaced(next, previous, gap);
        previous = next;
      end
      if (held) begin
        longint arrival;
        do begin
          @(posedge vif.clk);
          #1;
        end while (sched.frames.size() < base + 4);
        arrival = sched.frames[base+3].t_sof + spacing;
        wait_cycle(arrival - 3 - late);
        if (env.out_beat != 119 || !vif.info_tvalid)
          fail($sformatf("predecessor held at beat %0d", env.out_beat));
        env.sink.budget = -1;
      end
    join
    env.drain();

    // Check the set rule at the edge, then every frame and counter
    owner  = sched.frames[base];
    frame  = sched.frames[base+4];
    launch = owner.t_launch;
    $display("%s: %s launched in cycle %0d, %s", name, owner.text(), launch, frame.text());
    if (held && launch != sched.frames[mark].t_leave + 1)
      fail($sformatf("launch in cycle %0d, predecessor's last beat in %0d", launch,
                     sched.frames[mark].t_leave));
    if (!held && launch != owner.t_sof + `MGW_LAUNCH_6)
      fail($sformatf("launch in cycle %0d, due %0d", launch, owner.t_sof + `MGW_LAUNCH_6));
    if (frame.t_sof != launch + late)
      fail($sformatf("start of frame in cycle %0d, launch in %0d", frame.t_sof, launch));
    if (expect_drop != (frame.fate == SCHED_DROP_SET))
      fail($sformatf("%s at %0d cycles after the launch", frame.text(), late));
    check_outputs(mark, 0);
    check_counts(start_counts, first);
    if (expect_drop) dropped++;
    else kept++;
  endtask
endclass
