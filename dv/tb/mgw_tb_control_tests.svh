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

  // Tests of this class
  function bit holds(string name);
    case (name)
      "irq_sources", "scale_saturation": return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "irq_sources": test_irq_sources();
      "scale_saturation": test_scale_saturation();
      default: $fatal(1, "tb: unknown test %s", name);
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

  // Store a strong LLR whose scaled magnitude lands exactly on the saturation limit
  task test_scale_saturation();
    // Each scale times its magnitude is 120, so the rounded sum is exactly 8.0
    int scales[4] = '{8'h08, 8'h0C, 8'h14, 8'h28};
    int magnitudes[4] = '{15, 10, 6, 3};
    env.watchdog = 60000;
    if (hard) $fatal(1, "scale saturation: the test needs the soft build");

    foreach (scales[s]) begin
      int              positions[5];
      int              row = $urandom_range(238, 0);
      mgw_frame        frame = new();
      mgw_cfg          cfg = new();
      longint unsigned delta[16];
      int              stored = mgw_model_store_llr(magnitudes[s], scales[s]);

      if (stored != 7)
        $fatal(1, "scale saturation: model stores %0d at scale 0x%02h as %0d, expected 7",
               magnitudes[s], scales[s], stored);
      top.weight_six_in_info(positions);

      // Weaken four positions of a weight-6 codeword, so that the row decoder must flip two strong ones
      frame.label = "saturation limit";
      foreach (frame.code[i]) frame.code[i] = 0;
      foreach (frame.llr[i]) frame.llr[i] = byte'(magnitudes[s]);
      for (int i = 0; i < 4; i++) frame.set_llr(row, positions[i], -1);

      cfg.scale = scales[s];
      cfg.window = 1;
      cfg.iters = 1;
      cfg.early = 0;
      cfg.t = '{6, 6, 6, 6};
      cfg.normalise();
      if (cfg.scale != scales[s]) $fatal(1, "scale saturation: scale 0x%02h was reduced", scales[s]);
      top.set_cfg(cfg);
      env.baseline();
      env.src.send(frame);
      env.drain();
      env.check_accounting(delta);
      $display("scale saturation: scale 0x%02h, LLR %0d, row %0d, VETO_ITER1 rose by %0d, model %0d",
               scales[s], magnitudes[s], row, delta[CNT_VETO_ITER],
               env.results[0].expected.res[RES_VETO_ITER]);
      if (env.results.size() != 1 || env.frames_missing != 0)
        $fatal(1, "scale saturation: %0d frames out, %0d missing", env.results.size(),
               env.frames_missing);
      if (env.results[0].expected.res[RES_VETO_ITER] == 0)
        $fatal(1, "scale saturation: the model vetoed nothing at scale 0x%02h", scales[s]);
    end
  endtask
endclass
