// Encoder staircase-mode tests

class mgw_enc_sc_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;
  mgw_enc_env       enc;
  mgw_sc_env        dec;
  string            name;
  int               channel_errors = 0;
  bit               new_frame_sent = 0;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
    enc      = new(vif, env.apb);
  endfunction

  task dispatch(string test_name, output bit taken);
    taken = 1;
    case (test_name)
      "enc_sc_throughput", "enc_sc_gaps", "enc_sc_backpressure", "enc_sc_random", "enc_sc_cut",
          "enc_sc_reset", "enc_sc_mode", "enc_sc_decode", "enc_sc_loopback", "enc_mode_ready":
      ;
      default: begin
        taken = 0;
        return;
      end
    endcase
    run(test_name);
  endtask

  task run(string test_name);
    name        = test_name;
    enc.verbose = env.verbose;

    // Hand the decoder's streams to the staircase scoreboard before the encoder's processes start
    // The product scoreboard does not know ENC_CTRL, and the staircase one also keeps the watchdog.
    dec = new(vif, hard);
    dec.verbose = env.verbose;
    mgw_sc_tests::take_over(dec);
    fork
      enc.monitor();
      enc.sink.run();
    join_none
    set_mode(1);
    enc.baseline();
    case (name)
      "enc_sc_throughput": test_throughput();
      "enc_sc_gaps": test_gaps();
      "enc_sc_backpressure": test_backpressure();
      "enc_sc_random": test_random(48);
      "enc_sc_cut": test_cut();
      "enc_sc_reset": test_reset();
      "enc_sc_decode": test_decode();
      "enc_sc_loopback": test_loopback();
      "enc_mode_ready": test_mode_ready();
      default: test_mode();
    endcase
    enc.report();
  endtask

  task set_watchdog(longint cycles);
    dec.watchdog = dec.cyc + cycles;
  endtask

  // Write ENC_CTRL while the encoder input is idle
  task set_mode(bit stair);
    env.apb.write(12'h100, {31'b0, stair});
    enc.stair_next = stair;
    $display("[%0d] %s: ENC_CTRL = %0d", enc.cyc, name, stair);
  endtask

  // Draw blocks and frames
  function mgw_enc_frame block(string label, int density_percent = 50);
    mgw_enc_frame frame = new();
    frame.fill(density_percent);
    frame.make_block();
    frame.label = label;
    return frame;
  endfunction

  function mgw_enc_frame product_frame(string label);
    mgw_enc_frame frame = new();
    frame.fill();
    frame.label = label;
    return frame;
  endfunction

  function mgw_enc_frame stray_beats(int count, bit with_tlast);
    mgw_enc_frame frame = block("stray");
    frame.with_sof = 0;
    frame.cut(count, with_tlast ? count - 1 : -1);
    return frame;
  endfunction

  function mgw_enc_frame gapped_block(string label, int gap_max, int idle_max);
    mgw_enc_frame frame = block(label, $urandom_range(9, 0) == 0 ? 2 : 50);
    frame.gap_before = $urandom_range(gap_max, 0);
    frame.scatter_idle($urandom_range(idle_max, 0));
    return frame;
  endfunction

  task set_sink(int mode);
    enc.sink.mode          = mgw_sink_mode_e'(mode);
    enc.sink.ready_percent = $urandom_range(95, 30);
    enc.sink.burst_max     = $urandom_range(120, 4);
    $display("%s: sink mode %0d, ready %0d%%, bursts up to %0d", name, mode,
             enc.sink.ready_percent, enc.sink.burst_max);
  endtask

  // Require every started block out, exact, counted and in one chain unless stated
  task expect_all_out(string what, int started_before, int chain_starts = -1);
    enc.drain();
    enc.check_counters(what);
    if (enc.frames_out != enc.started - started_before)
      $fatal(1, "%s: %0d frames started, %0d out", what, enc.started - started_before,
             enc.frames_out);
    if (chain_starts >= 0 && enc.chain_starts_seen != chain_starts)
      $fatal(1, "%s: %0d chain starts, expected %0d", what, enc.chain_starts_seen, chain_starts);
  endtask

  // Take the mode change with a first block, so that the blocks measured after it run in the chain
  task warm_up();
    enc.src.send(block("first in the mode"));
    enc.drain();
    enc.check_closed({name, ": first block in the mode"});
    enc.baseline();
  endtask

  // Back-to-back blocks at one beat a cycle into a ready output
  task test_throughput();
    longint span;
    int     blocks = 64;
    int     started_before;
    set_watchdog(20000);
    enc.sink.mode = SINK_READY;
    warm_up();
    started_before = enc.started;
    for (int i = 0; i < blocks; i++)
      enc.src.send(block("back to back", i == 0 ? 0 : i == 1 ? 100 : 50));
    expect_all_out("enc_sc throughput", started_before, 0);
    if (enc.blocks_out != blocks || enc.framing_errors != 0)
      $fatal(1, "enc_sc throughput: %0d blocks out, %0d framing errors", enc.blocks_out,
             enc.framing_errors);
    enc.check_closed("enc_sc throughput");
    if (enc.exact_beats != blocks * ENC_SC_BEATS)
      $fatal(1, "enc_sc throughput: %0d beats on exact latency, expected %0d", enc.exact_beats,
             blocks * ENC_SC_BEATS);

    // Time the blocks on both ports
    for (int i = 1; i < blocks; i++)
      if (enc.seen[i].expected.t_in[0] - enc.seen[i-1].expected.t_in[0] != ENC_SC_BEATS)
        $fatal(1, "enc_sc throughput: block %0d started %0d cycles after the previous one", i,
               enc.seen[i].expected.t_in[0] - enc.seen[i-1].expected.t_in[0]);
    span = enc.seen[blocks-1].t_last - enc.seen[0].t_first + 1;
    $display("enc_sc throughput: %0d blocks in %0d cycles on m_axis_enc, latency %0d, s_axis_enc_tready low in %0d cycles",
             blocks, span, enc.latency_max, enc.ready_low_cycles.size());
    if (span != blocks * ENC_SC_BEATS)
      $fatal(1, "enc_sc throughput: %0d cycles, expected %0d", span, blocks * ENC_SC_BEATS);
  endtask

  // Gaps inside and between blocks with the output ready
  task test_gaps();
    int blocks = 40;
    int started_before;
    set_watchdog(40000);
    enc.sink.mode = SINK_READY;
    warm_up();
    started_before = enc.started;
    for (int i = 0; i < blocks; i++) enc.src.send(gapped_block("gaps", i % 4 == 0 ? 60 : 8, 8));
    expect_all_out("enc_sc gaps", started_before, 0);
    enc.check_closed("enc_sc gaps");
    if (enc.exact_beats != blocks * ENC_SC_BEATS)
      $fatal(1, "enc_sc gaps: %0d beats on exact latency, expected %0d", enc.exact_beats,
             blocks * ENC_SC_BEATS);
    $display("enc_sc gaps: %0d blocks, every beat %0d cycles after its input beat", blocks,
             ENC_LAT_S);
  endtask

  // Back-to-back blocks into random and bursty backpressure, then a ready output again
  task test_backpressure();
    int blocks = 0;
    int started_before;
    set_watchdog(80000);
    for (int round = 0; round < 4; round++) begin
      set_sink(round % 2 == 0 ? int'(SINK_RANDOM) : int'(SINK_BURSTS));
      for (int i = 0; i < 12; i++) enc.src.send(block("backpressure"));
      blocks += 12;
    end
    expect_all_out("enc_sc backpressure", 0, 1);
    $display("enc_sc backpressure: %0d blocks, s_axis_enc_tready low in %0d cycles, latency max %0d",
             blocks, enc.ready_low_cycles.size(), enc.latency_max);

    // Recover the line rate
    enc.sink.mode = SINK_READY;
    repeat (4) @(posedge vif.clk);
    enc.baseline();
    started_before = enc.started;
    for (int i = 0; i < 8; i++) enc.src.send(block("after backpressure"));
    expect_all_out("enc_sc backpressure recovery", started_before, 0);
    enc.check_closed("enc_sc backpressure recovery");
    if (enc.exact_beats != 8 * ENC_SC_BEATS)
      $fatal(1, "enc_sc backpressure: %0d beats on exact latency after the stalls",
             enc.exact_beats);
  endtask

  // Random chains with gaps, backpressure and malformed blocks
  function mgw_enc_frame random_block();
    mgw_enc_frame frame = gapped_block("random", 30, 12);
    if ($urandom_range(5, 0) == 0)
      case ($urandom_range(3, 0))
        0: frame.cut($urandom_range(ENC_SC_BEATS - 1, 1), -1);
        1: begin
          int last = $urandom_range(ENC_SC_BEATS - 2, 0);
          frame.cut($urandom_range(ENC_SC_BEATS, last + 1), last);
        end
        2: frame.tlast_beat = -1;
        default: begin
          frame.with_sof = 0;
          frame.cut($urandom_range(6, 1), $urandom_range(1, 0) ? 0 : -1);
        end
      endcase
    return frame;
  endfunction

  task test_random(int blocks);
    set_watchdog(400 * blocks + 20000);
    for (int i = 0; i < blocks; i++) begin
      if (i % 8 == 0) set_sink(i == 0 ? int'(SINK_RANDOM) : $urandom_range(2, 0));
      enc.src.send(random_block());
    end
    enc.sink.mode = SINK_READY;

    // Close a block that the last draw left open
    @(posedge vif.clk);
    if (enc.in_frame) enc.src.send(block("close"));
    expect_all_out("enc_sc random", 0, 1);
    $display("enc_sc random: %0d blocks out, %0d framing errors, %0d beats on exact latency",
             enc.blocks_out, enc.framing_errors, enc.exact_beats);
    if (enc.exact_beats == 0) $fatal(1, "enc_sc random: no beat was timed exactly");
  endtask

  // Cut one block inside a chain and check that the chain carries on through it
  task cut_section(string section, mgw_enc_frame frames[$], int errors, int outputs);
    bit [31:0] status;
    $display("enc_sc cut: %s", section);
    env.apb.write(12'h030, 32'h10);
    enc.baseline();
    foreach (frames[i]) enc.src.send(frames[i]);
    enc.drain();
    enc.check_counters({"enc_sc cut: ", section});
    if (enc.framing_errors != errors || enc.frames_out != outputs)
      $fatal(1, "enc_sc cut: %s gave %0d errors and %0d blocks, expected %0d and %0d", section,
             enc.framing_errors, enc.frames_out, errors, outputs);
    if (enc.chain_starts_seen != 0)
      $fatal(1, "enc_sc cut: %s restarted the chain", section);
    if (enc.sink.mode == SINK_READY) enc.check_closed({"enc_sc cut: ", section});
    top.read_reg(12'h030, status);
    if (status[4] !== (errors != 0))
      $fatal(1, "enc_sc cut: %s left IRQ_STATUS at 0x%08h", section, status);
  endtask

  function mgw_enc_frame early_tlast(int beat, int sent = -1);
    mgw_enc_frame frame = block($sformatf("tlast on beat %0d", beat));
    frame.cut(sent < 0 ? beat + 1 : sent, beat);
    return frame;
  endfunction

  function mgw_enc_frame cut_by_sof(int beats);
    mgw_enc_frame frame = block($sformatf("cut at beat %0d", beats));
    frame.cut(beats, -1);
    return frame;
  endfunction

  task test_cut();
    int           early_beats[4] = '{0, 1, 15, 30};
    int           cut_beats[3] = '{1, 16, 31};
    mgw_enc_frame frames[$];
    set_watchdog(120000);
    enc.sink.mode = SINK_READY;

    // Open the chain
    enc.src.send(block("chain start"));
    enc.drain();
    if (enc.chain_starts_seen != 1) $fatal(1, "enc_sc cut: the first block started no chain");

    // Blocks 1 to 10 with tlast on beat 10 of block 6 and its other beats as stray beats
    frames.delete();
    for (int i = 1; i <= 10; i++)
      frames.push_back(i == 6 ? early_tlast(10, ENC_SC_BEATS) : block("chain"));
    cut_section("tlast on beat 10 of a block in a run of ten", frames, 1, 10);

    // Cut with tlast
    foreach (early_beats[i])
      cut_section($sformatf("tlast on beat %0d", early_beats[i]),
                  '{block("before"), early_tlast(early_beats[i]), block("after")}, 1, 3);

    // Cut with a start of frame
    foreach (cut_beats[i])
      cut_section($sformatf("start of frame on beat %0d", cut_beats[i]),
                  '{block("before"), cut_by_sof(cut_beats[i]), block("cutting"), block("after")},
                  1, 4);
    begin
      mgw_enc_frame single = block("start of frame with tlast");
      single.cut(1, 0);
      cut_section("start of frame with tlast cutting a block",
                  '{cut_by_sof(20), single, block("after")}, 2, 3);
    end

    // Leave out tlast on beat 31
    begin
      mgw_enc_frame frame = block("no tlast");
      frame.tlast_beat = -1;
      cut_section("no tlast on beat 31, then stray beats", '{frame, stray_beats(5, 1),
                                                              block("next")}, 1, 2);
    end

    // Send stray beats between blocks
    cut_section("stray beats between blocks", '{block("complete"), stray_beats(4, 0),
                                                block("next")}, 0, 2);

    // Repeat under backpressure
    set_sink(int'(SINK_BURSTS));
    frames.delete();
    for (int i = 0; i < 8; i++)
      frames.push_back(i == 3 ? early_tlast(12) : i == 5 ? cut_by_sof(7) : block("chain"));
    cut_section("tlast on beat 12 and a cut at beat 7 under backpressure", frames, 2, 8);
    enc.sink.mode = SINK_READY;
    env.apb.write(12'h030, 32'h10);
  endtask

  // Pulse rst_n with a block half sent and start a block in the first cycle after it
  task reset_encoder(string what, int cycles);
    int started_before;
    bit [31:0] data;
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    enc.src.stop = 1;
    fork
      env.apb.write(12'h034, 32'h10);
    join_none
    repeat (cycles) @(posedge vif.clk);
    enc.src.stop  = 0;
    enc.sink.hold = 0;
    vif.rst_n <= 1'b1;
    started_before = enc.started;
    fork
      begin
        @(posedge vif.clk);
        env.apb.read(12'h100, data);
      end
    join_none
    enc.src.send(block("first after reset"));
    if (enc.started != started_before + 1 || enc.last_sof != enc.last_release + 1)
      $fatal(1, "%s: start of frame taken in cycle %0d, reset released in cycle %0d", what,
             enc.last_sof, enc.last_release);
    if (data !== 32'h1) $fatal(1, "%s: ENC_CTRL read 0x%08h after rst_n", what, data);
  endtask

  function bit in_block(int index);
    return enc.in_frame && enc.current.index == index;
  endfunction

  task test_reset();
    mgw_enc_frame frame;
    int           index;
    set_watchdog(60000);

    for (int round = 0; round < 3; round++) begin
      string what = round == 0 ? "enc_sc reset: rst_n at input beat 14" :
          round == 1 ? "enc_sc reset: rst_n at output beat 20" :
          "enc_sc reset: rst_n with the output stalled";
      $display("%s", what);
      enc.sink.mode = SINK_READY;
      enc.baseline();
      for (int i = 0; i < 3; i++) enc.src.send(block("before"));
      frame = block("cut by reset");
      index = enc.started;
      fork
        enc.src.send(frame);
      join_none

      // Look at the monitor between edges, after it has taken the beats of the edge
      case (round)
        0: do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 14));
        1: do @(negedge vif.clk);
          while (!(enc.expect_q.size() > 0 && enc.expect_q[0].index == index && enc.out_beat >= 20));
        default: begin
          do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 6));
          enc.sink.hold = 1;
          repeat ($urandom_range(8, 2)) @(negedge vif.clk);
        end
      endcase
      reset_encoder(what, $urandom_range(5, 1));
      for (int i = 0; i < 3; i++) enc.src.send(block("after"));
      enc.drain();
      if (enc.frames_flushed + enc.frames_cut == 0)
        $fatal(1, "%s: no block was in flight at the reset", what);
      if (enc.chain_starts_seen != (round == 0 ? 2 : 1) || enc.seen[$-3].expected.chain_start != 1)
        $fatal(1, "%s: the first block after the reset did not restart the chain", what);
      enc.check_counters(what);
      $display("%s: %0d blocks out, %0d abandoned, chain restarted from a zero block", what,
               enc.frames_out, enc.frames_flushed);
    end
    env.apb.write(12'h034, 32'h0);
  endtask

  // Change the mode each way between blocks, inside a block and back to back
  task test_mode();
    int           index;
    int           started_before = enc.started;
    int           starts = 0;
    mgw_enc_frame frame;
    set_watchdog(120000);
    enc.sink.mode = SINK_READY;

    $display("enc_sc mode: staircase chain, product frame, staircase chain");
    for (int i = 0; i < 3; i++) enc.src.send(block("first chain"));
    enc.drain();
    set_mode(0);
    enc.src.send(product_frame("product"));
    enc.drain();
    set_mode(1);
    for (int i = 0; i < 3; i++) enc.src.send(block("second chain"));
    starts += 2;
    enc.drain();
    enc.check_closed("enc_sc mode: chains around a product frame");

    $display("enc_sc mode: ENC_CTRL written inside a block");
    enc.drain();
    index = enc.started;
    fork
      begin
        frame = block("written inside");
        frame.scatter_idle(20);
        enc.src.send(frame);
        enc.src.send(product_frame("product after"));
      end
      begin
        do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 10));
        env.apb.write(12'h100, 32'h0);
        enc.stair_next = 0;
        if (!enc.in_frame || !enc.current.stair)
          $fatal(1, "enc_sc mode: ENC_CTRL written after the block ended");
      end
    join
    enc.drain();
    index = enc.started;
    fork
      begin
        enc.src.send(product_frame("written inside a product frame"));
        for (int i = 0; i < 2; i++) enc.src.send(block("third chain"));
      end
      begin
        do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 40));
        set_mode(1);
      end
    join
    starts += 1;
    enc.drain();
    enc.check_closed("enc_sc mode: ENC_CTRL written inside a frame");

    $display("enc_sc mode: back to back under backpressure");
    enc.drain();
    index = enc.started;
    set_sink(int'(SINK_RANDOM));
    fork
      begin
        for (int i = 0; i < 3; i++) enc.src.send(block("end of third chain"));
        enc.src.send(product_frame("back to back product"));
        for (int i = 0; i < 3; i++) enc.src.send(block("fourth chain"));
      end
      begin
        do @(negedge vif.clk); while (!in_block(index + 2));
        set_mode(0);
        do @(negedge vif.clk); while (!(in_block(index + 3) && enc.current.beats_in >= 60));
        set_mode(1);
      end
    join
    starts += 1;
    enc.sink.mode = SINK_READY;
    expect_all_out("enc_sc mode", started_before, starts);
    $display("enc_sc mode: %0d blocks and %0d product frames out, %0d chain starts",
             enc.blocks_out, enc.frames_out - enc.blocks_out, enc.chain_starts_seen);
  endtask

  // Set the decoder to the staircase mode with four decodes
  task set_decoder();
    mgw_sc_cfg cfg = new();
    cfg.stair  = 1;
    cfg.iters  = 4;
    cfg.window = 2;
    cfg.early  = 0;
    dec.apb.write(12'h008, cfg.ctrl_image());
    dec.apb.write(12'h00C, cfg.scale_word());
    dec.apb.write(12'h010, cfg.weights_word());
    dec.apb.write(12'h014, cfg.thresh_word());
    dec.apb.write(12'h018, 32'd1);
    repeat (4) @(posedge vif.clk);
    dec.baseline();
  endtask

  // Send the blocks seen on m_axis_enc to the decoder, noise-free or through the channel
  task decode_seen(int first, int count, int snr_cdb, int gap_max);
    for (int i = first; i < first + count; i++) begin
      byte code[ENC_SC_BITS];
      byte llr[ENC_SC_BITS];
      byte block[];
      for (int b = 0; b < ENC_SC_BITS; b++) code[b] = enc.seen[i].code[b];
      if (snr_cdb == 0) foreach (llr[b]) llr[b] = code[b] ? -12 : 12;
      else mgw_enc_sc_awgn(code, snr_cdb, $urandom, llr);
      block = new[ENC_SC_BITS];
      foreach (block[b]) begin
        block[b] = hard ? byte'(llr[b] < 0) : llr[b];
        channel_errors += (llr[b] < 0) != (code[b] != 0);
      end
      dec.send_block(block, $urandom_range(gap_max, 0), "from the encoder");
    end
  endtask

  // Compare every decoded block with the encoder's input
  function int compare_decoded(string what, int first, bit require_clean);
    int differ = 0;
    if (dec.results.size() != enc.seen.size() - first)
      $fatal(1, "%s: %0d blocks decoded, %0d encoded", what, dec.results.size(),
             enc.seen.size() - first);
    foreach (dec.results[i]) begin
      mgw_enc_expect source = enc.seen[first+i].expected;
      int            wrong = 0;
      for (int b = 0; b < ENC_SC_INFO_BITS; b++) wrong += dec.results[i].info[b] != source.info[b];
      if (wrong != 0 || dec.results[i].status[30]) begin
        differ++;
        $display("%s: block %0d (seq %0d, status 0x%08h) has %0d information bits unlike the encoder input",
                 what, i, dec.results[i].seq, dec.results[i].status, wrong);
      end
      if (require_clean && (wrong != 0 || dec.results[i].status[30] || dec.results[i].status[29:21] != 0))
        $fatal(1, "%s: block %0d, encoded from %0d input beats, left the decoder with status 0x%08h and %0d wrong bits",
               what, i, source.beats_in, dec.results[i].status, wrong);
    end
    return differ;
  endfunction

  // Encode a chain with cut blocks and decode it noise-free, expecting every block back exact
  task test_decode();
    mgw_enc_frame frames[$];
    mgw_enc_frame frame;
    int           first;
    set_watchdog(80000);
    enc.sink.mode = SINK_READY;
    set_decoder();
    first = enc.seen.size();

    // Cut blocks 5, 8 and 11 of fourteen by tlast on beat 10, a start of frame and a missing tlast
    for (int i = 0; i < 14; i++) begin
      case (i)
        5: frame = early_tlast(10, ENC_SC_BEATS);
        8: frame = cut_by_sof(16);
        11: begin
          frame = block("no tlast");
          frame.tlast_beat = -1;
        end
        default: frame = block("chain");
      endcase
      frames.push_back(frame);
      if (i == 11) frames.push_back(stray_beats(3, 1));
    end
    foreach (frames[i]) enc.src.send(frames[i]);
    expect_all_out("enc_sc decode", 0);
    if (enc.framing_errors != 3 || enc.blocks_out != 14 || enc.chain_starts_seen != 1)
      $fatal(1, "enc_sc decode: %0d framing errors, %0d blocks, %0d chain starts", enc.framing_errors,
             enc.blocks_out, enc.chain_starts_seen);

    // Decode the chain back to back, which the decoder ends by its timeout
    decode_seen(first, 14, 0, 0);
    dec.drain();
    dec.check_accounting();
    void'(compare_decoded("enc_sc decode", first, 1));
    $display("enc_sc decode: 14 blocks with 3 cut blocks decoded to the encoder input, none uncorrectable");
  endtask

  // Encode under gaps and backpressure, pass through the channel and decode
  task test_loopback();
    int blocks = 24;
    int snr = hard ? 900 : 850;
    int first;
    int differ;
    set_watchdog(120000);
    set_decoder();
    set_sink(int'(SINK_RANDOM));
    first = enc.seen.size();
    for (int i = 0; i < blocks; i++) enc.src.send(gapped_block("loopback", 20, 10));
    enc.sink.mode = SINK_READY;
    expect_all_out("enc_sc loopback", 0, 1);

    // Keep the decoder's blocks within the period, so that they form one chain
    decode_seen(first, blocks, snr, 6);
    dec.drain();
    dec.check_accounting();
    differ = compare_decoded("enc_sc loopback", first, 0);
    $display("enc_sc loopback: %0d blocks at %0d.%02d dB with %0d channel sign errors, %0d decoded to the encoder input",
             blocks, snr / 100, snr % 100, channel_errors, blocks - differ);
    if (differ != 0) $fatal(1, "enc_sc loopback: %0d blocks differ from the encoder input", differ);
    if (channel_errors == 0) $fatal(1, "enc_sc loopback: the channel flipped no sign");
  endtask

  // Name a cycle relative to the cycle a in which the new start of frame is accepted
  function string relative(longint cycle, longint accepted);
    if (cycle == accepted) return "a";
    return cycle > accepted ? $sformatf("a+%0d", cycle - accepted) :
        $sformatf("a-%0d", accepted - cycle);
  endfunction

  function string level(bit low);
    if (low) return "low";
    return "high";
  endfunction

  // Send a frame from its start of frame in the current cycle, to be called between edges
  task send_from_here(mgw_enc_frame frame);
    new_frame_sent = 0;
    for (int beat = 0; beat < frame.beats; beat++) enc.src.put_beat(frame, beat);
    enc.src.idle();
    new_frame_sent = 1;
  endtask

  // Change the mode while the old mode's last output beat is held for stall cycles, with the new
  // start of frame accepted lead cycles before that beat is taken
  // Everything is decided between edges, from what the ports show in the current cycle, and the
  // sink's hold set there reaches m_axis_enc_tready in the next cycle.
  task mode_edge(bit stair, int stall, int lead);
    string        what;
    mgw_enc_frame old_frame;
    mgw_enc_frame new_frame;
    int           index;
    int           last;
    int           latency = stair ? ENC_LAT_S : `MGW_ENC_LAT;
    longint       now;
    longint       first = -1;
    longint       taken = -1;
    longint       accepted = -1;
    longint       closed_to = -1;
    longint       first_new;
    bit           ready_low[longint];
    mgw_enc_seen  result;

    what = $sformatf("enc_mode_ready: %s, last beat held %0d cycles, start of frame %0d cycles before it is taken",
                     stair ? "product to staircase" : "staircase to product", stall, lead);
    $display("%s", what);
    old_frame = stair ? product_frame("old mode") : block("old mode");
    new_frame = stair ? block("new mode") : product_frame("new mode");

    // Start the old mode's frame into a ready output
    enc.drain();
    if (enc.stair_next != !stair) set_mode(!stair);
    enc.sink.mode = SINK_READY;
    enc.sink.hold = 0;
    enc.baseline();
    index = enc.started;
    fork
      enc.src.send(old_frame);
    join_none
    do @(negedge vif.clk); while (enc.started == index);
    last = enc.expect_q[0].beats_out() - 1;
    set_mode(stair);

    // Hold the last beat, accept the new start of frame, then take the last beat
    forever begin
      @(negedge vif.clk);
      now = enc.cyc + 1;
      ready_low[now] = !vif.enc_in_tready;
      if (first < 0 && vif.enc_out_tvalid && enc.out_beat == last && enc.expect_q.size() > 0 &&
          enc.expect_q[0].index == index) begin
        first     = now;
        taken     = first + stall;
        accepted  = taken - lead;
        closed_to = taken > accepted + 1 ? taken : accepted + 1;
        if (vif.enc_out_tready != (stall == 0))
          $fatal(1, "%s: m_axis_enc_tready %b in the last beat's first cycle", what,
                 vif.enc_out_tready);
      end
      if (now == accepted) begin
        if (!vif.enc_in_tready)
          $fatal(1, "%s: s_axis_enc_tready low in cycle %0d, where the start of frame was to be accepted",
                 what, now);
        fork
          send_from_here(new_frame);
        join_none
      end
      if (now == taken && !(vif.enc_out_tvalid && vif.enc_out_tready))
        $fatal(1, "%s: the last beat was not taken in cycle %0d", what, now);
      if (first >= 0 && now > closed_to) break;

      // Let the output run until the last beat could be valid in the next cycle
      if (first < 0)
        enc.sink.hold = stall != 0 &&
            enc.out_beat + (vif.enc_out_tvalid && vif.enc_out_tready) >= last;
      else enc.sink.hold = now + 1 < taken;
    end
    enc.sink.hold = 0;
    while (!new_frame_sent) @(posedge vif.clk);
    enc.drain();

    // Compare s_axis_enc_tready with the mode-change and hold rules
    if (enc.last_sof != accepted)
      $fatal(1, "%s: start of frame accepted in cycle %0d, expected %0d", what, enc.last_sof,
             accepted);
    for (longint c = accepted + 1; c <= closed_to + 1; c++) begin
      bit expected_low = c <= closed_to;
      if (ready_low[c] != expected_low)
        $fatal(1, "%s: s_axis_enc_tready %s in cycle %s, expected %s (start of frame accepted in a, old last beat valid from %s, taken in %s)",
               what, level(ready_low[c]), relative(c, accepted), level(expected_low),
               relative(first, accepted), relative(taken, accepted));
    end

    // Check order and the first beat of the new mode, then the counters
    enc.check_counters(what);
    if (enc.frames_out != 2 || enc.framing_errors != 0)
      $fatal(1, "%s: %0d frames out, %0d framing errors, expected 2 and none", what, enc.frames_out,
             enc.framing_errors);
    result = enc.seen[1];
    if (enc.seen[0].expected.index != index || result.expected.index != index + 1 ||
        result.expected.stair != stair)
      $fatal(1, "%s: frames %0d and %0d left in the wrong order or mode", what,
             enc.seen[0].expected.index, result.expected.index);
    if (stair && !result.expected.chain_start)
      $fatal(1, "%s: the first block of the mode did not start a chain", what);
    first_new = taken + 1 > accepted + latency ? taken + 1 : accepted + latency;
    if (result.t_first != first_new)
      $fatal(1, "%s: first beat of the new mode valid in cycle %s, expected %s", what,
             relative(result.t_first, accepted), relative(first_new, accepted));
    if (result.expected.t_in[1] != closed_to + 1)
      $fatal(1, "%s: beat 1 of the new mode accepted in cycle %s, expected %s", what,
             relative(result.expected.t_in[1], accepted), relative(closed_to + 1, accepted));
    $display("%s: s_axis_enc_tready low in a+1 to %s and high in %s, first new beat in %s, as the rules give",
             what, relative(closed_to, accepted), relative(closed_to + 1, accepted),
             relative(result.t_first, accepted));
  endtask

  // Walk the mode change over the cycle in which the old mode's last beat is taken, each way
  task test_mode_ready();
    int stalls[9] = '{1, 2, 3, 6, 0, 2, 2, 5, 0};
    int leads[9] = '{1, 1, 1, 1, 0, 0, 2, 3, 0};
    set_watchdog(200000);
    enc.check_syndromes = 1;

    // Draw one more pair of figures
    stalls[8] = $urandom_range(12, 1);
    leads[8]  = $urandom_range(stalls[8], 0);
    foreach (stalls[i]) begin
      mode_edge(1, stalls[i], leads[i]);
      mode_edge(0, stalls[i], leads[i]);
    end
    $display("enc_mode_ready: %0d mode changes each way", $size(stalls));
  endtask
endclass
