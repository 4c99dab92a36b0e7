// Scheduler, ingress, monitor and register top-level tests

class mgw_control_tests;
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
      "irq_sources": test_irq_sources();
      "scale_saturation": test_scale_saturation();
      "scale_rounding": test_scale_rounding();
      "launch_deadline": test_launch_deadline();
      "regs_commit_pulse": test_commit_pulse();
      default: taken = 0;
    endcase
  endtask

  // Compare IRQ_STATUS with the events of the reference
  task expect_status(bit [4:0] expected, string what);
    bit [31:0] status;
    top.read_reg(12'h030, status);
    $display("irq sources: %s, IRQ_STATUS 0x%02h, expected 0x%02h", what, status, expected);
    if (status !== {27'd0, expected})
      $fatal(1, "irq sources: %s left IRQ_STATUS at 0x%08h, expected 0x%08h", what, status,
             {27'd0, expected});
  endtask

  task clear_status();
    env.apb.write(12'h030, 32'h1F);
    env.baseline();
  endtask

  // Expect the uncorrectable bit exactly when the model flags a frame out
  function bit model_uncorrectable();
    model_uncorrectable = 0;
    foreach (env.results[i])
      if (env.results[i].expected.status[`MGW_STS_UNCORR]) model_uncorrectable = 1;
  endfunction

  // Send the encoder a start of frame that also carries tlast
  task encoder_one_beat();
    @(posedge vif.clk);
    vif.enc_out_tready <= 1'b1;
    vif.enc_in_tvalid  <= 1'b1;
    vif.enc_in_tdata   <= '0;
    vif.enc_in_tuser   <= 1'b1;
    vif.enc_in_tlast   <= 1'b1;
    do @(posedge vif.clk); while (!vif.enc_in_tready);
    vif.enc_in_tvalid <= 1'b0;
    vif.enc_in_tuser  <= 1'b0;
    vif.enc_in_tlast  <= 1'b0;
    repeat (300) @(posedge vif.clk);
  endtask

  // Raise each interrupt source on its own and check the mask
  task test_irq_sources();
    bit [4:0] expected;
    int       rounds = 0;
    env.watchdog = 80000;

    // Decode clean frames, which raise nothing
    clear_status();
    for (int i = 0; i < 3; i++) env.src.send(top.codeword_frame(8, 20));
    env.expect_all_out(3);
    expect_status(5'b00000, "clean frames");

    // Decode frames below threshold until the model flags one uncorrectable
    clear_status();
    while (!model_uncorrectable() && rounds < 4) begin
      for (int i = 0; i < 2; i++) env.src.send(top.channel_frame(0, 400, "below threshold"));
      env.drain();
      rounds++;
    end
    if (!model_uncorrectable()) $fatal(1, "irq sources: the model corrected every frame at 4.00 dB");
    expect_status({2'b00, 1'b1, 2'b00}, "uncorrectable frames");

    // Cut a frame with an early tlast
    clear_status();
    begin
      mgw_frame frame = top.channel_frame(0, 700, "early tlast");
      frame.tlast_beat = $urandom_range(126, 1);
      env.src.send(frame);
      env.src.send(top.channel_frame(0, 700));
    end
    env.drain();
    if (env.framing_errors != 1) $fatal(1, "irq sources: reference saw %0d framing errors", env.framing_errors);
    expected = {2'b00, model_uncorrectable(), 2'b10};
    expect_status(expected, "framing error");

    // Fill every frame set behind a stalled egress
    clear_status();
    fork
      for (int i = 0; i < 12; i++) env.src.send(top.channel_frame(0, 700));
      begin
        do @(posedge vif.clk); while (env.out_beat != 5);
        env.sink.hold = 1;
        repeat (1500) @(posedge vif.clk);
        env.sink.hold = 0;
      end
    join
    env.drain();
    if (env.frames_missing == 0) $fatal(1, "irq sources: no frame was dropped");
    $display("irq sources: %0d frames out, %0d dropped", env.results.size(), env.frames_missing);
    expected = {2'b00, model_uncorrectable(), 2'b01};
    expect_status(expected, "dropped frames");

    // Break the encoder framing
    clear_status();
    encoder_one_beat();
    expect_status(5'b10000, "encoder framing error");

    // Set the framing bits again and walk the enable over each bit
    begin
      mgw_frame frame = top.channel_frame(0, 700, "early tlast");
      frame.tlast_beat = $urandom_range(126, 1);
      env.src.send(frame);
      env.src.send(top.channel_frame(0, 700));
      env.drain();
    end
    expect_status(5'b10010, "both framing errors");
    for (int b = 0; b < 5; b++) begin
      env.apb.write(12'h034, 32'(1 << b));
      repeat (2) @(posedge vif.clk);
      $display("irq sources: IRQ_ENABLE 0x%02h, irq %b", 1 << b, vif.irq);
      if (vif.irq !== (b == 1 || b == 4))
        $fatal(1, "irq sources: irq %b with IRQ_ENABLE 0x%02h and IRQ_STATUS 0x12", vif.irq, 1 << b);
    end
    env.apb.write(12'h034, 32'h0);
    repeat (2) @(posedge vif.clk);
    if (vif.irq !== 1'b0) $fatal(1, "irq sources: irq high with every source masked");
    env.apb.write(12'h030, 32'h02, 4'h1);
    expect_status(5'b10000, "after clearing the ingress framing bit");
  endtask

  // Decode one frame whose strong positions a miscorrection must flip, and compare the veto count
  // with the model. All positions but four hold the LLR under test, so its stored magnitude
  // decides against the threshold whether the row decoder's flips are vetoed. The weights are
  // zero, so that the column half compares the stored magnitude alone as well.
  task veto_probe(int scale, int magnitude, int threshold, bit expect_veto, string what);
    int              positions[5];
    int              row = $urandom_range(238, 0);
    int              wrong_magnitude = 1;
    mgw_frame        frame = new();
    mgw_cfg          cfg = new();
    longint unsigned delta[`MGW_COUNTERS];
    int              stored = mgw_model_store_llr(magnitude, scale) & 7;

    // Pick the weakest wrong sign that still stores a magnitude of one
    while ((mgw_model_store_llr(-wrong_magnitude, scale) & 7) < 1) wrong_magnitude++;
    top.weight_six_in_info(positions);
    frame.label = what;
    foreach (frame.code[i]) frame.code[i] = 0;
    foreach (frame.llr[i]) frame.llr[i] = byte'(magnitude);
    for (int i = 0; i < 4; i++) frame.set_llr(row, positions[i], -wrong_magnitude);

    cfg.scale = scale;
    cfg.window = 1;
    cfg.iters = 1;
    cfg.early = 0;
    cfg.t = '{threshold, threshold, threshold, threshold, threshold, threshold};
    cfg.w = '{0, 0, 0, 0, 0, 0};
    cfg.normalise();
    if (cfg.scale != scale) $fatal(1, "%s: scale 0x%02h was reduced", what, scale);
    top.set_cfg(cfg);
    env.baseline();
    env.src.send(frame);
    env.drain();
    env.check_accounting(delta);
    $display("%s: scale 0x%02h, LLR %0d stored as %0d, T=%0d, row %0d, VETO_ITER1 rose by %0d, model %0d",
             what, scale, magnitude, stored, threshold, row, delta[CNT_VETO_ITER],
             env.results.size() > 0 ? env.results[0].expected.res[RES_VETO_ITER] : -1);
    if (env.results.size() != 1 || env.frames_missing != 0)
      $fatal(1, "%s: %0d frames out, %0d missing", what, env.results.size(), env.frames_missing);
    if ((env.results[0].expected.res[RES_VETO_ITER] != 0) != expect_veto)
      $fatal(1, "%s: the model gives %0d vetoes at scale 0x%02h, LLR %0d, T=%0d; construction did not hold",
             what, env.results[0].expected.res[RES_VETO_ITER], scale, magnitude, threshold);
  endtask

  // Store LLRs whose scaled magnitude lands exactly on the saturation limit
  task test_scale_saturation();
    // Each scale times its LLR is 120, so the rounded sum is exactly 8.0
    int scales[4] = '{8'h08, 8'h0C, 8'h14, 8'h28};
    int magnitudes[4] = '{15, 10, 6, 3};
    env.watchdog = 60000;
    if (hard) $fatal(1, "scale saturation: the test needs the soft build");
    foreach (scales[s]) begin
      if ((mgw_model_store_llr(magnitudes[s], scales[s]) & 7) != 7)
        $fatal(1, "scale saturation: model does not saturate %0d at scale 0x%02h", magnitudes[s],
               scales[s]);
      veto_probe(scales[s], magnitudes[s], 6, 1, "scale saturation");
    end
  endtask

  // Put stored magnitudes just either side of a threshold through the scaler's rounding
  task test_scale_rounding();
    int scales[5] = '{8'h08, 8'h08, 8'h0C, 8'h07, 8'h07};
    int magnitudes[5] = '{2, 3, 4, 7, 9};
    int thresholds[5] = '{2, 2, 4, 4, 4};
    bit vetoes[5] = '{0, 1, 0, 0, 1};
    env.watchdog = 60000;
    if (hard) $fatal(1, "scale rounding: the test needs the soft build");
    foreach (scales[s]) veto_probe(scales[s], magnitudes[s], thresholds[s], vetoes[s], "scale rounding");
  endtask

  // Make a frame finish decoding on its launch cycle
  // The second frame of each pair uses the whole idle allowance and lands its last stripe at every
  // phase of the two channels' slots, so that at one phase it waits a full 32 cycles behind the
  // first frame's channel and finishes exactly 435 cycles after its start of frame.
  task test_launch_deadline();
    env.watchdog = 100000;
    for (int gap = 0; gap < 32; gap++) begin
      mgw_frame frame = top.channel_frame(0, 700, "idle allowance");
      frame.gap_before = gap;
      frame.idle_after[126] = `MGW_IDLE_MAX;

      // Start each pair at the same place in the 32-cycle channel period
      while ((env.cyc - env.reset_release) % 32 != 0) @(posedge vif.clk);
      env.src.send(top.channel_frame(0, 700));
      env.src.send(frame);
      env.drain(300);
      $display("launch deadline: gap %0d, %0d frames out, latency %0d to %0d", gap,
               env.results.size(), env.latency_min, env.latency_max);
    end
    env.expect_all_out(64);
    if (env.latency_min != `MGW_LATENCY || env.latency_max != `MGW_LATENCY)
      $fatal(1, "launch deadline: latency %0d to %0d cycles, expected %0d", env.latency_min,
             env.latency_max, `MGW_LATENCY);
  endtask

  // Pulse cfg_commit for one cycle from this edge and note the commit in the register reference
  // The reference follows APB alone, so the pulse is entered by hand at the edge that samples it.
  task pulse_commit(bit with_access);
    vif.cfg_commit <= 1'b1;
    @(posedge vif.clk);
    vif.cfg_commit <= 1'b0;
    if ((vif.psel && vif.penable) != with_access)
      $fatal(1, "commit pulse: APB access phase %b with the pulse, expected %b",
             vif.psel && vif.penable, with_access);
    env.pending         = 1;
    env.last_cfg_change = env.cyc;
  endtask

  // Write COMMIT with the pulse in its access phase
  task pulse_with_commit_write();
    fork
      env.apb.write(12'h018, 32'd1);
      begin
        do @(posedge vif.clk); while (!(vif.psel && !vif.penable && vif.paddr == 12'h018));
        pulse_commit(1);
      end
    join
  endtask

  // Send one frame and check the configuration it took against CTRL as the reference has it
  task commit_frame(bit [31:0] ctrl, string what);
    bit [31:0] status;
    int        iterations = ctrl[2:0];
    env.baseline();
    env.src.send(top.channel_frame(0, 700, what));
    env.expect_all_out(1);
    status = env.results[0].status;
    $display("commit pulse: %s, frame took %s, status 0x%08h", what,
             env.results[0].expected.cfg.text(), status);
    if (env.results[0].expected.cfg.ctrl_word() != ctrl)
      $fatal(1, "commit pulse: %s, the reference gave the frame CTRL 0x%08h, expected 0x%08h", what,
             env.results[0].expected.cfg.ctrl_word(), ctrl);
    if (status[`MGW_STS_HALVES] != 2 * iterations || status[`MGW_STS_EARLY])
      $fatal(1, "commit pulse: %s, status 0x%08h shows %0d halves, early %b, expected %0d without early stop",
             what, status, status[`MGW_STS_HALVES], status[`MGW_STS_EARLY], 2 * iterations);
    top.expect_reg(12'h018, 32'h0, {what, ": COMMIT after the frame"});
    top.expect_reg(12'h020, ctrl, {what, ": ACT_CTRL after the frame"});
  endtask

  // Commit through the cfg_commit input alone, with a COMMIT write and with nothing to commit
  task test_commit_pulse();
    mgw_cfg reset_cfg = new();
    env.watchdog = 40000;

    // Pulse alone after a CTRL write
    $display("commit pulse: CTRL = 0x13, then a pulse with no APB access");
    env.apb.write(12'h008, 32'h0000_0013);
    top.expect_reg(12'h018, 32'h0, "pulse alone: COMMIT before the pulse");
    repeat (4) @(posedge vif.clk);
    pulse_commit(0);
    repeat (4) @(posedge vif.clk);
    top.expect_reg(12'h018, 32'h1, "pulse alone: COMMIT after the pulse");
    top.expect_reg(12'h008, 32'h0000_0013, "pulse alone: CTRL");
    top.expect_reg(12'h020, reset_cfg.ctrl_word(), "pulse alone: ACT_CTRL before the frame");
    top.expect_reg(12'h024, reset_cfg.scale_word(), "pulse alone: ACT_SCALE before the frame");
    commit_frame(32'h0000_0013, "pulse alone");
    top.expect_reg(12'h024, reset_cfg.scale_word(), "pulse alone: ACT_SCALE after the frame");
    top.expect_reg(12'h028, reset_cfg.weights_word(), "pulse alone: ACT_WEIGHTS after the frame");
    top.expect_reg(12'h02C, reset_cfg.thresh_word(), "pulse alone: ACT_THRESH after the frame");
    top.expect_reg(12'h03C, reset_cfg.iter56_word(), "pulse alone: ACT_ITER56 after the frame");

    // Pulse in the access phase of a COMMIT write
    $display("commit pulse: CTRL = 0x22 and SCALE = 0x0C, then a pulse with a COMMIT write");
    env.apb.write(12'h008, 32'h0000_0022);
    env.apb.write(12'h00C, 32'h0000_000C);
    pulse_with_commit_write();
    repeat (4) @(posedge vif.clk);
    top.expect_reg(12'h018, 32'h1, "pulse with a write: COMMIT after the pulse");
    top.expect_reg(12'h020, 32'h0000_0013, "pulse with a write: ACT_CTRL before the frame");
    commit_frame(32'h0000_0022, "pulse with a write");
    top.expect_reg(12'h024, 32'h0000_000C, "pulse with a write: ACT_SCALE after the frame");

    // Pulse with the shadow set equal to the active one
    $display("commit pulse: a pulse with nothing to commit");
    repeat (4) @(posedge vif.clk);
    pulse_commit(0);
    repeat (4) @(posedge vif.clk);
    top.expect_reg(12'h018, 32'h1, "nothing to commit: COMMIT after the pulse");
    top.expect_reg(12'h020, 32'h0000_0022, "nothing to commit: ACT_CTRL before the frame");
    commit_frame(32'h0000_0022, "nothing to commit");
    top.expect_reg(12'h024, 32'h0000_000C, "nothing to commit: ACT_SCALE after the frame");

    // Leave no commit behind for a second frame
    commit_frame(32'h0000_0022, "frame after the commits");
  endtask
endclass
