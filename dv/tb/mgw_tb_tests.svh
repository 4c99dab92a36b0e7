// Top-level tests

typedef class mgw_datapath_tests;
typedef class mgw_store_tests;
typedef class mgw_control_tests;
typedef class mgw_spec_tests;
typedef class mgw_iter6_tests;
typedef class mgw_stop_tests;
typedef class mgw_enc_sc_tests;
typedef class mgw_reset_tests;

class mgw_tests;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;
  string            name;

  function new(virtual mgw_tb_if vif, bit hard);
    this.vif  = vif;
    this.hard = hard;
    env       = new(vif, hard);
  endfunction

  // Drive resets and configuration
  task reset_all();
    vif.rst_n   <= 1'b0;
    vif.presetn <= 1'b0;
    repeat (8) @(posedge vif.clk);
    vif.rst_n   <= 1'b1;
    vif.presetn <= 1'b1;
    repeat (4) @(posedge vif.clk);
  endtask

  task pulse_rst_n(int cycles);
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
  endtask

  task pulse_presetn(int cycles);
    @(posedge vif.clk);
    vif.presetn <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.presetn <= 1'b1;
  endtask

  task set_cfg(mgw_cfg cfg, bit commit = 1);
    env.apb.write(12'h008, cfg.ctrl_word());
    env.apb.write(12'h00C, cfg.scale_word());
    env.apb.write(12'h010, cfg.weights_word());
    env.apb.write(12'h014, cfg.thresh_word());
    if (cfg.iter56_word() != env.shadow.iter56_word()) env.apb.write(12'h01C, cfg.iter56_word());
    if (commit) env.apb.write(12'h018, 32'd1);
  endtask

  function mgw_cfg random_cfg();
    mgw_cfg cfg = new();
    cfg.iters  = $urandom_range(4, 1);
    cfg.window = $urandom_range(4, 0);
    cfg.early  = $urandom_range(1, 0);
    cfg.scale  = $urandom_range(8'h20, 8'h08);
    for (int k = 0; k < 4; k++) begin
      cfg.w[k] = $urandom_range(12, 1);
      cfg.t[k] = $urandom_range(14, 3);
    end
    cfg.normalise();
    return cfg;
  endfunction

  function mgw_frame channel_frame(int kind, int snr_cdb, string label = "channel");
    mgw_frame frame = new();
    frame.from_channel(kind, snr_cdb, $urandom);
    frame.label = label;
    return frame;
  endfunction

  function mgw_frame codeword_frame(int low, int high, string label = "codeword");
    mgw_frame frame = new();
    frame.from_codeword(low, high);
    frame.expect_clean = 1;
    frame.label = label;
    return frame;
  endfunction

  task send_all(mgw_frame frames[$]);
    foreach (frames[i]) env.src.send(frames[i]);
  endtask

  task read_reg(bit [11:0] address, output bit [31:0] data);
    env.apb.read(address, data);
  endtask

  task expect_reg(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] data;
    env.apb.read(address, data);
    if (data !== expected)
      $fatal(1, "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, address, data,
             expected);
  endtask

  function void report_latency();
    $display("latency: %0d frames, min %0d, max %0d cycles, %0d exact, %0d behind a stall",
             env.results.size(), env.latency_min, env.latency_max, env.latency_exact_count,
             env.latency_delayed_count);
  endfunction

  task pass();
    report_latency();
    env.coverage.report();
    $display("PASS %s", name);
    $finish;
  endtask

  task run(string test_name);
    name = test_name;
    env.verbose = $test$plusargs("VERBOSE");
    fork
      env.monitor();
      env.sink.run();
    join_none
    reset_all();
    env.baseline();
    case (name)
      "smoke": test_smoke();
      "waterfall_awgn": test_waterfall(0);
      "waterfall_qam": test_waterfall(1);
      "config_mix": test_config_mix(40, 0);
      "iter_mix": test_config_mix(24, 1);
      "weight_index": test_weight_index();
      "early_stop_equiv": test_early_stop(0);
      "early_stop_weight": test_early_stop(1);
      "corner_ties_zero": test_ties_zero();
      "corner_hr_miscorrect": test_hr_miscorrect();
      "corner_parity_column": test_parity_column();
      "corner_weight_write": test_weight_write();
      "sets_full_stall": test_stall_recovery();
      "inv_codeword_success": test_codeword_success();
      "inv_hr_window": test_hr_window();
      "inv_order_latency": test_order_latency();
      "inv_codeword_frame": test_codeword_frame();
      "reset_rst_n": test_reset_datapath();
      "reset_presetn": test_reset_apb();
      "reset_mid_output": test_sof_after_reset();
      "framing_errors": test_framing();
      "early_sof": test_early_sof();
      "idle_overrun": test_idle_overrun();
      "drop_order": test_drops();
      "corr_counts": test_corr_counts();
      "latency_gaps": test_latency_gaps(1);
      "reg_reduce": test_reg_reduce();
      "slot_phase": test_sof_phase();
      "last_half_miscorrect": test_last_half_miscorrect();
      "target_throughput": test_throughput();
      "target_latency": test_latency_gaps(0);
      "regs": test_regs();
      "hard_smoke": test_smoke();
      "hard_random": test_order_latency();
      "soak": test_soak(12, 25);
      "hard_soak": test_soak(10, 25);
      "extreme_b2b": test_extreme_b2b();
      "sof_first_cycle": test_sof_first_cycle();
      "info_ready_edges": test_info_ready_edges();
      "framing_edges": test_framing_edges();
      "inv_codeword_every_cfg": test_codeword_every_cfg();
      "hard_codeword_every_cfg": test_codeword_every_cfg();
      "seq_wrap": test_seq_wrap();
      "regs_strobes": test_regs_strobes();
      "enc_random", "enc_random_hard", "enc_throughput", "enc_codeword", "enc_framing",
      "enc_reset", "enc_reset_held", "enc_loopback", "enc_loopback_hard", "reset_pulse": begin
        mgw_enc_tests encoder = new(this);
        encoder.run(name);
      end
      default: run_more(name);
    endcase
    pass();
  endtask

  // Hand a test to the class that holds it
  task run_more(string test_name);
    mgw_datapath_tests datapath = new(this);
    mgw_store_tests    store = new(this);
    mgw_control_tests  control = new(this);
    mgw_spec_tests     spec = new(this);
    mgw_iter6_tests    iter6 = new(this);
    mgw_stop_tests     stop = new(this);
    mgw_enc_sc_tests   enc_sc = new(this);
    mgw_reset_tests    reset = new(this);
    bit                taken;

    datapath.run(test_name, taken);
    if (!taken) store.run(test_name, taken);
    if (!taken) control.run(test_name, taken);
    if (!taken) spec.run(test_name, taken);
    if (!taken) iter6.run(test_name, taken);
    if (!taken) stop.run(test_name, taken);
    if (!taken) mgw_mode_tests::dispatch(this, test_name, taken);
    if (!taken) mgw_sc_tests::dispatch(this, test_name, taken);
    if (!taken) enc_sc.dispatch(test_name, taken);
    if (!taken) reset.run(test_name, taken);
    if (!taken) $fatal(1, "tb: unknown test %s", test_name);
  endtask

  // Send one low-noise frame
  task test_smoke();
    int       snr = hard ? 750 : 700;
    mgw_frame frame = channel_frame(0, snr, "smoke");
    frame.expect_clean = 1;
    env.watchdog = 5000;
    $display("smoke: one frame at Eb/N0 %0d.%02d dB", snr / 100, snr % 100);
    env.src.send(frame);
    env.expect_all_out(1);
  endtask

  // Sweep SNR with gaps and backpressure
  task test_waterfall(int kind);
    int snrs[$];
    if (kind == 0) snrs = '{400, 440, 460, 480, 520};
    else snrs = '{780, 810, 830, 850, 900};
    env.watchdog  = 80000;
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_percent = 90;
    foreach (snrs[s]) begin
      int uncorrectable = 0;
      int bit_errors = 0;
      int first = env.results.size();
      for (int i = 0; i < 4; i++) begin
        mgw_frame frame = channel_frame(kind, snrs[s]);
        frame.gap_before = $urandom_range(30, 0);
        frame.scatter_idle($urandom_range(`MGW_IDLE_MAX, 0));
        env.src.send(frame);
      end
      env.drain();
      for (int i = first; i < env.results.size(); i++) begin
        mgw_result result = env.results[i];
        uncorrectable += result.status[`MGW_STS_UNCORR];
        for (int b = 0; b < INFO_BITS; b++)
          bit_errors += result.info[b] != result.stimulus.code[(b/239)*256+b%239];
      end
      $display("waterfall: %s at %0d.%02d dB, %0d frames, %0d uncorrectable, BER %0.2e",
               kind ? "PM-16QAM" : "BI-AWGN", snrs[s] / 100, snrs[s] % 100,
               env.results.size() - first, uncorrectable,
               real'(bit_errors) / (real'(INFO_BITS) * (env.results.size() - first)));
    end
    env.sink.mode = SINK_READY;
    env.expect_all_out(4 * snrs.size());
  endtask

  // Commit a new configuration for every frame
  task test_config_mix(int frames, bit mixed_iters);
    int index = 0;
    env.watchdog = 600 * frames + 5000;
    for (int iters = 1; iters <= 4 && index < frames; iters++)
    for (int window = 0; window <= 4 && index < frames; window++)
    for (int early = 0; early <= 1 && index < frames; early++) begin
      mgw_cfg   cfg = random_cfg();
      mgw_frame frame = channel_frame(0, $urandom_range(700, 560));
      if (mixed_iters) begin
        // Alternate four-iteration frames with short or early-stopping ones
        cfg.iters  = index % 2 ? $urandom_range(3, 1) : 4;
        cfg.early  = index % 2 ? 1 : 0;
        cfg.window = window;
      end else begin
        cfg.iters  = iters;
        cfg.window = window;
        cfg.early  = early;
      end
      fork
        env.src.send(frame);
        set_cfg(cfg);
      join
      $display("config: frame %0d sent, next frame takes %s", index, cfg.text());
      index++;
    end
    env.expect_all_out(index);
  endtask

  // Compare early stop on and off
  task test_early_stop(bit reviewer_case);
    mgw_frame frames[$];
    mgw_cfg   cfg = new();
    int       count;
    env.watchdog = 60000;
    if (reviewer_case) begin
      // Put one strong error on the all-zero word (l=4, w=2, T=8,4,4,4)
      mgw_frame frame = new();
      frame.label = "reviewer case";
      foreach (frame.llr[i]) frame.llr[i] = 7;
      foreach (frame.code[i]) frame.code[i] = 0;
      frame.set_llr(17, 33, -7);
      frames.push_back(frame);
      cfg.window = 4;
      cfg.w = '{2, 2, 2, 2, 2, 2};
      cfg.t = '{8, 4, 4, 4, 4, 4};
    end
    for (int i = 0; i < (reviewer_case ? 4 : 12); i++)
      frames.push_back(channel_frame(0, $urandom_range(700, 460)));
    if (!reviewer_case) cfg.window = $urandom_range(4, 0);
    count = frames.size();
    foreach (frames[i]) frames[i].gap_before = 8;

    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      cfg.early = pass_index == 0;
      set_cfg(cfg);
      $display("early stop: pass with %s", cfg.text());
      send_all(frames);
      env.drain();
    end
    env.expect_all_out(2 * count);
    compare_early_stop(0, count);

    // Repeat with falling and mixed weights, which must hold the stop back
    if (reviewer_case) begin
      int weight_sets[3][4] = '{'{12, 8, 4, 2}, '{4, 8, 2, 12}, '{8, 8, 8, 1}};
      frames.delete();
      for (int i = 0; i < 6; i++) frames.push_back(channel_frame(0, $urandom_range(700, 480)));
      foreach (weight_sets[set_index]) begin
        cfg = new();
        for (int k = 0; k < 4; k++) cfg.w[k] = weight_sets[set_index][k];
        cfg.normalise();
        env.baseline();
        for (int pass_index = 0; pass_index < 2; pass_index++) begin
          cfg.early = pass_index == 0;
          set_cfg(cfg);
          $display("early stop: pass with %s", cfg.text());
          send_all(frames);
          env.drain();
        end
        env.expect_all_out(2 * frames.size());
        compare_early_stop(0, frames.size());
      end
    end
  endtask

  function void compare_early_stop(int first, int count);
    for (int i = first; i < first + count; i++) begin
      mgw_result on = env.results[i];
      mgw_result off = env.results[count+i];
      for (int b = 0; b < INFO_BITS; b++)
        if (on.info[b] != off.info[b]) $fatal(1, "early stop: frame %0d decisions differ", i);
      if ({on.status[31:21], on.status[15:0]} != {off.status[31:21], off.status[15:0] - 16'(count)})
        $fatal(1, "early stop: frame %0d status 0x%08h on, 0x%08h off", i, on.status, off.status);
      if (on.latency != off.latency)
        $fatal(1, "early stop: frame %0d latency %0d on, %0d off", i, on.latency, off.latency);
      $display("early stop: frame %0d, %0d halves with early stop, %0d without", i,
               on.status[`MGW_STS_HALVES], off.status[`MGW_STS_HALVES]);
    end
  endfunction

  // Send ties, zero magnitudes and negative zeros
  task test_ties_zero();
    int scales[$] = '{8'h01, 8'h03, 8'h08, 8'h10, 8'h1C};
    int checked = 0;

    // Check the model's stored value rule
    foreach (scales[s])
      for (int x = -32; x < 32; x++) begin
        int magnitude = ((x < 0 ? -x : x) * scales[s] + 8) >> 4;
        int expected = (x < 0 ? 8 : 0) | (magnitude > 7 ? 7 : magnitude);
        int stored = mgw_model_store_llr(x, scales[s]);
        if (stored != expected)
          $fatal(1, "ties: model stores %0d as 0x%0h at scale 0x%02h, rule gives 0x%0h", x, stored,
                 scales[s], expected);
        checked++;
      end
    $display("ties: stored value rule holds for %0d inputs", checked);

    env.watchdog = 40000;
    foreach (scales[s]) begin
      mgw_cfg   cfg = new();
      mgw_frame flat = codeword_frame(1, 1, "flat magnitudes");
      mgw_frame low = codeword_frame(0, 3, "low magnitudes");
      cfg.scale = scales[s];
      cfg.normalise();
      set_cfg(cfg);

      // Flip signs on a frame of equal magnitudes
      for (int e = 0; e < 40; e++) begin
        int index = $urandom_range(FRAME_BITS - 1, 0);
        flat.llr[index] = -flat.llr[index];
      end
      flat.expect_clean = 0;

      // Add weak wrong signs and the extremes -32 and 0
      for (int e = 0; e < 60; e++) begin
        int index = $urandom_range(FRAME_BITS - 1, 0);
        low.llr[index] = mgw_frame::signed_llr(!low.code[index], $urandom_range(2, 0));
      end
      for (int e = 0; e < 30; e++) begin
        int index = $urandom_range(FRAME_BITS - 1, 0);
        low.llr[index] = low.code[index] ? -32 : 0;
      end
      low.expect_clean = 0;
      $display("ties: scale 0x%02h", cfg.scale);
      env.src.send(flat);
      env.src.send(low);
    end
    env.expect_all_out(2 * scales.size());
  endtask

  // Find a weight-6 codeword with a..e below 239
  function void weight_six_in_info(output int positions[5]);
    int d;
    int e;
    forever begin
      positions[0] = $urandom_range(238, 0);
      positions[1] = $urandom_range(238, 0);
      positions[2] = $urandom_range(238, 0);
      if (positions[0] == positions[1] || positions[1] == positions[2] ||
          positions[0] == positions[2])
        continue;
      if (mgw_gf::weight_six(positions[0], positions[1], positions[2], d, e) && e < 239) begin
        positions[3] = d;
        positions[4] = e;
        return;
      end
    end
  endfunction

  // Push a row onto a wrong codeword through reliable bits
  task test_hr_miscorrect();
    int              positions[5];
    int              row = $urandom_range(238, 0);
    mgw_frame        frame = new();
    mgw_cfg          cfg = new();
    longint unsigned delta[`MGW_COUNTERS];
    env.watchdog = 20000;
    weight_six_in_info(positions);
    $display("hr miscorrect: row %0d, codeword positions %0d %0d %0d %0d %0d 255", row,
             positions[0], positions[1], positions[2], positions[3], positions[4]);

    // Weaken four positions of the wrong codeword on a strong all-zero word
    frame.label = "hr miscorrect";
    foreach (frame.code[i]) frame.code[i] = 0;
    foreach (frame.llr[i]) frame.llr[i] = 7;
    for (int i = 0; i < 4; i++) frame.set_llr(row, positions[i], -1);

    for (int window = 1; window >= 0; window--) begin
      cfg.scale = 'h10;
      cfg.window = window;
      cfg.iters = 1;
      cfg.early = 0;
      cfg.t = '{6, 6, 6, 6, 6, 6};
      set_cfg(cfg);
      env.baseline();
      env.src.send(frame);
      env.drain();
      env.check_accounting(delta);
      $display("hr miscorrect: window %0d, VETO_ITER1 rose by %0d, model %0d", window,
               delta[CNT_VETO_ITER], env.results[0].expected.res[RES_VETO_ITER]);
      if (window == 1 && delta[CNT_VETO_ITER] == 0)
        $fatal(1, "hr miscorrect: no veto inside the window");
      if (window == 0 && delta[CNT_VETO_ITER] != 0)
        $fatal(1, "hr miscorrect: veto outside the window");
    end
  endtask

  // Put errors in the parity column only
  task test_parity_column();
    env.watchdog = 20000;
    for (int strong_errors = 0; strong_errors <= 1; strong_errors++) begin
      mgw_frame frame = codeword_frame(4, 12, strong_errors ? "strong parity errors" : "weak parity errors");
      int rows = $urandom_range(6, 1);
      for (int i = 0; i < rows; i++) begin
        int row = $urandom_range(255, 0);
        frame.set_llr(row, 255, mgw_frame::signed_llr(!frame.code_bit(row, 255), strong_errors ? 20 : 1));
      end
      frame.set_llr(255, 255, mgw_frame::signed_llr(!frame.code_bit(255, 255), strong_errors ? 20 : 1));
      frame.expect_clean = !strong_errors;
      $display("parity column: %0d rows plus the corner, %s errors", rows, strong_errors ? "strong" : "weak");
      env.src.send(frame);
    end
    env.expect_all_out(2);
  endtask

  // Stall egress until every set is full, then recover
  task test_stall_recovery();
    int              stalls[$] = '{50, 150, 300, 600, 900, 1200};
    longint unsigned delta[`MGW_COUNTERS];
    int              total = 0;
    env.watchdog = 200000;
    foreach (stalls[s]) begin
      int first;
      env.baseline();
      fork
        begin
          for (int i = 0; i < 14; i++) env.src.send(channel_frame(0, 680));
        end
        begin
          repeat (600) @(posedge vif.clk);
          env.sink.hold = 1;
          repeat (stalls[s]) @(posedge vif.clk);
          env.sink.hold = 0;
        end
      join
      env.drain();
      env.check_accounting(delta);
      $display("stall %0d cycles: %0d out, %0d dropped at start of frame, %0d at decode start",
               stalls[s], env.results.size(), delta[CNT_DROP_SOF], delta[CNT_DROP_DECODE]);
      if (stalls[s] >= 600 && delta[CNT_DROP_SOF] + delta[CNT_DROP_DECODE] == 0)
        $fatal(1, "stall: no frame dropped with every set full");

      // Check the fixed latency after recovery
      first = env.results.size();
      for (int i = 0; i < 6; i++) env.src.send(channel_frame(0, 680));
      env.drain();
      for (int i = first; i < env.results.size(); i++)
        if (env.results[i].latency != `MGW_LATENCY)
          $fatal(1, "stall: frame after recovery took %0d cycles", env.results[i].latency);
      if (env.results.size() - first != 6) $fatal(1, "stall: frames lost after recovery");
      total += env.results.size();
    end
    $display("stall: %0d frames out in all", total);
  endtask

  // Write weights in mid-frame and on the start-of-frame edge
  task test_weight_write();
    mgw_cfg    cfg = new();
    bit [31:0] unused;
    env.watchdog = 40000;
    env.src.send(channel_frame(0, 640));
    for (int offset = 0; offset <= 5; offset++) begin
      mgw_frame frame = channel_frame(0, 640);
      cfg = random_cfg();
      cfg.iters = 4;
      frame.gap_before = offset;

      // The access edge lands offset - 1 cycles before the start-of-frame edge.
      fork
        env.src.send(frame);
        env.apb.transfer(1'b1, 12'h010, cfg.weights_word(), 4'hF, unused, env.apb.last_error);
      join
      fork
        begin
          mgw_frame next = channel_frame(0, 640);
          next.gap_before = offset;
          env.src.send(next);
        end
        env.apb.transfer(1'b1, 12'h018, 32'd1, 4'hF, unused, env.apb.last_error);
      join
      $display("weight write: offset %0d done", offset);
    end
    env.expect_all_out(13);
  endtask

  // Check that successes are codewords
  task test_codeword_success();
    int lcfg[8];
    byte ch[256];
    byte st_in[256];
    byte st_out[256];
    int flags[8];
    int successes = 0;
    mgw_frame words = codeword_frame(0, 0);
    env.watchdog = 40000;

    // Check model lane results with own syndromes
    for (int trial = 0; trial < 3000; trial++) begin
      bit [255:0] decision = '0;
      int row = $urandom_range(255, 0);
      int errors = $urandom_range(4, 0);
      lcfg = '{hard, $urandom_range(1, 0), $urandom_range(12, 1), $urandom_range(12, 0),
               $urandom_range(1, 0), 0, 0, 0};
      for (int j = 0; j < 256; j++) begin
        bit value = words.code_bit(row, j);
        ch[j] = byte'({value, 3'($urandom_range(7, 0))});
        st_in[j] = byte'({1'($urandom_range(1, 0)), value ^ ($urandom_range(99, 0) < 2)});
      end
      for (int e = 0; e < errors; e++) ch[$urandom_range(255, 0)] ^= 8;
      if (hard) foreach (ch[j]) ch[j] = ch[j] >> 3;
      if (hard) foreach (st_in[j]) st_in[j] = st_in[j] & 1;
      mgw_model_lane(lcfg, ch, st_in, st_out, flags);
      foreach (st_out[j]) decision[j] = st_out[j][0];
      if (flags[0]) begin
        successes++;
        if (!mgw_gf::is_codeword(decision))
          $fatal(1, "codeword success: lane trial %0d reports success on a non-codeword", trial);
      end
    end
    $display("codeword success: %0d of 3000 lane results successful, all codewords", successes);

    // Decode frames well above threshold
    for (int i = 0; i < 6; i++) begin
      mgw_frame frame = channel_frame(0, $urandom_range(750, 680));
      frame.expect_clean = 1;
      env.src.send(frame);
    end
    env.expect_all_out(6);
    foreach (env.results[i])
      if (env.results[i].status[`MGW_STS_UNCORR])
        $fatal(1, "codeword success: frame %0d flagged uncorrectable", i);
  endtask

  // Check reliable bits inside the window
  task test_hr_window();
    mgw_cfg cfg = new();
    int     held = 0;
    env.watchdog = 40000;

    // Hold lane positions with |SR| >= T
    for (int trial = 0; trial < 2000; trial++) begin
      int lcfg[8];
      byte ch[256];
      byte st_in[256];
      byte st_out[256];
      int flags[8];
      lcfg = '{0, $urandom_range(1, 0), $urandom_range(12, 1), $urandom_range(10, 0), 1, 0, 0, 0};
      for (int j = 0; j < 256; j++) begin
        ch[j] = byte'($urandom_range(15, 0));
        st_in[j] = byte'($urandom_range(3, 0));
      end
      mgw_model_lane(lcfg, ch, st_in, st_out, flags);
      for (int j = 0; j < 256; j++) begin
        int level = ch[j][3] ? -int'(ch[j][2:0]) : int'(ch[j][2:0]);
        int mu = (lcfg[1] || !st_in[j][1]) ? 0 : (st_in[j][0] ? -1 : 1);
        int sr = lcfg[2] * mu + level;
        bit y = sr < 0 ? 1 : (sr > 0 ? 0 : (lcfg[1] ? ch[j][3] : st_in[j][0]));
        if ((sr < 0 ? -sr : sr) >= lcfg[3]) begin
          held++;
          if (st_out[j][0] != y)
            $fatal(1, "hr window: lane trial %0d changed reliable position %0d", trial, j);
        end
      end
    end
    $display("hr window: %0d reliable lane positions held", held);

    // Keep the channel sign where |L| >= 3, with w = 1, T = 2 and N <= l
    cfg.iters = 4;
    cfg.window = 4;
    cfg.w = '{1, 1, 1, 1, 1, 1};
    cfg.t = '{2, 2, 2, 2, 2, 2};
    cfg.early = $urandom_range(1, 0);
    set_cfg(cfg);
    for (int i = 0; i < 4; i++) env.src.send(channel_frame(0, $urandom_range(650, 500)));
    env.expect_all_out(4);
    held = 0;
    foreach (env.results[f]) begin
      mgw_frame frame = env.results[f].stimulus;
      for (int b = 0; b < INFO_BITS; b++) begin
        int x = frame.llr[(b/239)*256+b%239];
        int stored = mgw_model_store_llr(x, cfg.scale) & 7;
        if (stored >= 3) begin
          held++;
          if (env.results[f].info[b] != (x < 0))
            $fatal(1, "hr window: frame %0d bit %0d flipped against |L| = %0d", f, b, stored);
        end
      end
    end
    $display("hr window: %0d reliable information bits kept their sign", held);
  endtask

  // Mix gaps, commits and backpressure
  task test_order_latency();
    int frames = hard ? 16 : 24;
    env.watchdog = 800 * frames + 5000;
    env.sink.mode = SINK_BURSTS;
    for (int i = 0; i < frames; i++) begin
      mgw_frame frame = channel_frame($urandom_range(1, 0), $urandom_range(1000, 600));
      frame.gap_before = $urandom_range(1, 0) ? 0 : $urandom_range(200, 0);
      frame.scatter_idle($urandom_range(`MGW_IDLE_MAX, 0));
      if (i % 6 == 5) fork
        set_cfg(random_cfg());
      join_none
      env.src.send(frame);
    end
    env.sink.mode = SINK_READY;
    begin
      longint unsigned delta[`MGW_COUNTERS];
      env.drain();
      env.check_accounting(delta);
      if (env.results.size() + env.frames_missing != frames)
        $fatal(1, "order: %0d out and %0d missing of %0d", env.results.size(), env.frames_missing,
               frames);
    end
  endtask

  // Send codeword frames
  task test_codeword_frame();
    env.watchdog = 40000;
    for (int i = 0; i < 8; i++) begin
      mgw_cfg   cfg = random_cfg();
      mgw_frame frame;
      if (i == 0) cfg.scale = 8'h01;
      set_cfg(cfg);
      case (i % 4)
        0: frame = codeword_frame(0, 32);
        1: frame = codeword_frame(0, 0);
        2: frame = codeword_frame(1, 2);
        default: frame = codeword_frame(25, 32);
      endcase
      $display("codeword frame %0d: %s", i, cfg.text());
      env.src.send(frame);
    end
    env.expect_all_out(8);
    foreach (env.results[i])
      if (env.results[i].status[`MGW_STS_UNCORR] || env.results[i].status[`MGW_STS_FAILS] != 0)
        $fatal(1, "codeword frame %0d: status 0x%08h", i, env.results[i].status);
  endtask

  // Reset the datapath alone
  task test_reset_datapath();
    mgw_cfg          cfg = random_cfg();
    longint unsigned counters_before[`MGW_COUNTERS];
    longint unsigned counters_after[`MGW_COUNTERS];
    bit [31:0]       data;
    env.watchdog = 60000;

    // Pulse rst_n while idle
    set_cfg(cfg);
    env.src.send(channel_frame(0, 700));
    env.expect_all_out(1);
    env.apb.read_counters(counters_before);
    $display("reset rst_n: idle pulse");
    pulse_rst_n(5);
    expect_reg(12'h008, cfg.ctrl_word(), "rst_n alone");
    expect_reg(12'h020, cfg.ctrl_word(), "rst_n alone");
    env.apb.read_counters(counters_after);
    if (counters_after != counters_before) $fatal(1, "reset rst_n: counters changed across a datapath reset");

    // Pulse rst_n in mid-traffic
    $display("reset rst_n: pulse in mid-traffic");
    fork
      for (int i = 0; i < 5; i++) env.src.send(channel_frame(0, 680));
      begin
        repeat (500) @(posedge vif.clk);
        pulse_rst_n($urandom_range(20, 1));
      end
    join
    env.drain();
    $display("reset rst_n: %0d frames discarded in flight", env.frames_flushed);

    // Access both ports in the first cycle after release
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    repeat (4) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    fork
      env.apb.transfer(1'b0, 12'h008, 32'd0, 4'd0, data, env.apb.last_error);
      env.src.send(channel_frame(0, 700));
    join
    if (data !== cfg.ctrl_word()) $fatal(1, "reset rst_n: CTRL lost");
    env.drain();
    env.baseline();
    for (int i = 0; i < 4; i++) env.src.send(channel_frame(0, 680));
    env.expect_all_out(4);
    foreach (env.results[i])
      if (env.results[i].expected.seq != i + 1)
        $fatal(1, "reset rst_n: sequence number %0d after reset, expected %0d",
               env.results[i].expected.seq, i + 1);
  endtask

  // Reset the register side alone
  task test_reset_apb();
    mgw_cfg          reset_cfg = new();
    mgw_cfg          cfg = random_cfg();
    longint unsigned counters[`MGW_COUNTERS];
    bit [31:0]       data;
    env.watchdog = 60000;

    set_cfg(cfg);
    env.apb.write(12'h034, 32'hF);
    env.src.send(channel_frame(0, 700));
    env.expect_all_out(1);

    // Pulse presetn while idle
    $display("reset presetn: idle pulse");
    pulse_presetn(5);
    expect_reg(12'h008, reset_cfg.ctrl_word(), "presetn alone");
    expect_reg(12'h020, reset_cfg.ctrl_word(), "presetn alone");
    expect_reg(12'h034, 32'd0, "presetn alone");
    env.apb.read_counters(counters);
    foreach (counters[i])
      if (counters[i] != 0) $fatal(1, "reset presetn: counter %0d is %0d", i, counters[i]);

    // Pulse presetn in mid-traffic
    set_cfg(cfg);
    $display("reset presetn: pulse in mid-traffic");
    fork
      for (int i = 0; i < 5; i++) env.src.send(channel_frame(0, 660));
      begin
        repeat (300) @(posedge vif.clk);
        pulse_presetn($urandom_range(30, 1));
      end
    join
    env.drain();
    if (env.frames_missing != 0) $fatal(1, "reset presetn: frames lost");
    $display("reset presetn: %0d frames out across the reset", env.results.size());

    // Access both ports in the first cycle after release
    @(posedge vif.clk);
    vif.presetn <= 1'b0;
    repeat (3) @(posedge vif.clk);
    vif.presetn <= 1'b1;
    fork
      env.apb.transfer(1'b0, 12'h000, 32'd0, 4'd0, data, env.apb.last_error);
      env.src.send(channel_frame(0, 700));
    join
    if (data !== 32'h4D475746) $fatal(1, "reset presetn: ID read 0x%08h after release", data);
    @(posedge vif.clk);
    vif.presetn <= 1'b0;
    repeat (3) @(posedge vif.clk);
    vif.presetn <= 1'b1;
    env.apb.transfer(1'b1, 12'h008, 32'h0000_0013, 4'hF, data, env.apb.last_error);
    expect_reg(12'h008, 32'h0000_0013, "write after presetn");
    env.drain();
    env.baseline();
    for (int i = 0; i < 3; i++) env.src.send(channel_frame(0, 680));
    env.expect_all_out(3);
  endtask

  // Break every framing rule
  task test_framing();
    mgw_frame        good[$];
    mgw_frame        frame;
    longint unsigned delta[`MGW_COUNTERS];
    bit [31:0]       data;
    int              expected_out = 0;
    env.watchdog = 80000;
    env.apb.write(12'h034, 32'h2);

    // Send an early tlast
    frame = channel_frame(0, 700, "early tlast");
    frame.tlast_beat = $urandom_range(126, 1);
    env.src.send(frame);
    env.src.send(channel_frame(0, 700));
    expected_out++;

    // Leave tlast off beat 127
    frame = channel_frame(0, 700, "missing tlast");
    frame.tlast_beat = -1;
    env.src.send(frame);
    env.src.send(channel_frame(0, 700));
    expected_out++;

    // Cut a frame with a start of frame
    frame = channel_frame(0, 700, "cut short");
    frame.beats = $urandom_range(127, 1);
    env.src.send(frame);
    env.src.send(channel_frame(0, 700));
    expected_out++;

    // Idle exactly G cycles
    frame = channel_frame(0, 700, "idle allowance");
    frame.scatter_idle(`MGW_IDLE_MAX);
    env.src.send(frame);
    expected_out++;

    // Idle G + 1 cycles
    frame = channel_frame(0, 700, "idle allowance exceeded");
    frame.scatter_idle(`MGW_IDLE_MAX + 1);
    env.src.send(frame);
    env.src.send(channel_frame(0, 700));
    expected_out++;

    // Send a one-beat frame and stray beats
    frame = channel_frame(0, 700, "one beat");
    frame.beats = 1;
    frame.tlast_beat = 0;
    env.src.send(frame);
    frame = channel_frame(0, 700, "stray beats");
    frame.with_sof = 0;
    frame.beats = 20;
    frame.tlast_beat = 19;
    env.src.send(frame);
    env.src.send(channel_frame(0, 700));
    expected_out++;

    // Stop a frame before beat 127
    frame = channel_frame(0, 700, "stopped");
    frame.beats = 90;
    frame.tlast_beat = -1;
    env.src.send(frame);
    frame = channel_frame(0, 700);
    frame.gap_before = 100;
    env.src.send(frame);
    expected_out++;

    env.drain();
    env.check_accounting(delta);
    $display("framing: %0d framing errors counted", delta[CNT_FRAMING_ERR]);
    if (env.framing_errors != 6) $fatal(1, "framing: reference saw %0d errors", env.framing_errors);
    if (env.results.size() != expected_out || env.frames_missing != 0)
      $fatal(1, "framing: %0d good frames out of %0d", env.results.size(), expected_out);

    // Check and clear the framing interrupt
    read_reg(12'h030, data);
    if (!data[1]) $fatal(1, "framing: IRQ_STATUS 0x%08h lacks the framing bit", data);
    if (!vif.irq) $fatal(1, "framing: irq low with the framing bit enabled");
    env.apb.write(12'h030, 32'hF);
    read_reg(12'h030, data);
    if (data[1]) $fatal(1, "framing: framing bit still set after W1C");
    repeat (2) @(posedge vif.clk);
    if (vif.irq) $fatal(1, "framing: irq still high after W1C");
  endtask

  // Drop frames behind a stalled egress
  task test_drops();
    longint unsigned delta[`MGW_COUNTERS];
    bit [31:0]       data;
    env.watchdog = 80000;
    fork
      for (int i = 0; i < 16; i++) env.src.send(channel_frame(0, 700));
      begin
        do @(posedge vif.clk); while (env.out_beat != 5);
        env.sink.hold = 1;
        repeat (1500) @(posedge vif.clk);
        env.sink.hold = 0;
      end
    join
    env.drain();
    env.check_accounting(delta);
    $display("drops: %0d at start of frame, %0d at decode start, %0d out", delta[CNT_DROP_SOF],
             delta[CNT_DROP_DECODE], env.results.size());
    if (delta[CNT_DROP_SOF] == 0) $fatal(1, "drops: no drop at start of frame");
    if (delta[CNT_DROP_DECODE] == 0) $fatal(1, "drops: no drop at decode start");
    read_reg(12'h030, data);
    if (!data[0]) $fatal(1, "drops: IRQ_STATUS 0x%08h lacks the drop bit", data);

    env.baseline();
    for (int i = 0; i < 4; i++) env.src.send(channel_frame(0, 700));
    env.expect_all_out(4);
  endtask

  // Reset in mid-output
  task test_sof_after_reset();
    env.watchdog = 40000;
    fork
      for (int i = 0; i < 3; i++) env.src.send(channel_frame(0, 700));
      begin
        do @(posedge vif.clk); while (env.out_beat != 60);
        $display("sof after reset: reset at output beat 60");
        pulse_rst_n(3);
      end
    join
    env.drain();
    if (env.frames_cut != 1) $fatal(1, "sof after reset: %0d frames cut", env.frames_cut);
    env.baseline();
    for (int i = 0; i < 3; i++) env.src.send(channel_frame(0, 700));
    env.expect_all_out(3);
  endtask

  // Measure latency over idle cycles and gaps
  task test_latency_gaps(bit with_abort);
    int frames = 2 * (`MGW_IDLE_MAX + 1);
    env.watchdog = 400 * frames + 10000;
    for (int i = 0; i < frames; i++) begin
      mgw_frame frame = channel_frame(0, 680);
      frame.gap_before = $urandom_range(1, 0) ? $urandom_range(3, 0) : $urandom_range(300, 0);
      frame.scatter_idle(i % (`MGW_IDLE_MAX + 1));
      env.src.send(frame);
    end
    if (with_abort) begin
      mgw_frame frame = channel_frame(0, 680, "idle allowance exceeded");
      frame.scatter_idle(`MGW_IDLE_MAX + 1);
      env.src.send(frame);
    end
    env.expect_all_out(frames);
    if (with_abort && env.framing_errors != 1) $fatal(1, "latency: abort not seen");
    if (env.latency_min != env.latency_max || env.latency_max > 448)
      $fatal(1, "latency: %0d to %0d cycles", env.latency_min, env.latency_max);
    $display("target latency: %0d cycles from start of frame to first information row, every frame",
             env.latency_max);
  endtask

  // Reduce scale and weights
  task test_reg_reduce();
    bit [31:0] values[3] = '{32'h13, 32'hFF, 32'h00};
    bit [31:0] scale_expected[3] = '{32'h13, 32'hE0, 32'h00};
    bit [31:0] weight_expected[3] = '{32'h13131313, 32'h1C1C1C1C, 32'h00000000};
    env.watchdog = 20000;
    foreach (values[i]) begin
      env.apb.write(12'h00C, values[i]);
      env.apb.write(12'h010, {4{values[i][7:0]}});
      expect_reg(12'h00C, scale_expected[i], "scale reduction");
      expect_reg(12'h010, weight_expected[i], "weight reduction");
    end

    // Decode with scale and weights 0x13
    env.apb.write(12'h00C, 32'h13);
    env.apb.write(12'h010, 32'h13131313);
    env.apb.write(12'h018, 32'h1);
    env.src.send(channel_frame(0, 640));
    env.expect_all_out(1);
    expect_reg(12'h024, 32'h13, "active scale");
    expect_reg(12'h028, 32'h13131313, "active weights");
  endtask

  // Sweep the start of frame over a slot
  task test_sof_phase();
    int steps[2] = '{1, 3};
    env.watchdog = 40000;
    foreach (steps[s])
      for (int i = 0; i < 17; i++) begin
        mgw_frame frame = channel_frame(0, 660);
        frame.gap_before = steps[s];
        env.src.send(frame);
      end
    env.expect_all_out(34);
  endtask

  // Miscorrect a column in the last half
  task test_last_half_miscorrect();
    int       positions[5];
    int       column = $urandom_range(238, 0);
    mgw_frame frame = new();
    mgw_cfg   cfg = new();
    weight_six_in_info(positions);
    env.watchdog = 30000;
    $display("last half: column %0d, rows %0d %0d %0d %0d miscorrect onto row %0d and 255", column,
             positions[0], positions[1], positions[2], positions[3], positions[4]);

    // Let rows veto four strong errors that the column then miscorrects
    frame.label = "last half miscorrection";
    foreach (frame.code[i]) frame.code[i] = 0;
    foreach (frame.llr[i]) frame.llr[i] = 7;
    for (int i = 0; i < 4; i++) frame.set_llr(positions[i], column, -7);
    frame.set_llr(positions[4], column, 1);
    frame.set_llr(255, column, 1);
    cfg.scale = 'h10;
    cfg.iters = 1;
    cfg.window = 1;
    cfg.early = 0;
    cfg.w = '{4, 4, 4, 4, 4, 4};
    cfg.t = '{6, 6, 6, 6, 6, 6};
    set_cfg(cfg);
    env.src.send(frame);
    env.expect_all_out(1);
    if (env.results[0].expected.res[RES_FAILS] != 0 || !env.results[0].expected.res[RES_UNCORR])
      $fatal(1, "last half: model gives %0d fails, uncorrectable %0d; construction did not hold",
             env.results[0].expected.res[RES_FAILS], env.results[0].expected.res[RES_UNCORR]);

    // Add random frames near threshold
    for (int i = 0; i < 8; i++) env.src.send(channel_frame(0, $urandom_range(480, 440)));
    env.expect_all_out(9);
  endtask

  // Send 64 back-to-back frames
  task test_throughput();
    mgw_cfg          cfg = new();
    longint unsigned delta[`MGW_COUNTERS];
    longint          start;
    longint          finish;
    env.watchdog = 20000;
    cfg.iters = 4;
    cfg.early = 0;
    set_cfg(cfg);
    repeat (4) @(posedge vif.clk);
    start = env.cyc;
    for (int i = 0; i < 64; i++) env.src.send(channel_frame(0, 650));
    finish = env.cyc;
    env.drain();
    env.check_accounting(delta);
    if (env.ingress_ready_low) $fatal(1, "throughput: s_axis_llr_tready fell");
    if (env.results.size() != 64 || delta[CNT_DROP_SOF] + delta[CNT_DROP_DECODE] != 0)
      $fatal(1, "throughput: %0d of 64 frames out", env.results.size());
    $display("target throughput: 64 frames in %0d cycles (%0.1f cycles a frame), tready never low, no drop",
             finish - start, real'(finish - start) / 64.0);
  endtask

  // Use distinct weights so an index slip shows
  task test_weight_index();
    int weight_sets[3][4] = '{'{1, 2, 4, 8}, '{8, 4, 2, 1}, '{3, 12, 5, 10}};
    env.watchdog = 40000;
    foreach (weight_sets[set_index]) begin
      mgw_cfg cfg = new();
      for (int k = 0; k < 4; k++) cfg.w[k] = weight_sets[set_index][k];
      cfg.early = 0;
      cfg.window = $urandom_range(4, 0);
      cfg.normalise();
      set_cfg(cfg);
      $display("weight index: %s", cfg.text());
      for (int i = 0; i < 3; i++) env.src.send(channel_frame(0, $urandom_range(520, 460)));
    end
    env.expect_all_out(9);
  endtask

  // Count corrected bits
  task test_corr_counts();
    longint unsigned delta[`MGW_COUNTERS];
    env.watchdog = 40000;
    for (int i = 0; i < 8; i++) env.src.send(channel_frame(0, $urandom_range(650, 470)));
    env.drain();
    env.check_accounting(delta);
    if (env.results.size() != 8) $fatal(1, "corr counts: %0d of 8 frames out", env.results.size());
    if (delta[CNT_CORR_ONES] == 0 || delta[CNT_CORR_ZEROS] == 0)
      $fatal(1, "corr counts: no corrections counted");
    $display("corr counts: %0d ones and %0d zeros corrected over 8 frames", delta[CNT_CORR_ONES],
             delta[CNT_CORR_ZEROS]);
  endtask

  // Cut frames with a start of frame on beats 1 to 127
  task test_early_sof();
    longint unsigned delta[`MGW_COUNTERS];
    int              cut_beats[$] = '{1, 127, 64};
    env.watchdog = 40000;
    for (int i = 0; i < 6; i++) cut_beats.push_back($urandom_range(126, 2));
    foreach (cut_beats[i]) begin
      mgw_frame frame = channel_frame(0, 700, "cut by a start of frame");
      frame.beats = cut_beats[i];
      env.src.send(frame);
    end
    env.src.send(channel_frame(0, 700));
    env.drain();
    env.check_accounting(delta);
    if (env.framing_errors != cut_beats.size() || env.results.size() != 1)
      $fatal(1, "early sof: %0d errors and %0d frames out", env.framing_errors,
             env.results.size());
  endtask

  // Idle G and G + 1 cycles at three places
  task test_idle_overrun();
    longint unsigned delta[`MGW_COUNTERS];
    int              places[3] = '{0, 63, 126};
    env.watchdog = 40000;
    foreach (places[p])
      for (int extra = 0; extra <= 1; extra++) begin
        mgw_frame frame = channel_frame(0, 700, extra ? "idle allowance exceeded" : "idle allowance");
        frame.idle_after[places[p]] = `MGW_IDLE_MAX + extra;
        frame.gap_before = 20;
        env.src.send(frame);
      end
    env.drain();
    env.check_accounting(delta);
    if (env.framing_errors != 3 || env.results.size() != 3 || env.frames_missing != 0)
      $fatal(1, "idle overrun: %0d errors, %0d frames out", env.framing_errors,
             env.results.size());
  endtask

  // Walk the register map
  task test_regs();
    mgw_cfg    reset_cfg = new();
    bit [31:0] data;
    bit [11:0] unmapped[6] = '{12'h104, 12'h108, 12'h1FC, 12'h102, 12'h01E, 12'hFFC};
    env.watchdog = 20000;

    // Read identity and reset values
    expect_reg(12'h000, 32'h4D475746, "ID");
    expect_reg(12'h004, hard ? 32'h0003_1001 : 32'h0003_1000, "BUILD");
    expect_reg(12'h008, 32'h0000_0144, "CTRL reset");
    expect_reg(12'h00C, 32'h0000_0007, "SCALE reset");
    expect_reg(12'h010, 32'h0806_0505, "WEIGHTS reset");
    expect_reg(12'h014, 32'h0D0B_0706, "THRESH reset");
    expect_reg(12'h018, 32'h0, "COMMIT reset");
    expect_reg(12'h01C, 32'h0D0C_0808, "ITER56 reset");
    expect_reg(12'h020, reset_cfg.ctrl_word(), "ACT_CTRL reset");
    expect_reg(12'h03C, 32'h0D0C_0808, "ACT_ITER56 reset");
    expect_reg(12'h030, 32'h0, "IRQ_STATUS reset");
    expect_reg(12'h034, 32'h0, "IRQ_ENABLE reset");
    expect_reg(12'h100, 32'h0, "ENC_CTRL reset");

    // Clamp iterations and window
    env.apb.write(12'h008, 32'h0000_0170);
    expect_reg(12'h008, 32'h0000_0141, "CTRL clamps zero iterations and a wide window");
    env.apb.write(12'h008, 32'h0000_0015);
    expect_reg(12'h008, 32'h0000_0014, "CTRL clamps five iterations");
    env.apb.write(12'h008, 32'h0000_0056);
    expect_reg(12'h008, 32'h0000_0044, "CTRL clamps six iterations and window five");
    env.apb.write(12'h008, 32'h0000_0037);
    expect_reg(12'h008, 32'h0000_0034, "CTRL clamps seven iterations");
    env.apb.write(12'h008, 32'h0000_01FE);
    expect_reg(12'h008, 32'h0000_014C, "CTRL with the staircase bit clears bit 7 and clamps to 4");
    env.apb.write(12'h008, 32'h0000_0034);
    expect_reg(12'h008, 32'h0000_0034, "CTRL back to four iterations");

    // Write the encoder's mode
    env.apb.write(12'h100, 32'hFFFF_FFFF);
    expect_reg(12'h100, 32'h1, "ENC_CTRL keeps bit 0");
    env.apb.write(12'h100, 32'hFFFF_FFFE, 4'b1110);
    expect_reg(12'h100, 32'h1, "ENC_CTRL with byte 0 not strobed");
    env.apb.write(12'h100, 32'h0);
    expect_reg(12'h100, 32'h0, "ENC_CTRL cleared");

    // Write with byte strobes
    env.apb.write(12'h014, 32'h3F3F_3F3F, 4'b0101);
    expect_reg(12'h014, 32'h0D3F_073F, "THRESH with strobes 0101");
    env.apb.write(12'h010, 32'hFFFF_FFFF, 4'b1000);
    expect_reg(12'h010, 32'h1C06_0505, "WEIGHTS with strobe 1000");

    // Write read-only and unmapped addresses
    env.apb.write(12'h000, 32'h0);
    if (env.apb.last_error) $fatal(1, "regs: write to ID gave pslverr");
    expect_reg(12'h000, 32'h4D475746, "ID after a write");
    env.apb.write(12'h020, 32'h0);
    expect_reg(12'h020, reset_cfg.ctrl_word(), "ACT_CTRL after a write");
    foreach (unmapped[i]) begin
      env.apb.write(unmapped[i], 32'hFFFF_FFFF);
      if (!env.apb.last_error) $fatal(1, "regs: write to 0x%03h gave no pslverr", unmapped[i]);
      read_reg(unmapped[i], data);
      if (!env.apb.last_error || data != 0)
        $fatal(1, "regs: read of 0x%03h gave 0x%08h, pslverr %b", unmapped[i], data,
               env.apb.last_error);
    end
    expect_reg(12'h038, 32'h0, "SNAPSHOT");
    expect_reg(12'h0C8, 32'h0, "ENC_FRAMING_ERR snapshot");
    expect_reg(12'h0CC, 32'h0, "ENC_FRAMING_ERR snapshot high word");
    expect_reg(12'h0E8, 32'h0, "VETO_ITER6 snapshot");
    expect_reg(12'h0EC, 32'h0, "VETO_ITER6 snapshot high word");
    expect_reg(12'h0F0, 32'h0, "CHAIN_BREAKS snapshot");
    expect_reg(12'h0FC, 32'h0, "DROP_EGRESS snapshot high word");

    // Hold a commit until a start of frame
    env.apb.write(12'h018, 32'h1);
    expect_reg(12'h018, 32'h1, "COMMIT pending");
    expect_reg(12'h020, reset_cfg.ctrl_word(), "ACT_CTRL before the frame");
    env.src.send(channel_frame(0, 700));
    env.expect_all_out(1);
    expect_reg(12'h018, 32'h0, "COMMIT taken");
    expect_reg(12'h020, 32'h0000_0034, "ACT_CTRL after the frame");
    expect_reg(12'h028, 32'h1C06_0505, "ACT_WEIGHTS after the frame");

    // Enable interrupts
    env.apb.write(12'h034, 32'hFFFF_FFFF);
    expect_reg(12'h034, 32'h3F, "IRQ_ENABLE");
    read_reg(12'h030, data);
    if (vif.irq !== |data[5:0]) $fatal(1, "regs: irq %b with IRQ_STATUS 0x%08h", vif.irq, data);
  endtask

  // Soak bookkeeping, indexed by the monitor's start-of-frame count
  longint    soak_sof_time[int];
  longint    soak_done_time[int];
  mgw_record soak_record[int];
  bit        soak_flushed[int];
  longint    soak_framing_time[$];
  bit        soak_preset = 0;
  longint    soak_release = 0;
  bit        soak_active = 0;
  localparam int SOAK_DROPS = `MGW_COUNTERS;
  localparam int SOAK_STARTS = `MGW_COUNTERS + 1;
  longint    soak_lower[`MGW_COUNTERS+2];
  longint    soak_upper[`MGW_COUNTERS+2];

  // Record when each event of an epoch happened
  task soak_recorder();
    int        sof_seen = env.sof_count;
    int        complete_seen = env.frames_complete;
    int        framing_seen = env.framing_errors;
    int        flushed_seen = env.frames_flushed;
    mgw_record previous_q[$];
    forever begin
      @(posedge vif.clk);
      #1;
      if (env.frames_complete < complete_seen) complete_seen = 0;
      if (env.framing_errors < framing_seen) framing_seen = 0;
      while (sof_seen < env.sof_count) begin
        soak_sof_time[sof_seen] = env.cyc;
        sof_seen++;
      end
      for (int i = env.expect_q.size() - (env.frames_complete - complete_seen);
           i < env.expect_q.size(); i++) begin
        soak_done_time[env.expect_q[i].sof_index] = env.cyc;
        soak_record[env.expect_q[i].sof_index] = env.expect_q[i];
      end
      complete_seen = env.frames_complete;
      while (framing_seen < env.framing_errors) begin
        soak_framing_time.push_back(env.cyc);
        framing_seen++;
      end
      if (env.frames_flushed != flushed_seen)
        foreach (previous_q[i]) soak_flushed[previous_q[i].sof_index] = 1;
      flushed_seen = env.frames_flushed;
      previous_q = env.expect_q;
    end
  endtask

  // Add an event whose count and cycle are known within limits
  function void soak_event(int counter, longint t_low, longint t_high, int count_low,
                           int count_high);
    if (!soak_preset || t_low > soak_release + 4) begin
      soak_lower[counter] += count_low;
      soak_upper[counter] += count_high;
    end else if (t_high >= soak_release - 4) soak_upper[counter] += count_high;
  endfunction

  function void soak_clear();
    soak_sof_time.delete();
    soak_done_time.delete();
    soak_record.delete();
    soak_flushed.delete();
    soak_framing_time.delete();
    soak_preset = 0;
  endfunction

  // Compare counters with what the epoch allows
  task soak_check(int epoch);
    longint unsigned counters[`MGW_COUNTERS];
    longint          value[`MGW_COUNTERS+2];
    bit              out_index[int];
    bit [31:0]       status;
    bit [31:0]       data;
    int              kept_irq;
    soak_lower = '{default: 0};
    soak_upper = '{default: 0};

    foreach (env.results[i]) begin
      mgw_record record = env.results[i].expected;
      longint    done = soak_done_time[record.sof_index];
      out_index[record.sof_index] = 1;
      soak_event(CNT_FRAMES_OUT, env.results[i].t_last - 1, env.results[i].t_last + 4, 1, 1);
      soak_event(CNT_UNCORR, env.results[i].t_last - 1, env.results[i].t_last + 4,
                 env.results[i].status[`MGW_STS_UNCORR], env.results[i].status[`MGW_STS_UNCORR]);
      soak_event(CNT_FRAMES_IN, done - 1, done + 4, 1, 1);
      soak_event(SOAK_STARTS, done - 1, done + 4, 1, 1);
      for (int k = 0; k < 10; k++)
        soak_event(CNT_CORR_ONES + k, done, record.t_sof + `MGW_LATENCY,
                   record.res[RES_ONES+k], record.res[RES_ONES+k]);
      for (int k = 0; k < 4; k++)
        soak_event(CNT_FAIL_ITER56 + k, done, record.t_sof + `MGW_LATENCY,
                   record.res[RES_FAIL_ITER56+k], record.res[RES_FAIL_ITER56+k]);
    end

    foreach (soak_sof_time[index]) begin
      longint t_sof = soak_sof_time[index];
      if (out_index.exists(index)) continue;
      if (soak_record.exists(index)) begin
        mgw_record record = soak_record[index];
        longint    done = soak_done_time[index];
        if (soak_flushed.exists(index)) begin
          soak_event(CNT_FRAMES_IN, done - 1, done + 4, 0, 1);
          soak_event(SOAK_DROPS, t_sof - 1, done + 40, 0, 1);
          soak_event(SOAK_STARTS, t_sof - 1, done + 4, 0, 1);
          for (int k = 0; k < 10; k++)
            soak_event(CNT_CORR_ONES + k, done, t_sof + `MGW_LATENCY, 0, record.res[RES_ONES+k]);
          for (int k = 0; k < 4; k++)
            soak_event(CNT_FAIL_ITER56 + k, done, t_sof + `MGW_LATENCY, 0,
                       record.res[RES_FAIL_ITER56+k]);
        end else begin
          soak_event(CNT_FRAMES_IN, done - 1, done + 4, 0, 1);
          soak_event(SOAK_DROPS, t_sof - 1, done + 40, 1, 1);
          soak_event(SOAK_STARTS, t_sof - 1, done + 4, 1, 1);
        end
      end else begin
        soak_event(SOAK_DROPS, t_sof - 1, t_sof + 3, 0, 1);
        soak_event(SOAK_STARTS, t_sof - 1, t_sof + 3, 0, 1);
      end
    end
    foreach (soak_framing_time[i])
      soak_event(CNT_FRAMING_ERR, soak_framing_time[i] - 2, soak_framing_time[i] + 4, 1, 1);

    // Read the counters against the epoch's baseline
    env.apb.read_counters(counters);
    for (int i = 0; i < `MGW_COUNTERS; i++) value[i] = soak_preset ? counters[i] : counters[i] - env.base_counters[i];

    // Require the idle encoder counters to stay at zero
    read_reg(12'h040 + 12'(8 * CNT_ENC_FRAMES), data);
    value[CNT_ENC_FRAMES] = data;
    read_reg(12'h040 + 12'(8 * CNT_ENC_FRAMING_ERR), data);
    value[CNT_ENC_FRAMING_ERR] = data;
    value[SOAK_DROPS] = value[CNT_DROP_SOF] + value[CNT_DROP_DECODE];
    value[SOAK_STARTS] = value[CNT_FRAMES_IN] + value[CNT_DROP_SOF];

    // Let a frame dropped at start of frame go without its framing error. The specification
    // discards such a frame's beats and does not say whether its framing is still checked.
    soak_lower[CNT_FRAMING_ERR] -= value[CNT_DROP_SOF];
    $display("soak: epoch %0d, %0d out, %0d missing, %0d flushed, %0d framing errors%s", epoch,
             env.results.size(), env.frames_missing, soak_flushed.size(), env.framing_errors,
             soak_preset ? ", counters restarted by presetn" : "");
    $display("soak: epoch %0d counters in %0d, drop_sof %0d, drop_decode %0d, framing %0d, out %0d",
             epoch, value[CNT_FRAMES_IN], value[CNT_DROP_SOF], value[CNT_DROP_DECODE],
             value[CNT_FRAMING_ERR], value[CNT_FRAMES_OUT]);
    for (int i = 0; i < `MGW_COUNTERS + 2; i++)
      if (i != CNT_DROP_SOF && i != CNT_DROP_DECODE &&
          (value[i] < soak_lower[i] || value[i] > soak_upper[i]))
        $fatal(1, "soak: epoch %0d counter %0d rose by %0d, expected %0d to %0d", epoch, i,
               value[i], soak_lower[i], soak_upper[i]);

    // Check the sticky interrupt bits against the counters
    read_reg(12'h030, status);
    if (!soak_preset) begin
      if (status[0] !== (value[SOAK_DROPS] != 0) || status[1] !== (value[CNT_FRAMING_ERR] != 0) ||
          status[4])
        $fatal(1, "soak: epoch %0d IRQ_STATUS 0x%08h with %0d drops and %0d framing errors",
               epoch, status, value[SOAK_DROPS], value[CNT_FRAMING_ERR]);
      if (value[CNT_UNCORR] != 0 && !status[2])
        $fatal(1, "soak: epoch %0d IRQ_STATUS 0x%08h lacks the uncorrectable bit", epoch, status);
    end
    repeat (2) @(posedge vif.clk);
    kept_irq = |(status[4:0] & env.irq_enable);
    if (vif.irq !== kept_irq[0])
      $fatal(1, "soak: irq %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%0h", vif.irq, status,
             env.irq_enable);
    env.apb.write(12'h030, 32'h1F);
  endtask

  // Draw a register value with its extremes
  function bit [31:0] soak_register_value(bit [11:0] address);
    bit [31:0] word = $urandom;
    case (address)
      12'h008: word = {$urandom_range(1, 0) ? 23'd0 : word[31:9], 1'($urandom_range(1, 0)),
                       1'b0, 3'($urandom_range(7, 0)), 1'b0, 3'($urandom_range(7, 0))};
      12'h00C:
      case ($urandom_range(4, 0))
        0: word[7:0] = 8'h01;
        1: word[7:0] = 8'hFF;
        2: word[7:0] = 8'h00;
        default: ;
      endcase
      12'h010:
      for (int k = 0; k < 4; k++)
        case ($urandom_range(3, 0))
          0: word[8*k+:5] = 5'd0;
          1: word[8*k+:5] = 5'd28;
          2: word[8*k+:5] = 5'd31;
          default: ;
        endcase
      12'h014:
      for (int k = 0; k < 4; k++)
        case ($urandom_range(3, 0))
          0: word[8*k+:6] = 6'd0;
          1: word[8*k+:6] = 6'd63;
          2: word[8*k+:6] = 6'($urandom_range(12, 3));
          default: ;
        endcase
      default: ;
    endcase
    return word;
  endfunction

  // Write configuration, commits and side registers at random
  task soak_registers(ref bit running);
    bit [11:0] config_addresses[4] = '{12'h008, 12'h00C, 12'h010, 12'h014};
    while (running) begin
      repeat ($urandom_range(400, 30)) @(posedge vif.clk);
      foreach (config_addresses[i])
        if ($urandom_range(2, 0) != 0)
          env.apb.write(config_addresses[i], soak_register_value(config_addresses[i]),
                        $urandom_range(5, 0) == 0 ? 4'($urandom) : 4'hF);
      while (sets_maybe_held() > 1) @(posedge vif.clk);
      env.apb.write(12'h018, {31'($urandom), 1'($urandom_range(9, 0) != 0)},
                    $urandom_range(7, 0) == 0 ? 4'hE : 4'hF);
      if ($urandom_range(9, 0) == 0) env.apb.write(12'h034, 32'($urandom_range(31, 0)));
      if ($urandom_range(9, 0) == 0) env.apb.write(12'h038, 32'd1);
    end
  endtask

  // Count frames that may still hold a set, which is every frame while egress is busy
  function int sets_maybe_held();
    bit busy = env.out_started || vif.info_tvalid || env.sink.hold;
    sets_maybe_held = 0;
    foreach (env.expect_q[i])
      if (busy || env.expect_q[i].t_sof + `MGW_LAUNCH + 8 >= env.cyc) sets_maybe_held++;
  endfunction

  // Stall egress for random lengths
  task soak_stalls(ref bit running);
    while (running) begin
      repeat ($urandom_range(2000, 100)) @(posedge vif.clk);
      if (!running) break;
      env.sink.hold = 1;
      repeat ($urandom_range(3, 0) == 0 ? $urandom_range(1500, 200) : $urandom_range(100, 1))
        @(posedge vif.clk);
      env.sink.hold = 0;
    end
  endtask

  // Draw a soak frame, malformed about one time in four
  function mgw_frame soak_frame();
    mgw_frame frame;
    int       kind = $urandom_range(1, 0);
    if ($urandom_range(6, 0) == 0) frame = codeword_frame(0, 32, "soak codeword");
    else frame = channel_frame(kind, kind ? $urandom_range(1000, 780) : $urandom_range(750, 450),
                               "soak");
    frame.gap_before = $urandom_range(9, 0) < 6 ? 0 : $urandom_range(300, 0);
    frame.scatter_idle($urandom_range(`MGW_IDLE_MAX, 0));
    if ($urandom_range(3, 0) == 0)
      case ($urandom_range(7, 0))
        0: frame.tlast_beat = $urandom_range(126, 1);
        1: frame.tlast_beat = -1;
        2: frame.beats = $urandom_range(127, 1);
        3: begin
          frame.beats = 1;
          frame.tlast_beat = 0;
        end
        4: begin
          frame.with_sof = 0;
          frame.beats = $urandom_range(30, 1);
          frame.tlast_beat = frame.beats - 1;
        end
        5: begin
          frame.beats = $urandom_range(127, 1);
          frame.tlast_beat = -1;
        end
        6: frame.scatter_idle(`MGW_IDLE_MAX + $urandom_range(8, 1));
        default: frame.scatter_idle(`MGW_IDLE_MAX);
      endcase
    return frame;
  endfunction

  // Pulse one reset at a random point of the epoch
  task soak_reset(int kind, int delay);
    int length = $urandom_range(30, 1);
    repeat (delay) @(posedge vif.clk);
    #1;
    if (kind == 1) begin
      $display("soak: rst_n low for %0d cycles at cycle %0d", length, env.cyc + 1);
      vif.rst_n <= 1'b0;
      repeat (length) @(posedge vif.clk);
      #1;
      vif.rst_n <= 1'b1;
    end else begin
      $display("soak: presetn low for %0d cycles at cycle %0d", length, env.cyc + 1);
      soak_preset = 1;
      vif.presetn <= 1'b0;
      repeat (length) @(posedge vif.clk);
      #1;
      soak_release = env.cyc + 1;
      vif.presetn <= 1'b1;
    end
  endtask

  // Mix traffic, errors, stalls, commits and resets
  task test_soak(int epochs, int frames_per_epoch);
    int total_out = 0;
    env.watchdog = 64'd400 * epochs * frames_per_epoch + 100000;
    fork
      soak_recorder();
    join_none
    for (int epoch = 0; epoch < epochs; epoch++) begin
      bit running = 1;
      int reset_kind = $urandom_range(3, 0) < 2 ? 0 : $urandom_range(2, 1);
      env.baseline();
      env.apb.write(12'h030, 32'h1F);
      soak_clear();
      env.sink.mode = mgw_sink_mode_e'($urandom_range(2, 0));
      env.sink.ready_percent = $urandom_range(95, 40);
      env.sink.burst_max = $urandom_range(120, 5);
      $display("soak: epoch %0d, sink mode %0d, reset kind %0d", epoch, env.sink.mode, reset_kind);
      fork
        begin
          for (int i = 0; i < frames_per_epoch; i++) begin
            mgw_frame frame = soak_frame();

            env.src.send(frame);
          end
          running = 0;
        end
        soak_registers(running);
        soak_stalls(running);
        if (reset_kind != 0) soak_reset(reset_kind, $urandom_range(100 * frames_per_epoch, 200));
      join
      env.sink.mode = SINK_READY;
      env.sink.hold = 0;
      env.drain();

      // Read back the register file, which the monitor predicts
      for (bit [11:0] address = 12'h008; address <= 12'h02C; address += 4) begin
        bit [31:0] unused;
        read_reg(address, unused);
      end
      soak_check(epoch);
      total_out += env.results.size();
    end
    $display("soak: %0d epochs, %0d frames out in all", epochs, total_out);
  endtask

  // Draw a configuration from the extremes of every field
  function mgw_cfg extreme_cfg(int index);
    mgw_cfg cfg = new();
    int     scales[5] = '{8'h01, 8'h07, 8'h10, 8'hE0, 8'h00};
    cfg.iters  = index % 2 ? 4 : 1;
    cfg.window = (index / 2) % 2 ? 4 : 0;
    cfg.early  = (index / 4) % 2;
    cfg.scale  = $urandom_range(3, 0) == 0 ? scales[$urandom_range(4, 0)] : $urandom_range(8'h30, 8'h04);
    for (int k = 0; k < 4; k++) begin
      cfg.w[k] = $urandom_range(1, 0) ? 28 : 0;
      cfg.t[k] = $urandom_range(1, 0) ? 63 : 0;
    end
    if (index % 8 == 7) cfg.scale = 8'h07;
    cfg.normalise();
    return cfg;
  endfunction

  // Commit extreme settings on every back-to-back frame
  task test_extreme_b2b();
    int frames = 40;
    env.watchdog = 200 * frames + 10000;
    for (int i = 0; i < frames; i++) begin
      mgw_cfg   cfg = extreme_cfg(i);
      mgw_frame frame = i % 5 == 4 ? codeword_frame(0, 32) : channel_frame(0, $urandom_range(750, 460));
      fork
        env.src.send(frame);
        set_cfg(cfg);
      join
      $display("extreme: frame %0d sent, next frame takes %s", i, cfg.text());
    end
    env.src.send(channel_frame(0, 700));
    env.expect_all_out(frames + 1);
    if (env.ingress_ready_low) $fatal(1, "extreme: s_axis_llr_tready fell");
  endtask

  // Hold a start of frame through rst_n so that it lands in the first cycle
  task test_sof_first_cycle();
    env.watchdog = 60000;
    for (int trial = 0; trial < 4; trial++) begin
      longint release_cycle;
      int     delay = trial == 0 ? 0 : $urandom_range(700, 1);
      for (int i = 0; i < 2; i++) env.src.send(channel_frame(0, 680));
      repeat (delay) @(posedge vif.clk);
      #1;
      vif.rst_n <= 1'b0;
      repeat (2) @(posedge vif.clk);
      env.baseline();
      fork
        begin
          mgw_frame frame;
          for (int i = 0; i < 3; i++) begin
            frame = channel_frame(0, 680);
            env.src.send(frame);
          end
        end
        begin
          repeat ($urandom_range(4, 0)) @(posedge vif.clk);
          #1;
          release_cycle = env.cyc + 1;
          vif.rst_n <= 1'b1;
        end
      join
      env.expect_all_out(3);
      $display("sof first cycle: trial %0d, rst_n sampled high at cycle %0d, start of frame at %0d",
               trial, release_cycle, env.results[0].expected.t_sof);
      if (env.results[0].expected.seq != 0 || env.results[0].expected.t_sof != release_cycle + 1)
        $fatal(1, "sof first cycle: first frame seq %0d accepted at cycle %0d, expected seq 0 at %0d",
               env.results[0].expected.seq, env.results[0].expected.t_sof, release_cycle + 1);
    end
  endtask

  // Hold egress off around each frame's first and last beats
  task test_info_ready_edges();
    int frames = 24;
    bit running = 1;
    env.watchdog = 200 * frames + 10000;
    fork
      begin
        int hold_left = 0;
        bit stalled = 0;
        while (running) begin
          longint target;
          bit     low = 0;
          @(posedge vif.clk);
          #1;

          // Decide tready for the edge two cycles ahead
          target = env.cyc + 2;
          foreach (env.expect_q[i]) begin
            int     seq = env.expect_q[i].seq;
            longint due = env.expect_q[i].t_sof + `MGW_LATENCY + (seq % 4) - 2;
            if (seq % 2 == 0 && target >= due && target < due + 1 + (seq * 5) % 4) low = 1;
          end
          // Stall every other last beat, so that egress can catch up in between
          if (env.results.size() % 2 == 1 && env.out_beat == 116 + env.results.size() % 8 / 2 &&
              !stalled) begin
            hold_left = $urandom_range(10, 1);
            stalled = 1;
          end
          if (env.out_beat < 100) stalled = 0;
          if (hold_left > 0) begin
            hold_left--;
            low = 1;
          end
          env.sink.hold = low;
        end
        env.sink.hold = 0;
      end
      begin
        for (int i = 0; i < frames; i++) env.src.send(channel_frame(0, $urandom_range(720, 600)));
        env.drain();
        running = 0;
      end
    join
    env.expect_all_out(frames);
  endtask

  // Check one section of framing edges against its expected counts
  task framing_section(string section, int errors, int complete);
    longint unsigned delta[`MGW_COUNTERS];
    env.drain();
    env.check_accounting(delta);
    $display("framing edges: %s, %0d framing errors, %0d frames out", section,
             env.framing_errors, env.results.size());
    if (env.framing_errors != errors || env.results.size() != complete || env.frames_missing != 0)
      $fatal(1, "framing edges: %s, reference saw %0d errors and %0d frames out, expected %0d and %0d",
             section, env.framing_errors, env.results.size(), errors, complete);
    env.baseline();
  endtask

  // Cut frames at beats 1 and 127, hit the idle allowance and its deadline
  task test_framing_edges();
    mgw_frame frame;
    int       cut_beats[2] = '{$urandom_range(126, 1), 127};
    env.watchdog = 100000;

    // Cut at beat 1 or 127, back to back
    for (int i = 0; i < 12; i++) begin
      frame = channel_frame(0, 700, "cut");
      frame.beats = i % 2 ? 1 : 127;
      env.src.send(frame);
      if (i % 3 == 2) env.src.send(channel_frame(0, 700));
    end
    framing_section("cut at beats 1 and 127", 12, 4);

    // Use the whole idle allowance on back-to-back frames
    for (int i = 0; i < 8; i++) begin
      frame = channel_frame(0, 700, "idle allowance");
      if (i % 2) frame.scatter_idle(`MGW_IDLE_MAX);
      else frame.idle_after[126] = `MGW_IDLE_MAX;
      env.src.send(frame);
    end
    framing_section("idle allowance back to back", 0, 8);

    // Start a frame on the deadline cycle and just after it
    for (int gap = 0; gap <= 2; gap++) begin
      frame = channel_frame(0, 700, "stopped");
      frame.beats = 127;
      frame.tlast_beat = -1;
      frame.idle_after[60] = `MGW_IDLE_MAX;
      env.src.send(frame);
      frame = channel_frame(0, 700);
      frame.gap_before = gap;
      env.src.send(frame);
      framing_section($sformatf("start of frame %0d cycles after the deadline", gap), 1, 1);
    end

    // Cut on beat 127 with the allowance used
    frame = channel_frame(0, 700, "cut late");
    frame.beats = 127;
    frame.idle_after[10] = `MGW_IDLE_MAX - 1;
    env.src.send(frame);
    env.src.send(channel_frame(0, 700));
    framing_section("cut on beat 127 after G - 1 idle cycles", 1, 1);

    // Cut a frame with a one-beat frame, in mid-frame and on beat 127
    foreach (cut_beats[i]) begin
      frame = channel_frame(0, 700, "cut");
      frame.beats = cut_beats[i];
      env.src.send(frame);
      frame = channel_frame(0, 700, "one beat");
      frame.beats = 1;
      frame.tlast_beat = 0;
      env.src.send(frame);
      env.src.send(channel_frame(0, 700));
      framing_section($sformatf("one-beat frame on beat %0d", cut_beats[i]), 2, 1);
    end
  endtask

  // Send codewords under every configuration
  task test_codeword_every_cfg();
    int frames = 48;
    env.watchdog = 200 * frames + 10000;
    for (int i = 0; i < frames; i++) begin
      mgw_cfg   cfg = i < 24 ? extreme_cfg(i) : random_cfg();
      mgw_frame frame;
      case (i % 4)
        0: frame = codeword_frame(0, 32);
        1: frame = codeword_frame(0, 0);
        2: frame = codeword_frame(0, 4);
        default: frame = codeword_frame(20, 32);
      endcase
      if (i >= 24) begin
        cfg.iters  = (i / 2) % 4 + 1;
        cfg.window = i % 5;
        cfg.early  = i % 2;
        cfg.w[i%4] = 0;
        cfg.t[(i+1)%4] = 0;
        cfg.normalise();
      end
      fork
        env.src.send(frame);
        set_cfg(cfg);
      join
      $display("codeword: frame %0d sent, next frame takes %s", i, cfg.text());
    end
    env.src.send(codeword_frame(0, 32));
    env.expect_all_out(frames + 1);
    foreach (env.results[i])
      if (env.results[i].status[`MGW_STS_UNCORR] || env.results[i].status[`MGW_STS_FAILS] != 0)
        $fatal(1, "codeword: frame %0d status 0x%08h (%s)", i, env.results[i].status,
               env.results[i].expected.cfg.text());
  endtask

  // Run the sequence number through its wrap with one-beat frames
  task test_seq_wrap();
    mgw_frame        one_beat = channel_frame(0, 700, "one beat");
    longint unsigned delta[`MGW_COUNTERS];
    int              count = 65534;
    env.watchdog = 120000;
    one_beat.beats = 1;
    one_beat.tlast_beat = 0;
    $display("seq wrap: %0d one-beat frames", count);
    for (int i = 0; i < count; i++) env.src.send(one_beat);
    for (int i = 0; i < 4; i++) env.src.send(channel_frame(0, 700));
    env.drain();
    env.check_accounting(delta);
    if (env.results.size() != 4) $fatal(1, "seq wrap: %0d of 4 frames out", env.results.size());
    foreach (env.results[i]) begin
      int expected = (count + i) & 16'hFFFF;
      $display("seq wrap: frame %0d has seq %0d", i, env.results[i].status[15:0]);
      if (env.results[i].status[15:0] != expected)
        $fatal(1, "seq wrap: frame %0d has seq %0d, expected %0d", i, env.results[i].status[15:0],
               expected);
    end
  endtask

  // Check strobes, alignment and snapshots
  task test_regs_strobes();
    bit [31:0]       data;
    bit [31:0]       ctrl_before;
    bit [11:0]       unaligned[5] = '{12'h001, 12'h002, 12'h00A, 12'h013, 12'h041};
    env.watchdog = 30000;

    // Refuse unaligned addresses without effect
    $display("strobes: unaligned addresses");
    read_reg(12'h008, ctrl_before);
    foreach (unaligned[i]) begin
      env.apb.write(unaligned[i], 32'h0000_0011);
      if (!env.apb.last_error) $fatal(1, "strobes: write to 0x%03h gave no pslverr", unaligned[i]);
      read_reg(unaligned[i], data);
      if (!env.apb.last_error || data != 0)
        $fatal(1, "strobes: read of 0x%03h gave 0x%08h, pslverr %b", unaligned[i], data,
               env.apb.last_error);
    end
    expect_reg(12'h008, ctrl_before, "CTRL after unaligned writes");

    // Keep the snapshot registers at zero until the first snapshot
    $display("strobes: snapshot registers after presetn");
    pulse_presetn(3);
    repeat (3) @(posedge vif.clk);
    env.src.send(channel_frame(0, 700));
    env.drain();
    expect_reg(12'h040, 32'd0, "FRAMES_IN snapshot before any snapshot");
    expect_reg(12'h060, 32'd0, "FRAMES_OUT snapshot before any snapshot");

    // Ignore SNAPSHOT, COMMIT and IRQ_STATUS writes without pstrb[0]
    $display("strobes: writes without pstrb[0]");
    env.apb.write(12'h038, 32'd1, 4'hE);
    expect_reg(12'h060, 32'd0, "FRAMES_OUT after a snapshot without pstrb[0]");
    env.apb.write(12'h038, 32'd1, 4'h1);
    expect_reg(12'h060, 32'd1, "FRAMES_OUT after a snapshot");
    env.apb.write(12'h008, 32'h0000_0012);
    env.apb.write(12'h018, 32'd1, 4'hE);
    expect_reg(12'h018, 32'd0, "COMMIT without pstrb[0]");
    env.apb.write(12'h018, 32'hFFFF_FFFF, 4'h1);
    expect_reg(12'h018, 32'd1, "COMMIT with pstrb[0] alone");
    env.src.send(channel_frame(0, 700));
    env.drain();
    expect_reg(12'h020, 32'h0000_0012, "ACT_CTRL after the commit");

    // Leave a framing error bit set against a W1C without pstrb[0]
    begin
      mgw_frame frame = channel_frame(0, 700, "early tlast");
      frame.tlast_beat = 5;
      env.src.send(frame);
    end
    repeat (10) @(posedge vif.clk);
    read_reg(12'h030, data);
    if (!data[1]) $fatal(1, "strobes: IRQ_STATUS 0x%08h lacks the framing bit", data);
    env.apb.write(12'h030, 32'hFFFF_FFFF, 4'hE);
    read_reg(12'h030, data);
    if (!data[1]) $fatal(1, "strobes: W1C without pstrb[0] cleared IRQ_STATUS");
    env.apb.write(12'h034, 32'h2);
    repeat (2) @(posedge vif.clk);
    if (!vif.irq) $fatal(1, "strobes: irq low with the framing bit set and enabled");
    env.apb.write(12'h030, 32'h2, 4'h1);
    read_reg(12'h030, data);
    repeat (2) @(posedge vif.clk);
    if (data[1] || vif.irq) $fatal(1, "strobes: IRQ_STATUS 0x%08h, irq %b after W1C", data, vif.irq);
  endtask
endclass

`include "mgw_tb_stop_tests.svh"

`include "mgw_tb_enc_sc_tests.svh"
