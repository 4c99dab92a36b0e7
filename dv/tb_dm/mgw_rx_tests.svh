// System tests of mgw_rx

`include "mgw_rx_model.svh"
`include "mgw_rx_cfg.svh"
`include "mgw_rx_apb.svh"
`include "mgw_rx_source.svh"
`include "mgw_rx_check.svh"

typedef class mgw_dm_env;
typedef class mgw_rx_sc_tests;

class mgw_rx_tests;
  virtual mgw_dm_tb_if vif;
  bit                  hard;
  string               name;
  mgw_rx_source        src;
  mgw_rx_checker       chk;
  mgw_rx_apb           apb;
  mgw_dm_env           env;

  // Es/N0 of the loop in hundredths of a dB, by format and build, with a pre-FEC bit error
  // rate near 0.0016
  int                  snr_cdb[2][2] = '{'{1700, 1700}, '{1600, 1600}};

  function new(virtual mgw_dm_tb_if vif, bit hard, string name);
    this.vif  = vif;
    this.hard = hard;
    this.name = name;
    src       = new(vif);
    chk       = new(vif, hard, src);
    apb       = new(vif);
  endfunction

  // Run one rx_ test on the started environment, taken is low for a name that is not ours
  static task run(mgw_dm_env env, string name, output bit taken);
    mgw_rx_tests tests;
    taken = 1'b1;
    case (name)
      "rx_loop", "rx_sys_commit", "rx_commit_every_group", "rx_regs", "rx_resets",
      "rx_line_rate", "rx_dec_writes", "rx_presetn_sof", "rx_gaps_few", "rx_gaps_many",
      "rx_info_stall", "rx_resync_line", "rx_mode6_rate", "rx_mode_commit",
      "rx_mode_commit_stall", "rx_info_drops": ;
      default: begin
        mgw_rx_sc_tests::run_sc(env, name, taken);
        return;
      end
    endcase
    tests = new(env.vif, env.hard, name);
    tests.env = env;
    tests.start();
    case (name)
      "rx_loop":               tests.test_loop();
      "rx_sys_commit":         tests.test_sys_commit();
      "rx_commit_every_group": tests.test_commit_every_group();
      "rx_regs":               tests.test_regs();
      "rx_resets":             tests.test_resets();
      "rx_line_rate":          tests.test_line_rate();
      "rx_dec_writes":         tests.test_dec_writes();
      "rx_presetn_sof":        tests.test_presetn_sof();
      "rx_gaps_few":           tests.test_gaps(0);
      "rx_gaps_many":          tests.test_gaps(1);
      "rx_info_stall":         tests.test_info_stall();
      "rx_resync_line":        tests.test_resync_line();
      "rx_mode6_rate":         tests.test_mode6_rate();
      "rx_mode_commit":        tests.test_mode_commit(0);
      "rx_mode_commit_stall":  tests.test_mode_commit(1);
      "rx_info_drops":         tests.test_info_drops();
      default: ;
    endcase
    $display("%s: %s", name, tests.chk.summary());
  endtask

  // Take the streams over from the environment and start the monitors
  task start();
    env.src.drive = 0;
    apb.bus_lock = env.apb.bus_lock;
    chk.verbose = env.verbose;
    src.idle();
    vif.info_tready <= 1'b1;
    fork
      src.monitor();
      chk.monitor();
    join_none
    @(posedge vif.clk);

    // Count the slots from the release of rst_n in the checker's cycles
    @(negedge vif.clk);
    chk.c0 = env.rst_n_release + 1 - (env.cyc - chk.cyc);
    $display("%s: %s build", name, hard ? "hard" : "soft");
  endtask

  // Drive the output at random, ready in ready_percent of cycles
  function void drop_sink(int ready_percent);
    chk.sink_on = 1;
    chk.sink_ready_percent = ready_percent;
    src.info_drive = 0;
  endfunction

  function void set_watchdog(longint cycles);
    chk.watchdog = cycles;
    env.watchdog = env.cyc + cycles + 1000;
  endfunction

  // Write a model format to the demapper's shadow registers
  task write_table(int format, int seed);
    mgw_dm_dpi_format(RX_SLOT_WRITE, format, seed);
    apb.write_ok(13'h1008, mgw_dm_dpi_get_shift(RX_SLOT_WRITE));
    for (int d = 0; d < 4; d++)
      for (int h = 0; h < 2; h++) begin
        bit [31:0] word = 0;
        for (int k = 0; k < 4; k++) word[8*k+:6] = mgw_dm_dpi_get_mag(RX_SLOT_WRITE, d, 4 * h + k);
        apb.write_ok(13'h1040 + 13'(8 * d + 4 * h), word);
      end
    for (int i = 0; i < 64; i++)
      apb.write_ok(13'h1100 + 13'(4 * i), mgw_dm_dpi_get_point(RX_SLOT_WRITE, i));
  endtask

  task write_dec(mgw_rx_dec_cfg cfg);
    apb.write_ok(13'h0008, cfg.ctrl_word());
    apb.write_ok(13'h000C, cfg.scale_word());
    apb.write_ok(13'h0010, cfg.weights_word());
    apb.write_ok(13'h0014, cfg.thresh_word());
    apb.write_ok(13'h001C, cfg.iter56_word());
  endtask

  // Request a commit, bit 1 asks for a system commit
  task commit(bit [1:0] request);
    apb.write_ok(13'h100C, {30'd0, request});
  endtask

  // Poll until both commits are applied, giving up after limit cycles
  task wait_applied(int limit, output bit applied);
    bit [31:0] data;
    longint    start = chk.cyc;
    applied = 0;
    do begin
      apb.read(13'h100C, data);
    end while (data[1:0] != 0 && chk.cyc - start < limit);
    if (data[1:0] != 0) return;
    repeat (4) @(posedge vif.clk);
    do begin
      apb.read(13'h0018, data);
    end while (data[0] && chk.cyc - start < limit);
    applied = !data[0];
  endtask

  function mgw_rx_tx_plan plan(int format, int seed, int snr, bit mark = 1);
    mgw_rx_tx_plan result = new();
    result.format = format;
    result.format_seed = seed;
    result.snr_cdb = snr;
    result.mark = mark;
    return result;
  endfunction

  task wait_out();
    chk.drain();
    if (chk.frames_missing != 0) $fatal(1, "%s: %0d frames did not leave", name, chk.frames_missing);
  endtask

  function string dec_counter_text(longint unsigned counters[`MGW_COUNTERS]);
    return $sformatf("frames in %0d, drop_sof %0d, drop_decode %0d, framing %0d, out %0d",
                     counters[0], counters[1], counters[2], counters[3], counters[4]);
  endfunction

  // Counter changes between two snapshots
  function void counter_delta(longint unsigned first_counts[`MGW_COUNTERS],
                              longint unsigned after[`MGW_COUNTERS],
                              output longint unsigned delta[`MGW_COUNTERS]);
    foreach (delta[i]) delta[i] = after[i] - first_counts[i];
  endfunction

  // Loop through encoder, channel, demapper and decoder at high SNR. The beats of a group are
  // offered at the line rate or faster, because a frame's LLRs span 85.3 symbol beats and the
  // decoder aborts a frame that takes more than 143 cycles. Stalls of the coded output only
  // delay whole groups.
  task test_loop();
    int            groups = 4;
    int            formats[2] = '{RX_FORMAT_8QAM, RX_FORMAT_RING};
    mgw_rx_dec_cfg cfg = new();
    chk.check_sent = 1;
    set_watchdog(80000);
    src.enc_ready_percent = 70;
    fork
      src.encode(3 * groups * 2);
    join_none
    for (int k = 0; k < 2; k++) begin
      int snr = snr_cdb[formats[k]][hard];
      $display("%s: format %0d at Es/N0 %0d.%02d dB", name, formats[k], snr / 100, snr % 100);
      for (int g = 0; g < groups; g++) src.plans[k*groups+g] = plan(formats[k], 0, snr);
      write_table(formats[k], 0);

      // Leave the reset configuration, so that a lost system commit shows in the status word
      cfg.iters = 3 + k;
      cfg.early = k;
      cfg.scale = k == 0 ? 'h0A : 'h0C;
      write_dec(cfg);
      commit(2'b10);
      src.pace = k == 0 ? RX_PACE_FULL : RX_PACE_LINE;
      src.send(groups);
      wait_out();
    end
    if (chk.frames_checked != 6 * groups || chk.frames_clean != chk.frames_checked)
      $fatal(1, "%s: %0d frames checked, %0d equal to the source, expected %0d", name,
             chk.frames_checked, chk.frames_clean, 6 * groups);
    if (chk.commits_applied != 2) $fatal(1, "%s: %0d commits applied", name, chk.commits_applied);
    if (src.enc_stalls == 0) $fatal(1, "%s: the encoder output was never stalled", name);
    $display("%s: encoder output stalled in %0d cycles", name, src.enc_stalls);
  endtask

  // Commit tables and decoder settings at random times while groups flow
  task test_sys_commit();
    int            groups = 12;
    bit            done = 0;
    int            requests = 0;
    int            plain = 0;
    int            merged = 0;
    mgw_rx_dec_cfg cfg = new();
    mgw_rx_dec_cfg active = new();
    set_watchdog(80000);
    src.default_plan = plan(RX_FORMAT_8QAM, 0, 1500);
    write_table(RX_FORMAT_8QAM, 0);
    commit(2'b01);
    src.pace = RX_PACE_LINE;
    fork
      src.encode(3 * (groups + 7));
      begin
        src.send(groups);
        done = 1;
      end
      while (!done) begin
        bit [1:0] request;
        bit       applied;
        int       format = $urandom_range(2, 0);
        int       iters = cfg.iters;
        repeat ($urandom_range(500, 0)) @(posedge vif.clk);
        if (done) break;

        // Change the iteration count so that the status word shows the commit
        cfg.randomize_fields($urandom_range(3, 0) == 0);
        while (cfg.iters == iters) cfg.iters = $urandom_range(4, 1);
        request = $urandom_range(3, 0) == 0 ? 2'b01 : ($urandom_range(1, 0) ? 2'b10 : 2'b11);
        write_table(format, $urandom);
        write_dec(cfg);
        commit(request);

        // Merge a second request now and then, which keeps a system commit a system commit
        if ($urandom_range(3, 0) == 0) begin
          bit [1:0] second = $urandom_range(1, 0) ? 2'b01 : 2'b10;
          commit(second);
          request |= second;
          merged++;
        end
        requests++;
        if (!request[1]) plain++;
        $display("[%0d] %s: commit %0d (%s) with format %0d, %s", chk.cyc, name, requests,
                 request[1] ? "system" : "demapper only", format, cfg.text());
        wait_applied(4000, applied);
        if (!applied) begin
          if (!done) $fatal(1, "%s: commit %0d not applied while groups flow", name, requests);
          break;
        end
        if (request[1]) active = cfg.copy();
        apb.read_expect(13'h0020, active.ctrl_word(), "ACT_CTRL");
        apb.read_expect(13'h0028, active.weights_word(), "ACT_WEIGHTS");
      end
    join

    // Land system commits a cycle after, in the same cycle as and a cycle before a group start.
    // The group starts in the cycle after its first beat is accepted, and the write lands at the
    // third edge.
    if (chk.dm_pending) src.send(1);
    for (int offset = 0; offset < 3; offset++) begin
      int        applied_before = chk.commits_applied;
      int        iters = cfg.iters;
      int        start_edge;
      int        write_edge;
      bit [31:0] unused;
      cfg.randomize_fields(0);
      while (cfg.iters == iters) cfg.iters = $urandom_range(4, 1);
      write_table(RX_FORMAT_RANDOM, $urandom);
      write_dec(cfg);
      while (src.coded.size() < 3) @(posedge vif.clk);
      repeat (64) @(posedge vif.clk);
      src.pace = RX_PACE_FULL;
      fork
        begin
          start_edge = -1;
          write_edge = -1;
          for (int edge_index = 1; edge_index <= 8; edge_index++) begin
            @(posedge vif.clk);
            if (start_edge < 0 && vif.sym_tvalid && vif.sym_tready) start_edge = edge_index;
            if (write_edge < 0 && vif.psel && vif.penable && vif.pready) write_edge = edge_index;
          end
        end
        begin
          apb.bus_lock.get();
          @(posedge vif.clk);
          apb.transfer(1'b1, 13'h100C, 32'd2, 4'hF, unused, apb.last_error);
          apb.bus_lock.put();
        end
        begin
          repeat (offset) @(posedge vif.clk);
          src.send(1);
        end
      join
      if (start_edge != 1 + offset || write_edge != 3)
        $fatal(1, "%s: first beat at edge %0d and commit write at edge %0d, meant %0d and 3", name,
               start_edge, write_edge, 1 + offset);
      if (chk.commits_applied - applied_before != (offset == 2))
        $fatal(1, "%s: commit %0s the group start applied at it", name,
               offset == 2 ? "before" : (offset == 1 ? "with" : "after"));
      src.send(1);
      if (chk.commits_applied - applied_before != 1)
        $fatal(1, "%s: timed commit %0d not applied by the next group start", name, offset);
      $display("[%0d] %s: system commit %0s a group start applied at the %0s group", chk.cyc,
               name, offset == 2 ? "before" : (offset == 1 ? "with" : "after"),
               offset == 2 ? "same" : "next");
    end
    wait_out();
    if (chk.sys_commits_applied < 3)
      $fatal(1, "%s: only %0d system commits applied", name, chk.sys_commits_applied);
    if (chk.frames_checked != 3 * chk.groups_demapped)
      $fatal(1, "%s: %0d frames checked from %0d groups", name, chk.frames_checked,
             chk.groups_demapped);
    $display("%s: %0d requests, %0d for the demapper only, %0d merged with a second write", name,
             requests, plain, merged);
    foreach (chk.halves_seen[h]) $display("%s: %0d frames ran %0d halves", name, chk.halves_seen[h], h);
  endtask

  // Write a new random table for every group, started with or without a mark
  task test_commit_every_group();
    int groups = 10;
    set_watchdog(60000);
    write_table(RX_FORMAT_RANDOM, 1000);
    commit(2'b01);
    src.plans[0] = plan(RX_FORMAT_RANDOM, 1000, snr_cdb[RX_FORMAT_8QAM][hard]);
    src.pace = RX_PACE_LINE;
    fork
      src.encode(3 * groups);
      src.send(groups);
      for (int g = 1; g < groups; g++) begin
        mgw_rx_dec_cfg cfg = new();
        bit [1:0]      request = $urandom_range(1, 0) ? 2'b10 : 2'b01;
        int            seed = 1000 + g;
        while (chk.groups_started < g) @(posedge vif.clk);
        src.plans[g] = plan(RX_FORMAT_RANDOM, seed, snr_cdb[RX_FORMAT_8QAM][hard], $urandom_range(1, 0));
        write_table(RX_FORMAT_RANDOM, seed);
        if (request[1]) begin
          cfg.randomize_fields();
          write_dec(cfg);
        end
        commit(request);
        if (chk.groups_started != g)
          $fatal(1, "%s: table of group %0d written too late", name, g);
      end
    join
    wait_out();
    if (chk.commits_applied != groups)
      $fatal(1, "%s: %0d commits applied over %0d groups", name, chk.commits_applied, groups);
    for (int g = 1; g < groups; g++)
      if (chk.group_table[g] != chk.group_table[g-1] + 1)
        $fatal(1, "%s: group %0d did not take a new table", name, g);
    if (chk.frames_checked != 3 * groups)
      $fatal(1, "%s: %0d frames checked", name, chk.frames_checked);
  endtask

  // Address decode of both windows and the shared interrupt
  task test_regs();
    bit [31:0]  data;
    bit [12:0]  unmapped[] = '{13'h0104, 13'h0108, 13'h01FC, 13'h0FFC, 13'h0002, 13'h001E,
                               13'h101C, 13'h1060, 13'h10FC, 13'h1200, 13'h1FFC, 13'h1101,
                               13'h1007, 13'h1041, 13'h0808, 13'h1808, 13'h1500, 13'h1900};
    bit [12:0]  mapped[] = '{13'h0000, 13'h0018, 13'h001C, 13'h003C, 13'h00CC, 13'h00D0,
                             13'h00E8, 13'h00EC, 13'h00F0, 13'h00FC, 13'h0100, 13'h1000,
                             13'h100C, 13'h1018, 13'h103C,
                             13'h1040, 13'h105C, 13'h1100, 13'h11FC};
    set_watchdog(30000);

    // Read identifiers and reset values
    apb.read_expect(13'h0000, 32'h4D475746, "ID");
    apb.read_expect(13'h0004, {16'h0003, 3'd0, 5'd16, 7'd0, hard}, "BUILD");
    apb.read_expect(13'h1000, 32'h4D47444D, "DM_ID");
    apb.read_expect(13'h1004, {16'h0002, 15'd0, hard}, "DM_BUILD");
    apb.read_expect(13'h0008, 32'h00000144, "CTRL");
    apb.read_expect(13'h001C, 32'h0D0C0808, "ITER56");
    apb.read_expect(13'h003C, 32'h0D0C0808, "ACT_ITER56");
    apb.read_expect(13'h1008, 32'h00000000, "DM_CTRL");
    apb.read_expect(13'h100C, 32'h00000000, "DM_COMMIT");
    $display("%s: identifiers and reset values read", name);

    // Keep the windows apart
    apb.write_ok(13'h0008, 32'h00000003);
    apb.read_expect(13'h1008, 32'h00000000, "DM_CTRL after a CTRL write");
    apb.write_ok(13'h1008, 32'h00000005);
    apb.read_expect(13'h0008, 32'h00000003, "CTRL after a DM_CTRL write");
    apb.read_expect(13'h1008, 32'h00000005, "DM_CTRL");
    apb.write_ok(13'h1040, 32'h3F3F3F3F);
    apb.read_expect(13'h1040, 32'h38383838, "DM_MAG(0,0)");
    apb.write_ok(13'h1100, 32'h0000A5C3);
    apb.read_expect(13'h1100, 32'h0000A5C3, "DM_POINT(0)");
    apb.write(13'h0008, 32'hFFFFFF02, 4'b0001);
    apb.read_expect(13'h0008, 32'h00000002, "CTRL after a write of byte 0");
    apb.write(13'h1104, 32'hFFFFFFFF, 4'b0010);
    apb.read_expect(13'h1104, 32'h0000FF00, "DM_POINT(1) after a write of byte 1");
    apb.write_ok(13'h0008, 32'h00000003);
    $display("%s: windows decoded apart", name);

    // Clamp the iterations and window to the mode bit written with them
    apb.write_ok(13'h0008, 32'h000000F7);
    apb.read_expect(13'h0008, 32'h000000E6, "CTRL after 0xF7, six-iteration mode");
    apb.write(13'h0008, 32'h00000100, 4'b0010);
    apb.read_expect(13'h0008, 32'h000001E6, "CTRL after a write of byte 1");
    apb.write_ok(13'h0008, 32'h00000066);
    apb.read_expect(13'h0008, 32'h00000044, "CTRL after 0x66, four-iteration mode");
    apb.write_ok(13'h0008, 32'h00000080);
    apb.read_expect(13'h0008, 32'h00000081, "CTRL after 0x80");
    apb.write_ok(13'h0008, 32'h000000FF);
    apb.read_expect(13'h0008, 32'h0000004C, "CTRL after 0xFF, staircase mode");
    apb.write_ok(13'h001C, 32'hFFFFFFFF);
    apb.read_expect(13'h001C, 32'h3F3F1C1C, "ITER56 after 0xFFFFFFFF");
    apb.read_expect(13'h003C, 32'h0D0C0808, "ACT_ITER56 before a commit");
    apb.write_ok(13'h003C, 32'h00000000);
    apb.read_expect(13'h003C, 32'h0D0C0808, "ACT_ITER56 after a write");
    apb.write_ok(13'h001C, 32'h0D0C0808);
    apb.write_ok(13'h0008, 32'h00000003);
    $display("%s: CTRL clamped by its mode bits, ITER56 reduced", name);

    // Raise pslverr outside the registers only
    foreach (unmapped[i]) begin
      apb.write(unmapped[i], 32'hFFFFFFFF);
      if (!apb.last_error) $fatal(1, "%s: write to 0x%04h without pslverr", name, unmapped[i]);
      apb.read(unmapped[i], data);
      if (!apb.last_error || data !== 0)
        $fatal(1, "%s: read of 0x%04h gave 0x%08h, pslverr %b", name, unmapped[i], data,
               apb.last_error);
    end
    foreach (mapped[i]) begin
      apb.read(mapped[i], data);
      if (apb.last_error) $fatal(1, "%s: read of 0x%04h raised pslverr", name, mapped[i]);
    end
    apb.read_expect(13'h0008, 32'h00000003, "CTRL after unmapped writes");
    apb.read_expect(13'h1008, 32'h00000005, "DM_CTRL after unmapped writes");
    apb.read_expect(13'h1100, 32'h0000A5C3, "DM_POINT(0) after unmapped writes");
    $display("%s: pslverr on %0d unmapped addresses, none on %0d mapped ones", name,
             unmapped.size(), mapped.size());

    // Raise the decoder interrupt alone with an encoder framing error
    if (vif.irq !== 1'b0) $fatal(1, "%s: irq high after reset", name);
    apb.write_ok(13'h0034, 32'h00000010);
    send_short_enc_frame();
    repeat (8) @(posedge vif.clk);
    apb.read_expect(13'h0030, 32'h00000010, "IRQ_STATUS");
    apb.read_expect(13'h1010, 32'h00000000, "DM_IRQ_STATUS");
    check_irq(1, "decoder interrupt alone");
    apb.write_ok(13'h0030, 32'h00000010);
    check_irq(0, "decoder interrupt cleared");

    // Raise the demapper interrupt alone with a discarded group
    src.default_plan = plan(RX_FORMAT_8QAM, 0, 3000);
    fork
      src.encode(3);
    join_none
    src.pace = RX_PACE_FULL;
    src.send(1);
    repeat (8) @(posedge vif.clk);
    apb.read_expect(13'h1010, 32'h00000002, "DM_IRQ_STATUS after a discarded group");
    check_irq(0, "demapper status without enable");
    apb.write_ok(13'h1014, 32'h00000002);
    check_irq(1, "demapper interrupt alone");

    // Hold both, then clear one at a time
    apb.write_ok(13'h0034, 32'h00000010);
    send_short_enc_frame();
    repeat (8) @(posedge vif.clk);
    check_irq(1, "both interrupts");
    apb.write_ok(13'h1010, 32'h00000002);
    check_irq(1, "decoder interrupt after the demapper's is cleared");
    apb.read_expect(13'h1010, 32'h00000000, "DM_IRQ_STATUS after clearing");
    apb.write_ok(13'h0030, 32'h00000010);
    check_irq(0, "both interrupts cleared");
    $display("%s: irq follows either interrupt", name);

    // Check the commit bits across the window
    commit(2'b10);
    apb.read_expect(13'h100C, 32'h00000003, "DM_COMMIT with a system commit pending");
    apb.read_expect(13'h0018, 32'h00000000, "COMMIT before the group start");
    if (chk.frames_expected != 0 || chk.groups_discarded != 1)
      $fatal(1, "%s: %0d frames expected, %0d groups discarded", name, chk.frames_expected,
             chk.groups_discarded);
  endtask

  task check_irq(bit expected, string what);
    repeat (2) @(posedge vif.clk);
    if (vif.irq !== expected) $fatal(1, "%s: irq is %b with %s", name, vif.irq, what);
  endtask

  // Send an encoder frame with tlast on beat 4, a framing error
  task send_short_enc_frame();
    src.encode_frame(4, 0);
    repeat (300) @(posedge vif.clk);
  endtask

  // Datapath and APB-side resets in mid-group
  task test_resets();
    int              groups = 9;
    mgw_rx_dec_cfg   cfg = new();
    mgw_rx_dec_cfg   second = new();
    longint unsigned counters[`MGW_COUNTERS];
    int              demapped_before;
    int              discarded_before;
    int              checked_before;
    set_watchdog(60000);
    chk.check_sent = 1;
    cfg.iters = 2;
    cfg.early = 0;
    cfg.scale = 'h0A;
    second.iters = 3;
    second.early = 0;
    second.scale = 'h0C;
    write_table(RX_FORMAT_8QAM, 0);
    write_dec(cfg);
    commit(2'b10);
    // Raise the SNR, because two iterations with this scale leave about one frame in 30 wrong
    // at the loop's SNR
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard] + 150);
    for (int g = 3; g < groups; g++)
      src.plans[g] = plan(RX_FORMAT_RING, 0, snr_cdb[RX_FORMAT_RING][hard] + 150);
    src.pace = RX_PACE_FULL;

    // Encode first, because rst_n also resets the encoder
    src.encode(3 * groups);
    fork
      src.send(groups);
      begin
        bit [31:0] data;
        longint    release_cycle;

        // Leave a system commit pending across rst_n in the middle of group 2
        while (!(chk.groups_started == 3 && chk.beat >= 4)) @(posedge vif.clk);
        write_table(RX_FORMAT_RING, 0);
        write_dec(second);
        commit(2'b10);
        while (!(chk.groups_started == 3 && chk.beat >= 200)) @(posedge vif.clk);
        if (chk.groups_started != 3 || !chk.dm_pending)
          $fatal(1, "%s: commit not pending in group 2 before rst_n", name);
        $display("[%0d] %s: rst_n low at beat %0d of group 2, system commit pending", chk.cyc, name,
                 chk.beat);
        vif.rst_n <= 1'b0;
        repeat (5) @(posedge vif.clk);
        vif.rst_n <= 1'b1;
        apb.bus_lock.get();
        apb.transfer(1'b0, 13'h100C, 0, 0, data, apb.last_error);
        apb.bus_lock.put();
        if (apb.last_wait != 0 || data !== 32'h7)
          $fatal(1, "%s: DM_COMMIT after rst_n reads 0x%08h after %0d wait cycles", name, data,
                 apb.last_wait);
        if (src.first_after_reset_taken != 1 || src.first_after_reset_missed != 0)
          $fatal(1, "%s: marked beat in the first cycle after rst_n not taken", name);
        $display("[%0d] %s: access and marked beat taken in the first cycle after rst_n", chk.cyc,
                 name);

        // Pulse presetn in the middle of group 5, away from the frame starts
        while (!(chk.groups_started == 6 && chk.beat >= 125)) @(posedge vif.clk);
        $display("[%0d] %s: presetn low at beat %0d of group 5", chk.cyc, name, chk.beat);
        fork
          begin
            vif.presetn <= 1'b0;
            repeat (6) @(posedge vif.clk);
            vif.presetn <= 1'b1;
            @(posedge vif.clk);
            release_cycle = chk.cyc;
            demapped_before  = chk.groups_demapped;
            discarded_before = chk.groups_discarded;
            if (vif.sym_tvalid !== 1'b1)
              $fatal(1, "%s: no symbol beat in the first cycle after presetn", name);
          end
          begin
            repeat (4) @(posedge vif.clk);
            apb.bus_lock.get();
            apb.transfer(1'b0, 13'h100C, 0, 0, data, apb.last_error);
            apb.bus_lock.put();
          end
        join
        if (chk.cyc != release_cycle + 1 || data !== 0)
          $fatal(1, "%s: access across presetn ended %0d cycles after release with 0x%08h", name,
                 chk.cyc - release_cycle, data);
        apb.read_expect(13'h0008, 32'h00000144, "CTRL after presetn");
        $display("[%0d] %s: access across presetn ended in the first cycle after release", chk.cyc,
                 name);

        // Recover with a new commit once a group has been discarded
        while (chk.groups_started < 7) @(posedge vif.clk);
        checked_before = chk.frames_checked;
        write_table(RX_FORMAT_RING, 0);
        write_dec(second);
        commit(2'b10);
      end
    join
    wait_out();

    // Compare the demapper's counters with the groups seen since presetn
    apb.read_counters(1, counters);
    if (counters[0] != chk.groups_demapped - demapped_before || counters[1] != 0 ||
        counters[2] != chk.groups_discarded - discarded_before)
      $fatal(1, "%s: GROUPS %0d RESYNCS %0d DISCARDED %0d after presetn, expected %0d, 0, %0d", name,
             counters[0], counters[1], counters[2], chk.groups_demapped - demapped_before,
             chk.groups_discarded - discarded_before);
    if (chk.groups_discarded < 1 || chk.frames_checked - checked_before < 3)
      $fatal(1, "%s: %0d groups discarded, %0d frames after recovery", name, chk.groups_discarded,
             chk.frames_checked - checked_before);
    if (chk.frames_flushed > 6) $fatal(1, "%s: %0d frames lost to rst_n", name, chk.frames_flushed);
    $display("%s: %0d frames lost to rst_n, %0d frames checked after recovery", name,
             chk.frames_flushed, chk.frames_checked - checked_before);
  endtask

  // Symbol beats at the line rate with four iterations
  task test_line_rate();
    int              groups = 22;
    mgw_rx_dec_cfg   cfg = new();
    longint unsigned initial_counts[`MGW_COUNTERS];
    longint unsigned after[`MGW_COUNTERS];
    longint unsigned dm[`MGW_COUNTERS];
    longint          start;
    set_watchdog(60000);
    chk.check_sent = 1;
    cfg.iters = 4;
    cfg.early = 0;
    write_table(RX_FORMAT_8QAM, 0);
    write_dec(cfg);
    commit(2'b10);
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard]);

    // Leave every third group unmarked, to start at the flywheel position
    for (int g = 2; g < groups; g += 3)
      src.plans[g] = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard], 0);
    apb.read_counters(0, initial_counts);
    fork
      src.encode(3 * groups);
    join_none
    while (src.coded.size() < 6) @(posedge vif.clk);
    src.pace = RX_PACE_LINE;
    start = chk.cyc;
    src.send(groups);
    $display("[%0d] %s: %0d groups in %0d cycles, ready low in %0d cycles, %0d beats left out",
             chk.cyc, name, groups, chk.cyc - start, src.sym_ready_low_count, src.pattern_misses);
    wait_out();
    apb.read_counters(0, after);
    apb.read_counters(1, dm);
    $display("%s: decoder counters %s", name, dec_counter_text(after));
    $display("%s: demapper counters groups %0d, resyncs %0d, discarded %0d", name, dm[0], dm[1],
             dm[2]);
    if (src.sym_ready_low_count != 0)
      $fatal(1, "%s: s_axis_sym_tready low in %0d cycles", name, src.sym_ready_low_count);
    if (src.pattern_misses != 0)
      $fatal(1, "%s: the source left out %0d beats of the pattern", name, src.pattern_misses);
    if (after[0] - initial_counts[0] != 3 * groups || after[4] - initial_counts[4] != 3 * groups ||
        after[1] != initial_counts[1] || after[2] != initial_counts[2] || after[3] != initial_counts[3])
      $fatal(1, "%s: frames dropped or aborted: %s", name, dec_counter_text(after));
    if (dm[0] != groups || dm[1] != 0 || dm[2] != 0)
      $fatal(1, "%s: demapper counted %0d groups, %0d resyncs, %0d discarded", name, dm[0], dm[1],
             dm[2]);
    if (chk.flywheel_starts != groups / 3)
      $fatal(1, "%s: %0d unmarked group starts, sent %0d", name, chk.flywheel_starts, groups / 3);
    if (chk.frames_checked != 3 * groups || chk.halves_seen[8] != 3 * groups)
      $fatal(1, "%s: %0d frames checked, %0d with eight halves", name, chk.frames_checked,
             chk.halves_seen.exists(8) ? chk.halves_seen[8] : 0);
  endtask
  // Wait for a start of frame due at least lead cycles ahead and give its edge, or -1 at the end
  task next_sof(int lead, ref bit done, output longint due);
    due = -1;
    while (!done) begin
      @(negedge vif.clk);
      foreach (chk.sof_q[i])
        if (chk.sof_q[i].sof_first - chk.cyc >= lead && chk.sof_q[i].sof_first == chk.sof_q[i].sof_last) begin
          due = chk.sof_q[i].sof_first;
          return;
        end
    end
  endtask

  // Run one write so that it lands at edge target, called between edges before target - 1
  task write_at(longint target, bit [12:0] address, bit [31:0] data);
    bit [31:0] unused;
    apb.bus_lock.get();
    @(negedge vif.clk);
    while (chk.cyc < target - 2) @(negedge vif.clk);
    if (chk.cyc != target - 2) begin
      apb.bus_lock.put();
      $fatal(1, "%s: write for edge %0d started too late, at edge %0d", name, target, chk.cyc + 2);
    end
    apb.transfer(1'b1, address, data, 4'hF, unused, apb.last_error);
    apb.bus_lock.put();
    if (apb.last_error) $fatal(1, "%s: write to 0x%04h raised pslverr", name, address);
  endtask

  // A random decoder register write: CTRL, SCALE, WEIGHTS, THRESH or COMMIT
  function void random_dec_write(output bit [12:0] address, output bit [31:0] data);
    case ($urandom_range(9, 0))
      0, 1, 2: begin
        address = 13'h0008;
        data = {23'd0, 1'($urandom), 1'b0, 3'($urandom), 1'b0, 3'($urandom)};
      end
      3: begin
        address = 13'h000C;
        data = 32'($urandom_range(8'h40, 8'h04));
      end
      4, 5: begin
        address = 13'h0010;
        data = $urandom & 32'h0F0F0F0F;
      end
      6: begin
        address = 13'h0014;
        data = $urandom & 32'h0F0F0F0F;
      end
      default: begin
        address = 13'h0018;
        data = 32'd1;
      end
    endcase
  endfunction

  // Decoder settings written and committed at random edges, many of them next to a start of
  // frame, under line-rate traffic
  task test_dec_writes();
    int groups = 12;
    bit done = 0;
    int targeted = 0;
    int system = 0;
    set_watchdog(100000);
    src.default_plan = plan(RX_FORMAT_8QAM, 0, 1300);
    write_table(RX_FORMAT_8QAM, 0);
    commit(2'b01);
    src.pace = RX_PACE_LINE;
    fork
      src.encode(3 * groups);
      begin
        src.send(groups);
        done = 1;
      end
      while (!done) begin
        bit [12:0] address;
        bit [31:0] data;
        longint    due;
        int        choice = $urandom_range(9, 0);
        random_dec_write(address, data);
        if (choice < 4) begin

          // Change the iteration count without early stop, so that the status word shows which
          // frame the commit reached, and commit next to a start of frame
          int iters = chk.dec_shadow.iters % 4 + 1;
          next_sof(12, done, due);
          if (due < 0) break;
          apb.write_ok(13'h0008, {23'd0, 1'b0, 1'b0, 3'($urandom_range(4, 0)), 1'b0, 3'(iters)});
          write_at(due + $urandom_range(3, 0) - 2, 13'h0018, 32'd1);
          targeted++;
        end else if (choice < 7) begin
          int offset = $urandom_range(4, 0) - 2;
          next_sof(6, done, due);
          if (due < 0) break;
          write_at(due + offset, address, data);
          targeted++;
        end else begin
          repeat ($urandom_range(150, 0)) @(posedge vif.clk);
          if (done) break;
          if ($urandom_range(9, 0) == 0) begin
            commit(2'b10);
            system++;
          end else apb.write_ok(address, data);
        end
      end
    join
    wait_out();
    $display("%s: %0d writes timed to a start of frame, %0d system commits requested", name,
             targeted, system);
    if (chk.frames_checked != 3 * groups)
      $fatal(1, "%s: %0d frames checked, expected %0d", name, chk.frames_checked, 3 * groups);
    if (chk.dec_events_near_sof < 20 || chk.dec_commit_writes < 5)
      $fatal(1, "%s: %0d decoder events next to a start of frame and %0d commit writes", name,
             chk.dec_events_near_sof, chk.dec_commit_writes);
    foreach (chk.halves_seen[h]) $display("%s: %0d frames ran %0d halves", name, chk.halves_seen[h], h);
  endtask

  // presetn pulses next to starts of frame under line-rate traffic, each followed by a new
  // table and settings
  task test_presetn_sof();
    int            groups = 12;
    int            pulses = 0;
    bit            done = 0;
    mgw_rx_dec_cfg cfg = new();
    set_watchdog(100000);
    chk.check_sent = 1;
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard] + 150);
    cfg.iters = 3;
    cfg.early = 0;
    write_table(RX_FORMAT_8QAM, 0);
    write_dec(cfg);
    commit(2'b10);
    src.pace = RX_PACE_LINE;
    fork
      src.encode(3 * groups);
      begin
        src.send(groups);
        done = 1;
      end
      while (!done) begin
        longint due;
        int     offset = $urandom_range(4, 0) - 2;
        repeat ($urandom_range(900, 500)) @(posedge vif.clk);
        next_sof(6, done, due);
        if (due < 0) break;

        // Drive presetn low so that the edge due + offset samples it first
        apb.bus_lock.get();
        @(negedge vif.clk);
        while (chk.cyc < due + offset - 1) @(negedge vif.clk);
        vif.presetn <= 1'b0;
        repeat ($urandom_range(4, 1)) @(posedge vif.clk);
        vif.presetn <= 1'b1;
        apb.bus_lock.put();
        pulses++;

        // Bring the table and settings back, with a new iteration count
        repeat (2) @(posedge vif.clk);
        cfg.iters = cfg.iters % 3 + 2;
        write_table(RX_FORMAT_8QAM, 0);
        write_dec(cfg);
        commit(2'b10);
      end
    join
    wait_out();
    $display("%s: %0d presetn pulses, %0d of them within two cycles of a start of frame", name,
             pulses, chk.presetn_near_sof);
    if (pulses < 4 || chk.presetn_near_sof < pulses - 1)
      $fatal(1, "%s: %0d pulses, %0d next to a start of frame", name, pulses, chk.presetn_near_sof);
    if (chk.frames_checked < 3 * (groups - pulses) || chk.frames_clean != chk.frames_checked)
      $fatal(1, "%s: %0d frames checked, %0d equal to the source, from %0d groups demapped", name,
             chk.frames_checked, chk.frames_clean, chk.groups_demapped);
    foreach (chk.halves_seen[h]) $display("%s: %0d frames ran %0d halves", name, chk.halves_seen[h], h);
  endtask

  // Symbol beats left out inside frames. Few: 1 to 3 line-rate beats, or just more than the idle
  // allowance takes. At the line rate k pattern intervals take floor or ceil of 80k/49 cycles,
  // and a frame takes about one cycle less at the decoder than its symbol beats, which span 85
  // intervals in frame 0 and 84 in frames 1 and 2. Up to 2 beats in frame 0 and 3 in frames 1 and
  // 2 are surely kept, and from 4 and 5 surely aborted. With 3 and 4 the frame ends within a
  // cycle of the allowance, and the checker decides it from the demapper's beat timing. Many: 20
  // to 40 beats left out inside one frame of each group.
  task test_gaps(bit many);
    int              groups = 9;
    int              planned = 0;
    int              keep_limit[3] = '{2, 3, 3};
    int              abort_limit[3] = '{4, 5, 5};
    int              left_out[int];
    int              kept_by_count[int];
    int              expect_kept = 0;
    int              expect_aborted = 0;
    int              edge_kept = 0;
    int              edge_aborted = 0;
    longint unsigned start_counts[`MGW_COUNTERS];
    longint unsigned after[`MGW_COUNTERS];
    set_watchdog(80000);
    chk.check_sent = 1;
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard]);
    write_table(RX_FORMAT_8QAM, 0);
    commit(2'b01);

    // Place the gaps clear of the frame borders, split in two places now and then
    for (int g = 0; g < groups; g++) begin
      int first[3] = '{8, 94, 180};
      int last[3] = '{78, 162, 248};
      if (many) begin
        int f = g % 3;
        src.leave_out(g, $urandom_range(last[f], first[f]), $urandom_range(40, 20));
        left_out[3*g+f] = 40;
        planned++;
      end else begin
        for (int f = 0; f < 3; f++) begin
          int choice = (g + 2 * f) % 5;
          int beats = choice < 3 ? choice + 1 : (choice == 3 ? abort_limit[f] - 1 : abort_limit[f] + $urandom_range(1, 0));
          int middle = (first[f] + last[f]) / 2;
          if (beats > 1 && $urandom_range(1, 0)) begin
            src.leave_out(g, $urandom_range(middle - 2, first[f]), beats / 2);
            src.leave_out(g, $urandom_range(last[f], middle + 2), beats - beats / 2);
          end else src.leave_out(g, $urandom_range(last[f], first[f]), beats);
          left_out[3*g+f] = beats;
          if (beats <= keep_limit[f]) expect_kept++;
          else if (beats >= abort_limit[f]) expect_aborted++;
          planned++;
        end
      end
    end
    src.pace = RX_PACE_LINE;
    apb.read_counters(0, start_counts);
    fork
      src.encode(3 * groups);
    join_none
    src.send(groups);
    wait_out();
    apb.read_counters(0, after);
    $display("%s: %0d gaps, %0d beats left out, at the decoder the longest kept frame took %0d cycles and the shortest aborted one %0d",
             name, planned, src.beats_left_out, chk.longest_kept_span, chk.shortest_aborted_span);
    $display("%s: decoder counters %s", name, dec_counter_text(after));

    // Compare each frame's fate with the plan
    foreach (chk.sof_log[i]) begin
      mgw_rx_frame frame = chk.sof_log[i];
      int          beats = left_out[3*frame.group+frame.frame];
      bit          kept = !frame.aborted && !frame.dropped;
      bit          expected = many ? 0 : beats <= keep_limit[frame.frame];
      bit          at_edge = !many && beats > keep_limit[frame.frame] && beats < abort_limit[frame.frame];
      if (!left_out.exists(3 * frame.group + frame.frame)) continue;
      if (at_edge) begin
        edge_kept += kept;
        edge_aborted += !kept;
      end else if (kept != expected)
        $fatal(1, "%s: seq %0d (group %0d frame %0d) with %0d beats left out %s, expected %s", name,
               frame.seq, frame.group, frame.frame, beats, kept ? "kept" : "aborted",
               expected ? "kept" : "aborted");
      if (kept) kept_by_count[beats]++;
    end
    if (many) begin
      if (chk.aborted_by_gap != planned || chk.frames_checked != 3 * groups - planned)
        $fatal(1, "%s: %0d frames aborted by gaps and %0d checked, expected %0d and %0d", name,
               chk.aborted_by_gap, chk.frames_checked, planned, 3 * groups - planned);
    end else begin
      $display("%s: %0d frames at the edge of the allowance kept and %0d aborted", name, edge_kept,
               edge_aborted);
      expect_kept += edge_kept;
      expect_aborted += edge_aborted;
      for (int beats = 1; beats <= 3; beats++) begin
        $display("%s: %0d frames kept with %0d beats left out", name,
                 kept_by_count.exists(beats) ? kept_by_count[beats] : 0, beats);
        if (!kept_by_count.exists(beats))
          $fatal(1, "%s: no frame kept with %0d beats left out", name, beats);
      end
      if (chk.frames_checked != expect_kept || chk.aborted_by_gap != expect_aborted ||
          chk.frames_aborted != expect_aborted)
        $fatal(1, "%s: %0d frames checked and %0d aborted, expected %0d and %0d", name,
               chk.frames_checked, chk.frames_aborted, expect_kept, expect_aborted);
      if (chk.longest_kept_span < 142 || chk.shortest_aborted_span > 145)
        $fatal(1, "%s: the longest kept frame took %0d cycles and the shortest aborted one %0d, the gaps missed the allowance",
               name, chk.longest_kept_span, chk.shortest_aborted_span);
    end
    if (after[3] - start_counts[3] != chk.frames_aborted || after[4] - start_counts[4] != chk.frames_checked ||
        after[0] - start_counts[0] != chk.frames_checked || after[1] != start_counts[1] || after[2] != start_counts[2])
      $fatal(1, "%s: decoder counted %0d framing errors, %0d frames in and %0d out, expected %0d, %0d, %0d",
             name, after[3] - start_counts[3], after[0] - start_counts[0], after[4] - start_counts[4],
             chk.frames_aborted, chk.frames_checked, chk.frames_checked);
    if (chk.frames_clean != chk.frames_checked)
      $fatal(1, "%s: %0d of %0d frames equal to the source", name, chk.frames_clean, chk.frames_checked);
  endtask

  // Random backpressure on m_axis_info at the line rate, heavy enough in the middle groups that
  // egress falls behind. Frames are dropped at their start for want of a set and at decode start
  // while their set is still read, and every drop is predicted by sequence number.
  task test_info_drops();
    int              groups = 14;
    int              levels[3] = '{45, 60, 75};
    longint unsigned first_counts[`MGW_COUNTERS];
    longint unsigned after[`MGW_COUNTERS];
    longint unsigned delta[`MGW_COUNTERS];
    set_watchdog(120000);
    chk.check_sent = 1;
    drop_sink(100);
    chk.steer_reads = 1;
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard]);
    write_table(RX_FORMAT_8QAM, 0);
    commit(2'b01);
    src.pace = RX_PACE_LINE;
    apb.read_counters(0, first_counts);
    fork
      src.encode(3 * groups);
      src.send(groups);

      // Stall the output harder from group 2 and let it drain over the last three groups
      for (int g = 0; g < groups; g++) begin
        while (chk.groups_started <= g) @(posedge vif.clk);
        chk.sink_ready_percent = g >= 2 && g < groups - 3 ? levels[$urandom_range(2, 0)] : 100;
        $display("[%0d] %s: group %0d, output ready in %0d%% of cycles", chk.cyc, name, g,
                 chk.sink_ready_percent);
      end
    join
    wait_out();
    apb.read_counters(0, after);
    counter_delta(first_counts, after, delta);
    $display("%s: decoder counters %s", name, dec_counter_text(delta));
    $display("%s: %0d dropped for want of a set, %0d at decode start, %0d decode starts, beat %0d first valid two cycles before %0d slot starts and one cycle before %0d",
             name, chk.set_drops, chk.decode_drops, chk.decode_starts, chk.read_beat,
             chk.reads_free_at_edge, chk.reads_busy_at_edge);
    if (chk.reads_free_at_edge == 0 || chk.reads_busy_at_edge == 0)
      $fatal(1, "%s: the reads of a set never ended on both sides of a slot start's decision", name);
    if (chk.set_drops == 0 || chk.decode_drops == 0)
      $fatal(1, "%s: %0d drops at start of frame and %0d at decode start, expected some of each", name,
             chk.set_drops, chk.decode_drops);
    if (chk.frames_checked + chk.set_drops + chk.decode_drops != 3 * groups ||
        chk.frames_dropped != chk.set_drops + chk.decode_drops || chk.frames_checked != chk.frames_expected)
      $fatal(1, "%s: %0d frames checked, %0d expected, %0d passed over as dropped, of %0d sent", name,
             chk.frames_checked, chk.frames_expected, chk.frames_dropped, 3 * groups);
    if (delta[1] != chk.set_drops || delta[2] != chk.decode_drops || delta[3] != 0 ||
        delta[0] != chk.frames_checked + chk.decode_drops || delta[4] != chk.frames_checked)
      $fatal(1, "%s: decoder counted %s, expected %0d in, %0d dropped at start, %0d at decode start, %0d out",
             name, dec_counter_text(delta), chk.frames_checked + chk.decode_drops, chk.set_drops,
             chk.decode_drops, chk.frames_checked);
    if (chk.frames_clean != chk.frames_checked)
      $fatal(1, "%s: %0d of %0d frames equal to the source", name, chk.frames_clean, chk.frames_checked);
    if (src.sym_ready_low_count != 0)
      $fatal(1, "%s: s_axis_sym_tready low in %0d cycles", name, src.sym_ready_low_count);
    apb.read_expect(13'h0030, 32'h00000001, "IRQ_STATUS");
  endtask

  // Random stalls of m_axis_info at the line rate
  task test_info_stall();
    int              groups = 16;
    longint unsigned counts[`MGW_COUNTERS];
    set_watchdog(100000);
    chk.check_sent = 1;
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard]);
    write_table(RX_FORMAT_8QAM, 0);
    commit(2'b01);
    src.info_stall_percent = 2;
    src.info_stall_max = 10;
    src.pace = RX_PACE_LINE;
    fork
      src.encode(3 * groups);
    join_none
    src.send(groups);
    wait_out();
    apb.read_counters(0, counts);
    $display("%s: decoder counters %s", name, dec_counter_text(counts));
    if (chk.info_stalls < 200) $fatal(1, "%s: output stalled in only %0d cycles", name, chk.info_stalls);
    if (counts[1] != 0 || counts[2] != 0 || counts[3] != 0)
      $fatal(1, "%s: frames dropped or aborted: %s", name, dec_counter_text(counts));
    if (chk.frames_checked != 3 * groups || chk.frames_clean != chk.frames_checked)
      $fatal(1, "%s: %0d frames checked, %0d equal to the source", name, chk.frames_checked,
             chk.frames_clean);
  endtask

  // Resyncs under line-rate traffic: the frame cut at the decoder is aborted and counted, and
  // every other frame is exact
  task test_resync_line();
    int              groups = 12;
    int              cuts = 0;
    longint unsigned start_counts[`MGW_COUNTERS];
    longint unsigned after[`MGW_COUNTERS];
    longint unsigned dm[`MGW_COUNTERS];
    set_watchdog(80000);
    chk.check_sent = 1;
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard]);
    write_table(RX_FORMAT_8QAM, 0);
    commit(2'b01);

    // Cut every other group inside one of its frames, away from the frame borders
    for (int g = 1; g < groups - 1; g += 2) begin
      int f = (g / 2) % 3;
      int first[3] = '{14, 101, 186};
      int last[3] = '{84, 169, 254};
      src.cut_at[g] = $urandom_range(last[f], first[f]);
      cuts++;
    end
    src.pace = RX_PACE_LINE;
    apb.read_counters(0, start_counts);
    fork
      src.encode(3 * groups);
    join_none
    src.send(groups);
    wait_out();
    apb.read_counters(0, after);
    apb.read_counters(1, dm);
    $display("%s: %0d groups cut, decoder counters %s", name, cuts, dec_counter_text(after));
    if (dm[1] != cuts || chk.resyncs != cuts)
      $fatal(1, "%s: RESYNCS %0d, checker %0d, sent %0d", name, dm[1], chk.resyncs, cuts);
    if (chk.aborted_by_resync != cuts || chk.frames_aborted != cuts)
      $fatal(1, "%s: %0d frames aborted by resyncs, %0d in all, expected %0d", name,
             chk.aborted_by_resync, chk.frames_aborted, cuts);
    if (after[3] - start_counts[3] != cuts || after[4] - start_counts[4] != chk.frames_checked)
      $fatal(1, "%s: decoder counted %0d framing errors and %0d frames out, expected %0d and %0d",
             name, after[3] - start_counts[3], after[4] - start_counts[4], cuts, chk.frames_checked);
    if (chk.frames_checked != chk.frames_expected || chk.frames_clean != chk.frames_checked)
      $fatal(1, "%s: %0d frames checked, %0d expected, %0d equal to the source", name,
             chk.frames_checked, chk.frames_expected, chk.frames_clean);
  endtask

  // Six-iteration settings with random weights and thresholds for iterations 5 and 6
  function mgw_rx_dec_cfg mode6_cfg(int iters);
    mgw_rx_dec_cfg cfg = new();
    cfg.mode = 1;
    cfg.iters = iters;
    cfg.window = $urandom_range(6, 0);
    cfg.early = 0;
    for (int k = 4; k < 6; k++) begin
      cfg.w[k] = mgw_rx_dec_cfg::keep_ones($urandom_range(14, 6), 5);
      cfg.t[k] = $urandom_range(15, 11);
    end
    return cfg;
  endfunction

  // The six-iteration mode at two thirds of the symbol line rate: first 49 beats in every 120
  // cycles spread evenly, then two of every three beats of the line-rate pattern, where the
  // start of every frame reaches the decoder at a known edge and its latency is exact
  task test_mode6_rate();
    int              groups[2] = '{9, 9};
    mgw_rx_pace_e    paces[2] = '{RX_PACE_TWO_THIRDS, RX_PACE_LINE_TWO_THIRDS};
    int              total = groups[0] + groups[1];
    mgw_rx_dec_cfg   cfg = mode6_cfg(6);
    longint unsigned first_counts[`MGW_COUNTERS];
    longint unsigned after[`MGW_COUNTERS];
    longint unsigned delta[`MGW_COUNTERS];
    int              sent = 0;
    set_watchdog(80000);
    chk.check_sent = 1;
    write_table(RX_FORMAT_8QAM, 0);
    write_dec(cfg);
    commit(2'b10);
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard]);
    $display("%s: %s", name, cfg.text());

    // Leave every third group unmarked, to start at the flywheel position
    for (int g = 2; g < total; g += 3)
      src.plans[g] = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard], 0);
    apb.read_counters(0, first_counts);
    fork
      src.encode(3 * total);
    join_none
    for (int k = 0; k < 2; k++) begin
      longint start;
      longint offered = src.beats_offered;
      longint cycles;
      while (src.coded.size() < 6) @(posedge vif.clk);
      src.pace = paces[k];
      start = chk.cyc;
      src.send(groups[k]);
      cycles = chk.cyc - start;
      sent += groups[k];
      $display("[%0d] %s: %0d groups as %s in %0d cycles, ready low in %0d cycles", chk.cyc,
               name, groups[k], k == 0 ? "49 beats in 120 cycles" : "two of three line-rate beats",
               cycles, src.sym_ready_low_count);

      // Check the pace: 256 beats a group at 49 beats in 120 cycles, within a beat
      if (src.beats_offered - offered != 256 * groups[k] ||
          cycles < (256 * groups[k] - 1) * 120 / 49 - 3 || cycles > (256 * groups[k] + 1) * 120 / 49 + 3)
        $fatal(1, "%s: %0d beats in %0d cycles, not two thirds of the line rate", name,
               src.beats_offered - offered, cycles);
      wait_out();
    end
    apb.read_counters(0, after);
    counter_delta(first_counts, after, delta);
    $display("%s: decoder counters %s", name, dec_counter_text(delta));
    if (src.sym_ready_low_count != 0 || src.pattern_misses != 0)
      $fatal(1, "%s: s_axis_sym_tready low in %0d cycles, %0d beats of the pattern missed", name,
             src.sym_ready_low_count, src.pattern_misses);
    if (delta[0] != 3 * total || delta[4] != 3 * total || delta[1] != 0 || delta[2] != 0 || delta[3] != 0)
      $fatal(1, "%s: frames dropped or aborted: %s", name, dec_counter_text(delta));
    if (chk.frames_checked != 3 * total || chk.frames_clean != chk.frames_checked ||
        chk.mode_drops != 0 || chk.frames_aborted != 0)
      $fatal(1, "%s: %0d frames checked, %0d equal to the source, %0d dropped, %0d aborted, expected %0d",
             name, chk.frames_checked, chk.frames_clean, chk.mode_drops, chk.frames_aborted, 3 * total);
    if (!chk.halves_seen.exists(12) || chk.halves_seen[12] != 3 * total)
      $fatal(1, "%s: %0d frames ran twelve halves, expected %0d", name,
             chk.halves_seen.exists(12) ? chk.halves_seen[12] : 0, 3 * total);
    if (chk.latency_exact != 3 * total)
      $fatal(1, "%s: latency exact for %0d frames, expected %0d", name, chk.latency_exact, 3 * total);
    apb.read_expect(13'h0020, cfg.ctrl_word(), "ACT_CTRL");
    apb.read_expect(13'h003C, cfg.iter56_word(), "ACT_ITER56");
    apb.read_expect(13'h0030, 32'h00000000, "IRQ_STATUS");
  endtask

  // System commits that change the decoder's mode under traffic, four to six iterations and
  // back. The groups of the six-iteration mode come at two thirds of the line rate. From the
  // frame 0 of the commit's group on, every start of frame is dropped until the decoder is
  // empty, and the checker predicts each one from the decoder's occupancy. With stall, the
  // output is ready in 65% of cycles at random, which lengthens the drain and drops frames for
  // want of a set or at decode start as well.
  task test_mode_commit(bit stall);
    int              total = 13;
    int              change_group[2] = '{3, 8};
    mgw_rx_dec_cfg   cfgs[3];
    longint unsigned first_counts[`MGW_COUNTERS];
    longint unsigned after[`MGW_COUNTERS];
    longint unsigned delta[`MGW_COUNTERS];
    int              kept = 0;
    int              dropped = 0;
    set_watchdog(120000);
    chk.check_sent = 1;
    cfgs[0] = new();
    cfgs[0].iters = $urandom_range(4, 3);
    cfgs[0].early = 0;
    cfgs[1] = mode6_cfg($urandom_range(6, 5));
    cfgs[2] = new();
    cfgs[2].iters = 7 - cfgs[0].iters;
    cfgs[2].early = 0;
    for (int k = 0; k < 3; k++) $display("%s: settings %0d %s", name, k, cfgs[k].text());
    if (stall) drop_sink(65);
    write_table(RX_FORMAT_8QAM, 0);
    write_dec(cfgs[0]);
    commit(2'b10);
    src.default_plan = plan(RX_FORMAT_8QAM, 0, snr_cdb[RX_FORMAT_8QAM][hard]);
    src.pace = RX_PACE_LINE;
    for (int g = change_group[0]; g < change_group[1]; g++) src.group_pace[g] = RX_PACE_LINE_TWO_THIRDS;

    // Shift the drain against the frames with a random pause before each commit's group
    for (int k = 0; k < 2; k++) src.leave_out(change_group[k], 0, $urandom_range(60, 0));
    apb.read_counters(0, first_counts);
    fork
      src.encode(3 * total);
      src.send(total);
      for (int k = 0; k < 2; k++) begin
        int g = change_group[k];
        while (chk.groups_started < g) @(posedge vif.clk);
        repeat ($urandom_range(150, 0)) @(posedge vif.clk);
        write_dec(cfgs[k+1]);
        commit(2'b10);
        if (chk.groups_started != g || !chk.dm_pending_sys)
          $fatal(1, "%s: system commit for group %0d written too late", name, g);
        $display("[%0d] %s: system commit to the %0d-iteration mode pending for group %0d", chk.cyc,
                 name, cfgs[k+1].mode ? 6 : 4, g);
      end
    join
    wait_out();
    apb.read_counters(0, after);
    counter_delta(first_counts, after, delta);
    $display("%s: decoder counters %s", name, dec_counter_text(delta));

    // Every frame of a commit's group and later runs in the new mode
    foreach (chk.sof_log[i]) begin
      mgw_rx_frame frame = chk.sof_log[i];
      int          k = frame.group >= change_group[1] ? 2 : (frame.group >= change_group[0] ? 1 : 0);
      if (frame.cfg.mode != cfgs[k].mode || frame.cfg.iters != cfgs[k].iters)
        $fatal(1, "%s: seq %0d (group %0d frame %0d) took %s, expected %s", name, frame.seq,
               frame.group, frame.frame, frame.cfg.text(), cfgs[k].text());
      if (frame.mode_dropped) dropped++;
      else kept++;
    end

    // Drop exactly the frames of the new mode that start no later than the last frame of the
    // old mode leaves, which is its latency and 119 beats after its start with the output ready.
    // Under backpressure it is the cycle of its last beat, or of its drop at decode start.
    for (int k = 0; k < 2; k++) begin
      mgw_rx_frame last_old;
      mgw_rx_frame first_new;
      longint      drain_end;
      int          drops;
      int          old_mode;

      // Start each change afresh, because a simulator may keep block variables across iterations
      last_old  = null;
      first_new = null;
      drops     = 0;
      old_mode  = cfgs[k].mode;
      drain_end = -1;
      foreach (chk.sof_log[i]) begin
        mgw_rx_frame frame = chk.sof_log[i];
        longint      left = stall ? frame.left_at :
                                    frame.sof_first + (old_mode ? `MGW_LATENCY_6 : `MGW_LATENCY) + 119;
        if (frame.group >= change_group[k] || frame.dropped) continue;
        if (k == 1 && frame.group < change_group[0]) continue;
        last_old = frame;
        if (left > drain_end) drain_end = left;
      end
      foreach (chk.sof_log[i]) begin
        mgw_rx_frame frame = chk.sof_log[i];
        int          k_frame = frame.group >= change_group[1] ? 1 : (frame.group >= change_group[0] ? 0 : -1);
        bit          drop = k_frame == k && frame.sof_first <= drain_end;
        if (k_frame >= 0 && k_frame != k) continue;
        if (frame.mode_dropped != drop)
          $fatal(1, "%s: seq %0d (group %0d frame %0d) starting %0d cycles after the last old frame %s, expected %s",
                 name, frame.seq, frame.group, frame.frame, frame.sof_first - last_old.sof_first,
                 frame.dropped ? "dropped" : "kept", drop ? "dropped" : "kept");
        if (drop) drops++;
        if (k_frame == k && !frame.dropped && first_new == null &&
            chk.status_seen.exists(frame.seq)) first_new = frame;
      end
      if (drops == 0 || first_new == null)
        $fatal(1, "%s: change %0d dropped %0d frames", name, k, drops);
      if (!chk.status_seen.exists(first_new.seq) ||
          chk.status_seen[first_new.seq][19:16] != 2 * cfgs[k+1].iters)
        $fatal(1, "%s: first frame of the new mode, seq %0d, not checked with %0d halves", name,
               first_new.seq, 2 * cfgs[k+1].iters);
      $display("%s: change %0d to the %0d-iteration mode dropped %0d frames, the first kept is group %0d frame %0d (seq %0d), %0d cycles after the last old start",
               name, k, cfgs[k+1].mode ? 6 : 4, drops, first_new.group, first_new.frame,
               first_new.seq, first_new.sof_first - last_old.sof_first);
    end

    // Compare the counters and the frames out with the prediction
    if (src.sym_ready_low_count != 0)
      $fatal(1, "%s: s_axis_sym_tready low in %0d cycles", name, src.sym_ready_low_count);
    $display("%s: %0d dropped for their mode, %0d for want of a set, %0d at decode start", name,
             dropped, chk.set_drops, chk.decode_drops);
    if (!stall && chk.set_drops + chk.decode_drops != 0)
      $fatal(1, "%s: %0d drops for want of a set and %0d at decode start with the output ready", name,
             chk.set_drops, chk.decode_drops);
    kept -= chk.set_drops + chk.decode_drops;
    if (kept + dropped + chk.set_drops + chk.decode_drops != 3 * total || chk.mode_drops != dropped ||
        chk.frames_dropped != dropped + chk.set_drops + chk.decode_drops)
      $fatal(1, "%s: %0d starts of frame logged, %0d dropped for their mode, checker %0d and %0d dropped in all",
             name, kept + dropped + chk.set_drops + chk.decode_drops, dropped, chk.mode_drops,
             chk.frames_dropped);
    if (delta[1] != dropped + chk.set_drops || delta[0] != kept + chk.decode_drops || delta[4] != kept ||
        delta[2] != chk.decode_drops || delta[3] != 0)
      $fatal(1, "%s: decoder counted %s, expected %0d in, %0d out, %0d dropped at their start and %0d at decode start",
             name, dec_counter_text(delta), kept + chk.decode_drops, kept, dropped + chk.set_drops,
             chk.decode_drops);
    if (chk.frames_checked != kept || chk.frames_clean != kept || !stall && chk.latency_exact != kept)
      $fatal(1, "%s: %0d frames checked, %0d equal to the source, %0d with exact latency, expected %0d",
             name, chk.frames_checked, chk.frames_clean, chk.latency_exact, kept);
    if (stall && chk.info_stalls < 500)
      $fatal(1, "%s: output stalled in only %0d cycles", name, chk.info_stalls);
    apb.read_expect(13'h0030, 32'h00000001, "IRQ_STATUS");
    apb.read_expect(13'h0020, cfgs[2].ctrl_word(), "ACT_CTRL");
    foreach (chk.halves_seen[h]) $display("%s: %0d frames ran %0d halves", name, chk.halves_seen[h], h);
  endtask
endclass

`include "mgw_rx_sc_tests.svh"
