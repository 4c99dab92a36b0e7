// Specification top-level tests

class mgw_spec_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;

  // Positions and rows drawn for crafted codewords
  bit               taken[256];
  int               drawn[$];
  int               rows_drawn[$];
  int               scales[$];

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
      "spec_lr_search": begin
        soft_only(name);
        test_lr_search();
      end
      "spec_thresholds": begin
        soft_only(name);
        test_thresholds();
      end
      "spec_veto_window": begin
        soft_only(name);
        test_veto_window();
      end
      "spec_scale_one_two": begin
        soft_only(name);
        test_scale(0);
      end
      "spec_scale_three_even": begin
        soft_only(name);
        test_scale(1);
      end
      "spec_scale_three_odd": begin
        soft_only(name);
        test_scale(2);
      end
      "spec_regs_monitor": begin
        soft_only(name);
        test_regs_monitor();
      end
      "spec_status": test_status();
      "spec_iters_early": test_iters_early();
      default: taken = 0;
    endcase
  endtask

  function void soft_only(string name);
    if (hard) $fatal(1, "%s: soft build only", name);
  endfunction

  // Specification rules

  static function int stored_magnitude(int x, int scale);
    int magnitude = ((x < 0 ? -x : x) * scale + 8) >> 4;
    return magnitude > 7 ? 7 : magnitude;
  endfunction

  static function int gf_mul(int a, int b);
    mgw_gf::build();
    if (a == 0 || b == 0) return 0;
    return mgw_gf::exp_table[mgw_gf::log_table[a]+mgw_gf::log_table[b]];
  endfunction

  static function int gf_div(int a, int b);
    mgw_gf::build();
    if (a == 0) return 0;
    return mgw_gf::exp_table[mgw_gf::log_table[a]+255-mgw_gf::log_table[b]];
  endfunction

  // Run the extended decode on syndromes and parity
  static function bit extended_decode(int s1, int s3, bit parity, output int flips[3],
                                      output int count);
    int errors;
    int x1 = 0;
    int x2 = 0;
    count = 0;
    flips = '{default: 0};
    if (s1 == 0) begin
      if (s3 != 0) return 0;
      errors = 0;
    end else begin
      int cube = gf_mul(s1, gf_mul(s1, s1));
      if (s3 == cube) begin
        errors = 1;
        x1 = s1;
      end else begin
        int c = gf_div(s3 ^ cube, cube);
        int root = -1;
        for (int v = 2; v < 256 && root < 0; v++) if ((gf_mul(v, v) ^ v) == c) root = v;
        if (root < 0) return 0;
        x1 = gf_mul(s1, root);
        x2 = x1 ^ s1;
        errors = 2;
      end
    end

    // Apply the overall parity
    case (errors)
      0: if (parity) flips[count++] = 255;
      1: begin
        flips[count++] = mgw_gf::position_of(x1);
        if (!parity) flips[count++] = 255;
      end
      default: begin
        if (parity) return 0;
        flips[count++] = mgw_gf::position_of(x1);
        flips[count++] = mgw_gf::position_of(x2);
      end
    endcase
    return 1;
  endfunction

  // Decode one codeword of half 0 from its raw LLRs by the soft lane algorithm
  static function void spec_lane(int x[256], int scale, int thresh, bit veto, output bit ok,
                                 output bit vetoed, output int least);
    bit [255:0] y;
    bit [255:0] reliable;
    int         smallest = 1 << 30;
    int         s1;
    int         s3;
    bit         parity;
    int         flips[3];
    int         count;
    bit         hit = 0;
    ok     = 0;
    vetoed = 0;
    least  = 0;
    for (int j = 0; j < 256; j++) begin
      int magnitude = stored_magnitude(x[j], scale);
      int level = x[j] < 0 ? -magnitude : magnitude;
      y[j] = level < 0 ? 1'b1 : (level > 0 ? 1'b0 : x[j] < 0);
      reliable[j] = magnitude >= thresh;
      if (magnitude < smallest) begin
        smallest = magnitude;
        least = j;
      end
    end
    mgw_gf::syndromes(y, s1, s3, parity);

    // Try attempt A
    if (extended_decode(s1, s3, parity, flips, count)) begin
      for (int i = 0; i < count; i++) hit |= reliable[flips[i]];
      vetoed = veto && hit;
      ok = !vetoed;
      return;
    end

    // Try attempt B with the least reliable bit flipped
    if (least < 255) begin
      s1 ^= mgw_gf::locator(least);
      s3 ^= mgw_gf::locator_cube(least);
    end
    if (!extended_decode(s1, s3, !parity, flips, count)) return;
    hit = reliable[least];
    for (int i = 0; i < count; i++) begin
      if (flips[i] == least) hit = 0;
    end
    for (int i = 0; i < count; i++) if (flips[i] != least) hit |= reliable[flips[i]];
    vetoed = veto && hit;
    ok = !vetoed;
  endfunction

  // Compare the model's lane with the rule above on one row, and with the intended outcome
  function bit check_row(string what, int x[256], int scale, int thresh, bit veto, int want_ok,
                         int want_vetoed, int want_least, bit fatal_on_miss = 1);
    int  lcfg[8] = '{0, 1, 0, thresh, veto, 0, 0, 0};
    byte ch[256];
    byte st_in[256];
    byte st_out[256];
    int  flags[8];
    bit  ok;
    bit  vetoed;
    int  least;
    for (int j = 0; j < 256; j++) begin
      ch[j] = byte'(mgw_model_store_llr(x[j], scale));
      st_in[j] = 0;
    end
    mgw_model_lane(lcfg, ch, st_in, st_out, flags);
    spec_lane(x, scale, thresh, veto, ok, vetoed, least);
    if (flags[0] != ok || flags[2] != vetoed || flags[5] != least)
      $fatal(1, "%s: model lane gives ok %0d vetoed %0d least %0d, the rule gives %0d %0d %0d",
             what, flags[0], flags[2], flags[5], ok, vetoed, least);
    if ((want_ok >= 0 && ok != want_ok) || (want_vetoed >= 0 && vetoed != want_vetoed) ||
        (want_least >= 0 && least != want_least)) begin
      if (fatal_on_miss)
        $fatal(1, "%s: row gives ok %0d vetoed %0d least %0d, built for %0d %0d %0d", what, ok,
               vetoed, least, want_ok, want_vetoed, want_least);
      return 0;
    end
    return 1;
  endfunction

  // Frames and runs

  // Fill a frame with the all-zero codeword at one raw value
  function mgw_frame flat_frame(int value, string label);
    mgw_frame frame = new();
    frame.label = label;
    foreach (frame.code[i]) frame.code[i] = 0;
    foreach (frame.llr[i]) frame.llr[i] = byte'(value);
    return frame;
  endfunction

  function void put_row(mgw_frame frame, int row, int x[256]);
    for (int j = 0; j < 256; j++) frame.llr[row*256+j] = byte'(x[j]);
  endfunction

  // Draw count distinct free positions from low to high into drawn, in order
  function void draw(int low, int high, int count);
    drawn.delete();
    while (drawn.size() < count) begin
      int position = $urandom_range(high, low);
      if (taken[position]) continue;
      taken[position] = 1;
      drawn.push_back(position);
    end
    drawn.sort();
  endfunction

  function void draw_rows(int count);
    int order[$];
    for (int i = 0; i < 256; i++) order.push_back(i);
    order.shuffle();
    rows_drawn.delete();
    for (int i = 0; i < count; i++) rows_drawn.push_back(order[i]);
  endfunction

  task send_with(mgw_cfg cfg, mgw_frame frame);
    top.set_cfg(cfg);
    $display("%s: %s, %s", top.name, frame.label, cfg.text());
    env.src.send(frame);
  endtask

  // Wait until count frames have come out since the baseline, then check the counters
  task finish(int count, output longint unsigned delta[`MGW_COUNTERS]);
    while (env.results.size() < count) begin
      @(posedge vif.clk);
      if (env.cyc - env.last_in_beat > 1500 && env.cyc - env.last_out_beat > 1500)
        $fatal(1, "%s: %0d of %0d frames came out", top.name, env.results.size(), count);
    end
    repeat (12) @(posedge vif.clk);
    env.check_accounting(delta);
    if (env.results.size() != count || env.frames_missing != 0)
      $fatal(1, "%s: %0d frames out, %0d expected, %0d missing", top.name, env.results.size(),
             count, env.frames_missing);
  endtask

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

  function bit results_differ(int a[24], longint unsigned a_digest, int b[24],
                              longint unsigned b_digest);
    if (a_digest != b_digest) return 1;
    for (int i = 0; i < 24; i++) if (a[i] != b[i]) return 1;
    return 0;
  endfunction

  // Least reliable search

  // Build one least-reliable case of the given kind on the all-zero word
  function bit lr_row(int kind, output int x[256], output int want_ok, output int want_least,
                      output string what);
    int p[$];
    int ties[$];
    int scale = kind >= 8 ? 8'h04 : 8'h10;
    want_ok = -1;
    want_least = -1;
    foreach (x[j]) x[j] = 31;
    taken = '{default: 0};
    case (kind)
      0: begin
        what = "ties, lowest is an error";
        draw(0, 150, 1);
        p = drawn;
        x[p[0]] = -1;
        want_least = p[0];
        want_ok = 1;
        draw(p[0] + 1, 254, 20);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = 1;
        draw(p[0] + 1, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      1: begin
        what = "ties, lowest is correct";
        draw(0, 150, 1);
        p = drawn;
        x[p[0]] = 1;
        want_least = p[0];
        want_ok = 0;
        draw(p[0] + 1, 254, 20);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = 1;
        x[ties[$urandom_range(19, 0)]] = -1;
        draw(0, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      2: begin
        what = "least reliable in the parity position";
        x[255] = -1;
        taken[255] = 1;
        want_least = 255;
        want_ok = 1;
        draw(0, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
        draw(0, 254, 10);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = 2;
      end
      3: begin
        what = "parity position tied with a lower correct bit";
        x[255] = -1;
        taken[255] = 1;
        draw(0, 254, 1);
        p = drawn;
        x[p[0]] = 1;
        want_least = p[0];
        want_ok = 0;
        draw(0, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      4: begin
        what = "least reliable in position 254";
        x[254] = -1;
        taken[254] = 1;
        want_least = 254;
        want_ok = 1;
        draw(0, 253, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      5: begin
        what = "least reliable in position 0";
        x[0] = -2;
        taken[0] = 1;
        want_least = 0;
        want_ok = 1;
        draw(1, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
        draw(1, 254, 6);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = 2;
      end
      6: begin
        what = "opposite signs tied, correct bit first";
        draw(0, 200, 2);
        p = drawn;
        x[p[0]] = 2;
        x[p[1]] = -2;
        want_least = p[0];
        want_ok = 0;
        draw(0, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      7: begin
        what = "opposite signs tied, error first";
        draw(0, 200, 2);
        p = drawn;
        x[p[0]] = -2;
        x[p[1]] = 2;
        want_least = p[0];
        want_ok = 1;
        draw(0, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      8: begin
        what = "negative zero before positive zeros";
        draw(0, 150, 1);
        p = drawn;
        x[p[0]] = -1;
        want_least = p[0];
        want_ok = 1;
        draw(p[0] + 1, 254, 12);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = $urandom_range(1, 0);
        draw(p[0] + 1, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      9: begin
        what = "positive zero before a negative zero";
        draw(0, 150, 1);
        p = drawn;
        x[p[0]] = $urandom_range(1, 0);
        want_least = p[0];
        want_ok = 0;
        draw(p[0] + 1, 254, 1);
        ties = drawn;
        x[ties[0]] = -1;
        draw(0, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
      end
      default: begin
        what = "negative zero as the only error beside strong ones";
        draw(0, 254, 1);
        p = drawn;
        x[p[0]] = -1;
        want_least = p[0];
        want_ok = 1;
        draw(0, 254, 2);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = -32;
        draw(0, 254, 8);
        ties = drawn;
        foreach (ties[i]) x[ties[i]] = 4;
      end
    endcase
    return check_row($sformatf("lr search, %s", what), x, scale, 63, 0, want_ok, 0, want_least,
                     0);
  endfunction

  task test_lr_search();
    longint unsigned delta[`MGW_COUNTERS];
    int              sent = 0;
    env.watchdog = 40000;
    for (int pass = 0; pass < 2; pass++) begin
      mgw_cfg   cfg = new();
      mgw_frame frame = flat_frame(31, pass ? "zero magnitudes" : "ties at scale 1.0");
      int       rows[$];
      int       kinds = pass ? 3 : 8;
      draw_rows(kinds * 12);
      rows = rows_drawn;
      foreach (rows[i]) begin
        int    x[256];
        int    want_ok;
        int    want_least;
        string what;
        int    tries = 0;
        while (!lr_row((pass ? 8 : 0) + i % kinds, x, want_ok, want_least, what)) begin
          tries++;
          if (tries > 40) $fatal(1, "lr search: no row found for %s", what);
        end
        put_row(frame, rows[i], x);
      end
      cfg.scale  = pass ? 8'h04 : 8'h10;
      cfg.iters  = 1;
      cfg.window = 0;
      cfg.early  = 0;
      env.baseline();
      send_with(cfg, frame);
      finish(1, delta);
      $display("lr search: %0d crafted rows match the model, FAIL_ITER1 rose by %0d", rows.size(),
               delta[CNT_FAIL_ITER]);
    end

    // Decode near threshold with small weights, where |SR| ties and zeros are common later on
    env.baseline();
    for (int i = 0; i < 4; i++) begin
      mgw_cfg cfg = new();
      cfg.scale  = i % 2 ? 8'h08 : 8'h0C;
      cfg.iters  = 4;
      cfg.window = 2;
      cfg.early  = 0;
      cfg.w      = '{1, 2, 1, 3, 3, 3};
      cfg.t      = '{3, 4, 5, 6, 6, 6};
      send_with(cfg, top.channel_frame(0, $urandom_range(520, 470), "small weights"));
      sent++;
    end
    finish(sent, delta);
    $display("lr search: %0d frames match the model, FAIL_ITER1 rose by %0d", sent,
             delta[CNT_FAIL_ITER]);
  endtask

  // Thresholds

  // Put a weight-6 codeword's four weak bits in a row, so that A flips e and 255
  function void miscorrect_row(int magnitude, output int x[256], output int positions[5]);
    top.weight_six_in_info(positions);
    foreach (x[j]) x[j] = 31;
    for (int i = 0; i < 4; i++) x[positions[i]] = -1;
    x[positions[4]] = magnitude;
    x[255] = magnitude - 2;
  endfunction

  task test_thresholds();
    longint unsigned delta[`MGW_COUNTERS];
    int              sent = 0;
    int              magnitude = 4;
    env.watchdog = 60000;

    // Put A's flips at |L| = 4 and 2 and set T_1 one below, at and one above 4
    for (int t = magnitude - 1; t <= magnitude + 1; t++) begin
      mgw_cfg   cfg = new();
      mgw_frame frame = flat_frame(31, $sformatf("flips at |L| %0d, T_1 %0d", magnitude, t));
      int       rows[$];
      draw_rows(8);
      rows = rows_drawn;
      foreach (rows[i]) begin
        int x[256];
        int positions[5];
        miscorrect_row(magnitude, x, positions);
        void'(check_row($sformatf("threshold row %0d", rows[i]), x, 8'h10, t, 1,
                        t > magnitude, t <= magnitude, -1));
        put_row(frame, rows[i], x);
      end
      cfg.scale  = 8'h10;
      cfg.iters  = 1;
      cfg.window = 1;
      cfg.early  = 0;
      cfg.t      = '{t, 1, 20, 40, 40, 40};
      send_with(cfg, frame);
      sent++;
    end

    // Find noisy frames whose result changes with T_k one below and one above a value
    for (int k = 0; k < 4; k++) begin
      mgw_cfg          cfg = new();
      mgw_frame        frame;
      int              res[3][24];
      longint unsigned digest[3];
      int              found = -1;
      cfg.iters  = 4;
      cfg.window = 4;
      cfg.early  = 0;
      for (int attempt = 0; attempt < 40 && found < 0; attempt++) begin
        int start = $urandom_range(12, 0);
        frame = top.channel_frame(0, $urandom_range(500, 440), $sformatf("T_%0d boundary", k + 1));
        for (int step = 0; step < 13 && found < 0; step++) begin
          int v = 4 + (start + step) % 13;
          for (int d = 0; d < 3; d++) begin
            cfg.t[k] = v - 1 + d;
            model_run(cfg, frame, res[d], digest[d]);
          end
          if (results_differ(res[0], digest[0], res[1], digest[1]) &&
              results_differ(res[1], digest[1], res[2], digest[2]))
            found = v;
        end
      end
      if (found < 0) $fatal(1, "thresholds: no frame shows a T_%0d boundary", k + 1);
      $display("thresholds: T_%0d = %0d changes the result on both sides, VETO_ITER%0d %0d %0d %0d",
               k + 1, found, k + 1, res[0][RES_VETO_ITER+k], res[1][RES_VETO_ITER+k],
               res[2][RES_VETO_ITER+k]);
      for (int d = 0; d < 3; d++) begin
        cfg.t[k] = found - 1 + d;
        send_with(cfg, frame);
        sent++;
      end
    end
    // Put T at 34, 35 and 36 with w = 28, where |SR| reaches its largest value 35, and at 63
    begin
      mgw_cfg          cfg = new();
      mgw_frame        frame;
      int              res[3][24];
      longint unsigned digest[3];
      int              tops[4] = '{34, 35, 36, 63};
      int              first = sent;
      cfg.scale  = 8'h10;
      cfg.iters  = 4;
      cfg.window = 4;
      cfg.early  = 0;
      cfg.w      = '{28, 28, 28, 28, 28, 28};
      for (int attempt = 0; attempt < 10; attempt++) begin
        frame = top.channel_frame(0, $urandom_range(490, 420), "largest |SR|");
        for (int d = 0; d < 3; d++) begin
          cfg.t = '{tops[d], tops[d], tops[d], tops[d], tops[d], tops[d]};
          model_run(cfg, frame, res[d], digest[d]);
        end
        if (results_differ(res[0], digest[0], res[1], digest[1]) &&
            results_differ(res[1], digest[1], res[2], digest[2]))
          break;
        if (attempt == 9) $fatal(1, "thresholds: no frame shows the boundary at |SR| = 35");
      end
      foreach (tops[d]) begin
        cfg.t = '{tops[d], tops[d], tops[d], tops[d], tops[d], tops[d]};
        send_with(cfg, frame);
        sent++;
      end
      finish(sent, delta);

      // Require T = 36 and T = 63 to act alike, as no |SR| reaches 36
      for (int b = 0; b < INFO_BITS; b++)
        if (env.results[first+2].info[b] != env.results[first+3].info[b])
          $fatal(1, "thresholds: decisions differ between T = 36 and T = 63");
      if (env.results[first+2].status[31:16] != env.results[first+3].status[31:16])
        $fatal(1, "thresholds: status 0x%08h at T = 36, 0x%08h at T = 63",
               env.results[first+2].status, env.results[first+3].status);
    end
    $display("thresholds: %0d frames match the model", sent);
  endtask

  // Veto window and the choice of attempt

  // Build a row of the attempt cases on the all-zero word at T = 3
  function void choice_row(int kind, bit veto, output int x[256], output int want_ok,
                           output int want_vetoed, output string what);
    int p[$];
    foreach (x[j]) x[j] = 31;
    taken = '{default: 0};
    taken[255] = 1;
    want_vetoed = 0;
    case (kind)
      0: begin
        what = "A decodes weak bits";
        draw(0, 254, 2);
        p = drawn;
        x[p[0]] = -1;
        x[p[1]] = -2;
      end
      1: begin
        what = "A flips a reliable bit";
        draw(0, 254, 2);
        p = drawn;
        x[p[0]] = -1;
        x[p[1]] = -5;
        want_vetoed = veto;
      end
      2: begin
        what = "B decodes weak bits";
        draw(0, 254, 3);
        p = drawn;
        x[p[0]] = -2;
        x[p[1]] = -1;
        x[p[2]] = -2;
      end
      3: begin
        what = "B flips a reliable bit";
        draw(0, 254, 3);
        p = drawn;
        x[p[0]] = -5;
        x[p[1]] = -1;
        x[p[2]] = -2;
        want_vetoed = veto;
      end
      4: begin
        what = "A flips 255 and a weak bit";
        draw(0, 254, 1);
        p = drawn;
        x[p[0]] = -2;
        x[255] = -1;
      end
      5: begin
        what = "A flips 255 and a reliable bit";
        draw(0, 254, 1);
        p = drawn;
        x[p[0]] = -4;
        x[255] = -1;
        want_vetoed = veto;
      end
      6: begin
        what = "A flips 255 alone";
        x[255] = -2;
      end
      7: begin
        what = "A flips a reliable 255 alone";
        x[255] = -5;
        want_vetoed = veto;
      end
      8: begin
        what = "A flips one reliable bit of odd parity";
        draw(0, 254, 1);
        p = drawn;
        x[p[0]] = -3;
        want_vetoed = veto;
      end
      default: begin
        int positions[5];
        what = "A miscorrects onto reliable bits";
        top.weight_six_in_info(positions);
        for (int i = 0; i < 4; i++) x[positions[i]] = -1;
        want_vetoed = veto;
      end
    endcase
    want_ok = !want_vetoed;
  endfunction

  task test_veto_window();
    longint unsigned delta[`MGW_COUNTERS];
    mgw_cfg          cfg = new();
    mgw_frame        frame;
    int              res[24];
    longint unsigned digest;
    int              found = 0;
    env.watchdog = 80000;

    // Send the attempt cases inside and outside the window
    for (int window = 1; window >= 0; window--) begin
      int rows[$];
      int vetoes = 0;
      frame = flat_frame(31, $sformatf("attempt choice, window %0d", window));
      draw_rows(100);
      rows = rows_drawn;
      foreach (rows[i]) begin
        int    x[256];
        int    want_ok;
        int    want_vetoed;
        string what;
        choice_row(i % 10, window, x, want_ok, want_vetoed, what);
        void'(check_row($sformatf("attempt choice, %s", what), x, 8'h10, 3, window, want_ok,
                        want_vetoed, -1));
        vetoes += want_vetoed;
        put_row(frame, rows[i], x);
      end
      cfg = new();
      cfg.scale  = 8'h10;
      cfg.iters  = 1;
      cfg.window = window;
      cfg.early  = 0;
      cfg.t      = '{3, 40, 40, 40, 40, 40};
      env.baseline();
      send_with(cfg, frame);
      finish(1, delta);
      $display("attempt choice: window %0d, %0d rows vetoed in half 0, VETO_ITER1 rose by %0d",
               window, vetoes, delta[CNT_VETO_ITER]);
      if (window == 0 && delta[CNT_VETO_ITER] != 0)
        $fatal(1, "attempt choice: VETO_ITER1 rose by %0d outside the window",
               delta[CNT_VETO_ITER]);
      if (window == 1 && delta[CNT_VETO_ITER] < vetoes)
        $fatal(1, "attempt choice: VETO_ITER1 rose by %0d, below the %0d rows vetoed in half 0",
               delta[CNT_VETO_ITER], vetoes);
    end

    // Find a frame with vetoes in every iteration of a window of four
    cfg = new();
    cfg.iters = 4;
    cfg.early = 0;
    cfg.t = '{4, 4, 5, 5, 5, 5};
    for (int attempt = 0; attempt < 40 && !found; attempt++) begin
      found = 1;
      frame = top.channel_frame(0, $urandom_range(470, 420), "window sweep");
      for (int window = 1; window <= 4; window++) begin
        cfg.window = window;
        model_run(cfg, frame, res, digest);
        if (res[RES_VETO_ITER+window-1] == 0) found = 0;
      end
    end
    if (!found) $fatal(1, "veto window: no frame vetoes in all four iterations");

    // Send it with every window and require no veto after the last iteration inside it
    for (int window = 0; window <= 4; window++) begin
      cfg.window = window;
      env.baseline();
      send_with(cfg, frame);
      finish(1, delta);
      $display("veto window: l = %0d, VETO_ITER1..4 rose by %0d %0d %0d %0d", window,
               delta[CNT_VETO_ITER], delta[CNT_VETO_ITER+1], delta[CNT_VETO_ITER+2],
               delta[CNT_VETO_ITER+3]);
      for (int k = window; k < 4; k++)
        if (delta[CNT_VETO_ITER+k] != 0)
          $fatal(1, "veto window: VETO_ITER%0d rose by %0d with window %0d", k + 1,
                 delta[CNT_VETO_ITER+k], window);
      if (window > 0 && delta[CNT_VETO_ITER+window-1] == 0)
        $fatal(1, "veto window: no veto in iteration %0d, the last inside the window", window);
    end
  endtask

  // Ingress scale

  // List scale 0 and the scales with one or two one bits, or one half of those with three
  function void scale_list(int part);
    int threes = 0;
    scales.delete();
    for (int s = 1; s < 256; s++) begin
      int ones = $countones(s);
      if (part == 0 && ones <= 2) scales.push_back(s);
      if (part == 0 && s == 255) scales.push_back(0);
      if (ones == 3) begin
        if (part == threes % 2 + 1) scales.push_back(s);
        threes++;
      end
    end
  endfunction

  // Find a value of the given sign whose stored magnitude is the target, as far from a rounding
  // step as there is, so that a rounding fault moves the probe and not its rival
  function int value_with(int magnitude, bit negative, int scale);
    int best = 99;
    int best_distance = 99;
    for (int size = negative ? 1 : 0; size <= (negative ? 32 : 31); size++) begin
      int distance = ((size * scale + 8) % 16) - 8;
      if (stored_magnitude(size, scale) != magnitude) continue;
      if (distance < 0) distance = -distance;
      if (magnitude == 7) distance = 32 - size;
      if (distance < best_distance) begin
        best_distance = distance;
        best = negative ? -size : size;
      end
    end
    return best;
  endfunction

  // Build a row that finds x least reliable exactly when its stored magnitude is right
  function bit probe_row(int x, bit lower_first, bit base, int scale, output int row[256]);
    int p[$];
    int magnitude = stored_magnitude(x, scale);
    int rival = value_with(magnitude, base, scale);
    int error_value = base ? 31 : -32;
    int background = base ? -32 : 31;
    if (rival == 99) return 0;
    foreach (row[j]) row[j] = background;
    taken = '{default: 0};
    taken[0] = 1;
    taken[1] = 1;

    // Probe and rival of equal magnitude in positions 0 and 1, so that the first one wins
    row[lower_first ? 0 : 1] = x;
    row[lower_first ? 1 : 0] = rival;
    draw(2, 254, 2);
        p = drawn;
    foreach (p[i]) row[p[i]] = error_value;
    return 1;
  endfunction

  task test_scale(int part);
    longint unsigned delta[`MGW_COUNTERS];
    mgw_cfg          cfg = new();
    byte             info[INFO_BITS];
    byte             word_code[FRAME_BITS];
    bit              base[256];
    int              zeros = 0;
    int              probes = 0;
    int              skipped = 0;
    scale_list(part);
    env.watchdog = 400 * scales.size() + 20000;
    $display("scale: %0d scales", scales.size());

    // Take a codeword with enough zeros and ones as the row pattern
    do begin
      foreach (info[i]) info[i] = $urandom_range(1, 0);
      mgw_model_encode(info, word_code);
      zeros = 0;
      for (int r = 0; r < 256; r++) begin
        base[r] = word_code[r] != 0;
        zeros += !base[r];
      end
    end while (zeros < 80 || zeros > 176);

    cfg.scale  = scales[0];
    cfg.iters  = 1;
    cfg.window = 0;
    cfg.early  = 0;
    top.set_cfg(cfg);
    foreach (scales[s]) begin
      mgw_frame frame = new();
      int       zero_rows[$];
      int       one_rows[$];
      frame.label = $sformatf("scale 0x%02h probes", scales[s]);
      for (int r = 0; r < 256; r++) begin
        for (int c = 0; c < 256; c++) begin
          frame.code[r*256+c] = base[r];
          frame.llr[r*256+c] = base[r] ? -32 : 31;
        end
        if (base[r]) one_rows.push_back(r);
        else zero_rows.push_back(r);
      end
      zero_rows.shuffle();
      one_rows.shuffle();

      // Probe every raw value twice, with its equal rival after it and before it
      for (int x = -32; x <= 31; x++)
        for (int order = 0; order < 2; order++) begin
          int row[256];
          bit on_one = x >= 0;
          int r = on_one ? one_rows.pop_front() : zero_rows.pop_front();
          int tries = 0;
          bit built = 0;
          while (!built && tries < 30) begin
            tries++;
            if (!probe_row(x, order == 0, on_one, scales[s], row)) break;
            built = check_row($sformatf("scale 0x%02h probe %0d", scales[s], x), row, scales[s],
                              63, 0, order == 0, 0, 0, 0);
          end
          if (built) begin
            put_row(frame, r, row);
            probes++;
          end else skipped++;
        end
      $display("scale: frame %0d of %0d, scale 0x%02h", s + 1, scales.size(), scales[s]);
      fork
        env.src.send(frame);
        if (s + 1 < scales.size()) begin
          cfg.scale = scales[s+1];
          top.set_cfg(cfg);
        end
      join
    end
    finish(scales.size(), delta);
    $display("scale: %0d frames, %0d probe rows, %0d probes without a rival of equal magnitude",
             scales.size(), probes, skipped);
    top.expect_reg(12'h024, scales[scales.size()-1], "ACT_SCALE");
  endtask

  // Status word and output rows

  // Build a codeword frame from a pattern of information bits
  function mgw_frame pattern_frame(int kind, string label);
    mgw_frame frame = new();
    byte      info[INFO_BITS];
    for (int r = 0; r < 239; r++)
      for (int c = 0; c < 239; c++) begin
        bit value;
        case (kind)
          0: value = r == 238 || c == 238;
          1: value = r <= 1 || r >= 237 || c <= 1 || c >= 237;
          2: value = 1;
          3: value = r % 2 == 0;
          4: value = r == 238 && c == 238;
          5: value = (r == 237 && c == 0) || (r == 1 && c == 238) || (r == 0 && c == 238);
          default: value = c % 2 == 1;
        endcase
        info[r*239+c] = value;
      end
    mgw_model_encode(info, frame.code);
    frame.known_code = 1;
    frame.expect_clean = 1;
    frame.label = label;
    foreach (frame.llr[i]) frame.llr[i] = mgw_frame::signed_llr(frame.code[i], $urandom_range(31, 1));
    return frame;
  endfunction

  // Check the fields of a status word against the rules that need no model
  function void check_status(mgw_result result, int expected_seq);
    bit [31:0] status = result.status;
    mgw_cfg    cfg = result.expected.cfg;
    int        halves = status[`MGW_STS_HALVES];
    int        fails = status[`MGW_STS_FAILS];
    if (status[15:0] != 16'(expected_seq))
      $fatal(1, "status: seq %0d, expected %0d", status[15:0], expected_seq);
    if (status[31] !== 1'b0) $fatal(1, "status: reserved bit set in 0x%08h", status);
    if (halves < 2 || halves > 2 * cfg.iters)
      $fatal(1, "status: %0d halves with %0d iterations", halves, cfg.iters);
    if (status[`MGW_STS_EARLY] && (!cfg.early || halves == 2 * cfg.iters))
      $fatal(1, "status: early stop after %0d halves, %s", halves, cfg.text());
    if (!status[`MGW_STS_EARLY] && halves != 2 * cfg.iters)
      $fatal(1, "status: %0d halves without an early stop, %s", halves, cfg.text());
    if (fails > 256) $fatal(1, "status: %0d fails", fails);
    if (fails != 0 && !status[`MGW_STS_UNCORR])
      $fatal(1, "status: %0d fails without the uncorrectable flag", fails);
  endfunction

  task test_status();
    longint unsigned delta[`MGW_COUNTERS];
    mgw_frame        chosen[int];
    mgw_cfg          chosen_cfg[int];
    mgw_frame        frames[$];
    mgw_cfg          cfg;
    int              res[24];
    longint unsigned digest;
    int              first_seq;
    int              seen[9];
    env.watchdog = 120000;

    // Find a frame for every count of halves with early stop on. Weights above the largest
    // |L| keep a corrected strong error from changing y in every later half, and a first
    // weight of 1 holds the stop back past iteration 1.
    cfg = new();
    chosen[2] = top.codeword_frame(1, 31, "codeword");
    chosen_cfg[2] = cfg;
    for (int attempt = 0; attempt < 240 && chosen.size() < 7; attempt++) begin
      mgw_frame frame;
      cfg = new();
      cfg.w = '{8, 8, 8, 8, 8, 8};
      if (attempt % 3 == 1) cfg.w[0] = 1;
      if (hard) frame = top.channel_frame(0, $urandom_range(900, 500));
      else
        case (attempt % 3)
          0: frame = top.channel_frame(0, $urandom_range(720, 400));
          1: frame = top.channel_frame(0, $urandom_range(750, 450));
          default: frame = top.channel_frame(0, $urandom_range(760, 600));
        endcase
      model_run(cfg, frame, res, digest);
      if (!chosen.exists(res[RES_HALVES])) begin
        frame.label = $sformatf("%0d halves", res[RES_HALVES]);
        chosen[res[RES_HALVES]] = frame;
        chosen_cfg[res[RES_HALVES]] = cfg;
        $display("status: attempt %0d runs %0d halves", attempt, res[RES_HALVES]);
      end
    end
    for (int h = 2; h <= 8; h++) begin
      if (!chosen.exists(h)) $fatal(1, "status: no frame found that runs %0d halves", h);
      frames.delete();
      frames.push_back(chosen[h]);
      set_and_send_all(frames, chosen_cfg[h]);
    end

    // Fail every codeword of the last half, in the soft build by vetoing every flip
    begin
      mgw_frame noise = new();
      cfg = new();
      if (!hard) begin
        cfg.iters  = 1;
        cfg.window = 1;
        cfg.t      = '{0, 0, 0, 0, 0, 0};
      end
      noise.label = hard ? "random bits" : "every codeword fails";
      foreach (noise.llr[i]) noise.llr[i] = $urandom_range(1, 0) ? 31 : -32;
      model_run(cfg, noise, res, digest);
      if (!hard && res[RES_FAILS] != 256) $fatal(1, "status: the model gives %0d fails", res[RES_FAILS]);
      frames.delete();
      frames.push_back(noise);
      set_and_send_all(frames, cfg);
      frames.delete();
    end

    // Send information patterns that mark rows 0, 1, 237, 238 and columns 0, 238 under backpressure
    for (int kind = 0; kind < 7; kind++)
      frames.push_back(pattern_frame(kind, $sformatf("pattern %0d", kind)));
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_percent = 70;
    foreach (frames[i]) frames[i].gap_before = 100;
    cfg = new();
    set_and_send_all(frames, cfg);
    env.sink.mode = SINK_BURSTS;
    env.sink.burst_max = 60;
    for (int kind = 0; kind < 4; kind++) begin
      mgw_frame frame = pattern_frame(kind + 3, "pattern under bursts");
      frame.gap_before = 120;
      env.src.send(frame);
    end
    finish(env.src.sent.size(), delta);
    env.sink.mode = SINK_READY;

    // Check every status word by the rules
    first_seq = env.results[0].expected.seq;
    seen = '{default: 0};
    foreach (env.results[i]) begin
      check_status(env.results[i], first_seq + i);
      seen[env.results[i].status[`MGW_STS_HALVES]]++;
    end
    for (int h = 2; h <= 8; h++)
      if (seen[h] == 0) $fatal(1, "status: no output frame ran %0d halves", h);
    if (!hard && env.results[7].status[`MGW_STS_FAILS] != 256)
      $fatal(1, "status: fails %0d where every codeword failed",
             env.results[7].status[`MGW_STS_FAILS]);
    $display("status: %0d frames, halves 2 to 8 each seen, every field checked, fails of the noise frame %0d",
             env.results.size(), env.results[7].status[`MGW_STS_FAILS]);
  endtask

  task set_and_send_all(mgw_frame frames[$], mgw_cfg cfg);
    top.set_cfg(cfg);
    foreach (frames[i]) begin
      $display("%s: %s, %s", top.name, frames[i].label, cfg.text());
      env.src.send(frames[i]);
    end
  endtask

  // Registers and monitor

  // Land a register write at offset edges from the start-of-frame edge (negative is before)
  task write_at_sof(mgw_frame frame, bit [11:0] address, bit [31:0] data, int offset);
    bit [31:0] unused;
    bit        error;
    frame.gap_before = offset <= 1 ? 1 - offset : 0;
    fork
      env.src.send(frame);
      begin
        if (offset > 1) repeat (offset - 1) @(posedge vif.clk);
        env.apb.transfer(1'b1, address, data, 4'hF, unused, error);
      end
    join
  endtask

  task expect_halves(int index, int halves, string what);
    if (env.results[index].status[`MGW_STS_HALVES] != halves)
      $fatal(1, "%s: frame %0d ran %0d halves, expected %0d", what, index,
             env.results[index].status[`MGW_STS_HALVES], halves);
  endtask

  task expect_irq_bit(int index, bit value, string what);
    bit [31:0] data;
    top.read_reg(12'h030, data);
    if (data[index] !== value || data[31:5] !== 0)
      $fatal(1, "irq: %s, IRQ_STATUS 0x%08h, bit %0d expected %b", what, data, index, value);
  endtask

  task expect_irq_line(bit value, string what);
    repeat (2) @(posedge vif.clk);
    if (vif.irq !== value) $fatal(1, "irq: %s, irq is %b", what, vif.irq);
  endtask

  // Raise one interrupt bit and walk its mask and clear rules
  task irq_walk(int index, string what);
    $display("irq: bit %0d, %s", index, what);
    expect_irq_bit(index, 1, what);
    env.apb.write(12'h030, 32'h1F & ~(32'h1 << index));
    expect_irq_bit(index, 1, {what, ", other bits cleared"});
    env.apb.write(12'h034, 32'h1F & ~(32'h1 << index));
    expect_irq_line(0, {what, ", masked"});
    env.apb.write(12'h034, 32'hFFFF_FFE0 | (32'h1 << index));
    expect_irq_line(1, {what, ", enabled"});
    env.apb.write(12'h030, 32'h1 << index, 4'hE);
    expect_irq_bit(index, 1, {what, ", cleared without pstrb[0]"});
    env.apb.write(12'h030, 32'h1 << index);
    expect_irq_bit(index, 0, {what, ", cleared"});
    expect_irq_line(0, {what, ", cleared"});
    env.apb.write(12'h030, 32'h1 << index);
    expect_irq_bit(index, 0, {what, ", written once more"});
    env.apb.write(12'h034, 32'h0);
  endtask

  task test_regs_monitor();
    mgw_cfg          long_cfg = new();
    mgw_cfg          short_cfg = new();
    mgw_cfg          mid_cfg = new();
    longint unsigned delta[`MGW_COUNTERS];
    bit [31:0]       data;
    bit [31:0]       snapshot;
    bit [11:0]       reserved[10] = '{12'h104, 12'h108, 12'h1F8, 12'h1FC, 12'h102, 12'h400, 12'h800,
                                      12'hFFC, 12'h0CE, 12'h01E};
    int              index = 0;
    env.watchdog = 120000;
    long_cfg.early = 0;
    short_cfg.early = 0;
    short_cfg.iters = 1;
    mid_cfg.early = 0;
    mid_cfg.iters = 2;

    // Read reserved addresses and write them without effect
    $display("regs: reserved addresses");
    foreach (reserved[i]) begin
      env.apb.write(reserved[i], 32'hFFFF_FFFF);
      if (!env.apb.last_error) $fatal(1, "regs: write to 0x%03h gave no pslverr", reserved[i]);
      top.read_reg(reserved[i], data);
      if (!env.apb.last_error || data !== 0)
        $fatal(1, "regs: read of 0x%03h gave 0x%08h, pslverr %b", reserved[i], data,
               env.apb.last_error);
    end
    for (bit [11:0] address = 12'h000; address <= 12'h100; address += 4) top.read_reg(address, data);

    // Write each byte of the configuration alone, with reductions and clamps
    $display("regs: partial strobes");
    env.apb.write(12'h008, 32'hFFFF_FE00, 4'b0010);
    env.apb.write(12'h008, 32'h0000_0070, 4'b0001);
    env.apb.write(12'h008, 32'h0000_0005, 4'b1101);
    env.apb.write(12'h00C, 32'h0000_00FF, 4'b1110);
    env.apb.write(12'h00C, 32'h0000_00B6, 4'b0001);
    env.apb.write(12'h010, 32'h001F_0000, 4'b0100);
    env.apb.write(12'h010, 32'h0B00_000F, 4'b1001);
    env.apb.write(12'h014, 32'h3F00_2A00, 4'b1010);
    for (bit [11:0] address = 12'h008; address <= 12'h014; address += 4) top.read_reg(address, data);
    top.expect_reg(12'h00C, 32'h0000_00B0, "SCALE keeps three leading ones");
    top.expect_reg(12'h010, 32'h0B1C_050E, "WEIGHTS by bytes");

    // Hold snapshots until the next SNAPSHOT write with bit 0 set
    $display("regs: snapshot semantics");
    env.baseline();
    top.set_cfg(long_cfg);
    env.src.send(top.channel_frame(0, 700));
    finish(1, delta);
    top.read_reg(12'h040 + 8 * CNT_FRAMES_OUT, snapshot);
    env.src.send(top.channel_frame(0, 700));
    finish(2, delta);
    top.expect_reg(12'h040 + 8 * CNT_FRAMES_OUT, snapshot + 1, "FRAMES_OUT after a snapshot");
    env.src.send(top.channel_frame(0, 700));
    while (env.results.size() < 3) @(posedge vif.clk);
    repeat (12) @(posedge vif.clk);
    top.expect_reg(12'h040 + 8 * CNT_FRAMES_OUT, snapshot + 1, "FRAMES_OUT without a snapshot");
    env.apb.write(12'h038, 32'hFFFF_FFFE);
    top.expect_reg(12'h040 + 8 * CNT_FRAMES_OUT, snapshot + 1, "FRAMES_OUT after SNAPSHOT bit 0 clear");
    top.expect_reg(12'h044 + 8 * CNT_FRAMES_OUT, 32'd0, "FRAMES_OUT high word");
    env.apb.write(12'h038, 32'h1);
    top.expect_reg(12'h040 + 8 * CNT_FRAMES_OUT, snapshot + 2, "FRAMES_OUT after a snapshot");

    // Commit at edges around a start of frame and tell the setting taken by its halves
    $display("regs: commit around a start of frame");
    env.baseline();
    top.set_cfg(long_cfg);
    env.src.send(top.channel_frame(0, 700));
    for (int offset = -2; offset <= 1; offset++) begin
      mgw_cfg new_cfg = offset % 2 ? long_cfg : short_cfg;
      top.set_cfg(new_cfg, 0);
      write_at_sof(top.channel_frame(0, 700), 12'h018, 32'h1, offset);
      env.src.send(top.channel_frame(0, 700));
    end

    // Write CTRL at edges around a start of frame that takes a pending commit
    $display("regs: shadow write around a start of frame");
    for (int offset = -1; offset <= 1; offset++) begin
      top.set_cfg(short_cfg);
      write_at_sof(top.channel_frame(0, 700), 12'h008, mid_cfg.ctrl_word(), offset);
      env.src.send(top.channel_frame(0, 700));
    end
    finish(15, delta);
    top.expect_reg(12'h008, mid_cfg.ctrl_word(), "CTRL after the shadow write");
    expect_halves(0, 2 * long_cfg.iters, "commit");
    for (int offset = -2; offset <= 1; offset++) begin
      mgw_cfg old_cfg = offset % 2 ? short_cfg : long_cfg;
      mgw_cfg new_cfg = offset % 2 ? long_cfg : short_cfg;
      expect_halves(index + 1, 2 * (offset < 0 ? new_cfg.iters : old_cfg.iters),
                    $sformatf("commit %0d edges from the start of frame", offset));
      expect_halves(index + 2, 2 * new_cfg.iters, "commit taken by the next frame");
      index += 2;
    end
    for (int offset = -1; offset <= 1; offset++) begin
      expect_halves(index + 1, 2 * (offset < 0 ? mid_cfg.iters : short_cfg.iters),
                    $sformatf("shadow write %0d edges from the start of frame", offset));
      expect_halves(index + 2, 2 * (offset < 0 ? mid_cfg.iters : short_cfg.iters),
                    "frame after the shadow write");
      index += 2;
    end

    // Let a one-beat frame take a pending commit, as every accepted start of frame does
    $display("regs: commit taken by an aborted frame");
    begin
      mgw_frame frame = top.channel_frame(0, 700, "one beat");
      frame.beats = 1;
      frame.tlast_beat = 0;
      top.set_cfg(long_cfg);
      env.src.send(top.channel_frame(0, 700));
      top.set_cfg(mid_cfg);
      env.src.send(frame);
      repeat (6) @(posedge vif.clk);
      top.expect_reg(12'h018, 32'h0, "COMMIT after a one-beat frame");
      top.expect_reg(12'h020, mid_cfg.ctrl_word(), "ACT_CTRL after a one-beat frame");
      env.src.send(top.channel_frame(0, 700));
      finish(17, delta);
      expect_halves(16, 2 * mid_cfg.iters, "frame after a one-beat frame took the commit");
    end

    // Start a frame while presetn is low, so that it takes the reset configuration
    $display("regs: start of frame during presetn");
    begin
      mgw_cfg          reset_cfg = new();
      mgw_frame        frame;
      int              res[24];
      longint unsigned digest;
      do begin
        frame = top.channel_frame(0, $urandom_range(480, 440), "during presetn");
        model_run(reset_cfg, frame, res, digest);
      end while (res[RES_HALVES] == 2 * mid_cfg.iters);
      env.baseline();
      fork
        begin
          vif.presetn <= 1'b0;
          repeat (4) @(posedge vif.clk);
          vif.presetn <= 1'b1;
        end
        begin
          frame.gap_before = 1;
          env.src.send(frame);
        end
      join
      while (env.results.size() < 1) @(posedge vif.clk);
      expect_halves(0, res[RES_HALVES], "frame started during presetn");
      top.expect_reg(12'h020, reset_cfg.ctrl_word(), "ACT_CTRL after presetn");
      repeat (12) @(posedge vif.clk);
      env.baseline();
    end

    // Raise every interrupt bit that traffic can reach
    env.apb.write(12'h030, 32'h1F);
    begin
      mgw_frame frame = top.channel_frame(0, 700, "one beat");
      frame.beats = 1;
      frame.tlast_beat = 0;
      env.src.send(frame);
      repeat (8) @(posedge vif.clk);
      irq_walk(1, "framing error");
    end
    begin
      mgw_frame noise = new();
      noise.label = "noise";
      foreach (noise.llr[i]) noise.llr[i] = $urandom_range(1, 0) ? 31 : -32;
      env.baseline();
      top.set_cfg(long_cfg);
      env.src.send(noise);
      finish(1, delta);
      if (!env.results[0].status[`MGW_STS_UNCORR]) $fatal(1, "irq: noise frame not uncorrectable");
      irq_walk(2, "uncorrectable frame");
    end
    begin
      env.baseline();
      env.sink.hold = 1;
      for (int i = 0; i < 7; i++) env.src.send(top.channel_frame(0, 700));
      repeat (200) @(posedge vif.clk);
      env.sink.hold = 0;
      env.drain(500);
      env.check_accounting(delta);
      if (delta[CNT_DROP_SOF] + delta[CNT_DROP_DECODE] == 0)
        $fatal(1, "irq: no frame dropped behind a held egress");
      irq_walk(0, "frame dropped");
    end
    begin
      longint unsigned before_frames;
      longint unsigned before_errors;
      bit [31:0]       low;
      env.apb.write(12'h038, 32'h1);
      top.read_reg(12'h040 + 8 * CNT_ENC_FRAMES, low);
      before_frames = low;
      top.read_reg(12'h040 + 8 * CNT_ENC_FRAMING_ERR, low);
      before_errors = low;
      vif.enc_out_tready <= 1'b1;
      vif.enc_in_tvalid <= 1'b1;
      vif.enc_in_tdata <= '0;
      vif.enc_in_tuser <= 1'b1;
      vif.enc_in_tlast <= 1'b1;
      do @(posedge vif.clk); while (!vif.enc_in_tready);
      vif.enc_in_tvalid <= 1'b0;
      vif.enc_in_tuser <= 1'b0;
      vif.enc_in_tlast <= 1'b0;
      repeat (200) @(posedge vif.clk);
      env.apb.write(12'h038, 32'h1);
      top.expect_reg(12'h040 + 8 * CNT_ENC_FRAMES, before_frames + 1, "ENC_FRAMES");
      top.expect_reg(12'h040 + 8 * CNT_ENC_FRAMING_ERR, before_errors + 1, "ENC_FRAMING_ERR");
      irq_walk(4, "encoder framing error");
    end
    expect_irq_bit(3, 0, "no counter saturated");

    // Start transfers during each reset and in the cycle it ends
    $display("regs: transfers across resets");
    begin
      bit [31:0] unused;
      bit        error;
      fork
        env.apb.transfer(1'b1, 12'h008, 32'h0000_0013, 4'hF, unused, error);
        begin
          vif.presetn <= 1'b0;
          repeat (4) @(posedge vif.clk);
          vif.presetn <= 1'b1;
        end
      join
      top.expect_reg(12'h008, 32'h0000_0013, "CTRL written across presetn");
      top.expect_reg(12'h040 + 8 * CNT_FRAMES_OUT, 32'd0, "FRAMES_OUT snapshot after presetn");
      vif.presetn <= 1'b0;
      repeat (3) @(posedge vif.clk);
      vif.presetn <= 1'b1;
      env.apb.transfer(1'b0, 12'h000, 32'd0, 4'd0, data, error);
      if (data !== 32'h4D475746) $fatal(1, "regs: ID read 0x%08h as presetn ends", data);
      top.expect_reg(12'h008, 32'h0000_0144, "CTRL after presetn");
      vif.rst_n <= 1'b0;
      env.apb.transfer(1'b1, 12'h008, 32'h0000_0032, 4'hF, unused, error);
      top.expect_reg(12'h008, 32'h0000_0032, "CTRL during rst_n");
      env.apb.transfer(1'b1, 12'h018, 32'h1, 4'hF, unused, error);
      vif.rst_n <= 1'b1;
      env.apb.transfer(1'b0, 12'h018, 32'd0, 4'd0, data, error);
      if (data !== 32'h1) $fatal(1, "regs: COMMIT read 0x%08h as rst_n ends", data);
    end
    env.baseline();
    env.src.send(top.channel_frame(0, 700));
    finish(1, delta);
    expect_halves(0, 4, "first frame after both resets");
  endtask

  // Iterations, early stop and slot phase

  // Require decisions and status to agree with early stop on and off
  task compare_early(int first_on, int first_off, int count);
    for (int i = 0; i < count; i++) begin
      mgw_result on = env.results[first_on+i];
      mgw_result off = env.results[first_off+i];
      for (int b = 0; b < INFO_BITS; b++)
        if (on.info[b] != off.info[b]) $fatal(1, "early stop: frame %0d decisions differ", i);
      if (on.status[31:21] != off.status[31:21])
        $fatal(1, "early stop: frame %0d status 0x%08h on, 0x%08h off", i, on.status, off.status);
      if (on.latency != off.latency)
        $fatal(1, "early stop: frame %0d latency %0d on, %0d off", i, on.latency, off.latency);
    end
  endtask

  // Check that an early stop obeys the weight rule of the soft build
  function void check_weight_rule(mgw_result result);
    mgw_cfg cfg = result.expected.cfg;
    int     halves = result.status[`MGW_STS_HALVES];
    int     stop_half = halves - 1;
    if (hard || !result.status[`MGW_STS_EARLY]) return;
    for (int later = stop_half + 1; later <= 2 * cfg.iters - 1; later++)
      if (cfg.w[(later-1)/2] < cfg.w[(stop_half-1)/2])
        $fatal(1, "early stop: stopped after half %0d with a lower weight in half %0d, %s",
               stop_half, later, cfg.text());
  endfunction

  task test_iters_early();
    longint unsigned delta[`MGW_COUNTERS];
    int              weight_sets[3][4] = '{'{5, 5, 6, 8}, '{12, 8, 6, 5}, '{5, 8, 8, 6}};
    int              sets = hard ? 1 : 3;
    int              phases[16];
    int              stopped = 0;
    int              target_phase = 0;
    env.watchdog = 200000;
    phases = '{default: 0};
    for (int set = 0; set < sets; set++)
      for (int iters = (set == 0 ? 1 : 4); iters <= 4; iters++) begin
        mgw_frame frames[$];
        int       first = env.results.size();
        int       window = $urandom_range(4, 0);
        frames.push_back(top.codeword_frame(1, 31, "codeword"));
        frames.push_back(top.channel_frame(0, hard ? 800 : 600, "clean channel"));
        frames.push_back(top.channel_frame(0, hard ? 700 : 470, "noisy channel"));
        for (int early = 1; early >= 0; early--) begin
          mgw_cfg cfg = new();
          cfg.iters  = iters;
          cfg.window = window;
          cfg.early  = early;
          for (int k = 0; k < 4; k++) cfg.w[k] = weight_sets[set][k];
          cfg.normalise();
          top.set_cfg(cfg);
          foreach (frames[i]) begin
            int phase = int'(env.cyc - env.reset_release + 1) % 16;
            frames[i].gap_before = (target_phase - phase + 16) % 16;
            target_phase = (target_phase + 1) % 16;
            frames[i].scatter_idle($urandom_range(`MGW_IDLE_MAX, 0));
            $display("iterations: %s, %s", frames[i].label, cfg.text());
            env.src.send(frames[i]);
          end
        end
        finish(first + 2 * frames.size(), delta);
        compare_early(first, first + frames.size(), frames.size());
        for (int i = first; i < env.results.size(); i++) begin
          check_status(env.results[i], env.results[first].expected.seq + i - first);
          check_weight_rule(env.results[i]);
          phases[int'(env.results[i].expected.t_sof - env.reset_release) % 16]++;
          stopped += env.results[i].status[`MGW_STS_EARLY];
        end
        if (set == 1 && !hard)
          for (int i = first; i < first + frames.size(); i++)
            if (env.results[i].status[`MGW_STS_EARLY])
              $fatal(1, "early stop: stopped with falling weights");
        if (hard || set == 0)
          if (env.results[first].status[`MGW_STS_HALVES] != 2)
            $fatal(1, "early stop: codeword frame ran %0d halves",
                   env.results[first].status[`MGW_STS_HALVES]);
      end
    $display("iterations: %0d frames, %0d stopped early, start phases %p", env.results.size(),
             stopped, phases);
    foreach (phases[p])
      if (phases[p] == 0) $fatal(1, "iterations: no frame started at slot phase %0d", p);

    // Let a row swing between two codewords without decoder flips. The channel holds a
    // weight-6 codeword against the all-zero columns, so y differs from h in every even half
    // after the first, which must hold the early stop back.
    if (!hard) begin
      mgw_frame frame = flat_frame(31, "row swinging between codewords");
      mgw_cfg   cfg = new();
      int       positions[5];
      int       row = $urandom_range(238, 0);
      int       first = env.results.size();
      top.weight_six_in_info(positions);
      foreach (positions[i]) frame.set_llr(row, positions[i], -32);
      frame.set_llr(row, 255, -32);
      frame.expect_clean = 1;
      cfg.window = 0;
      cfg.early  = 1;
      cfg.w      = '{5, 5, 5, 5, 5, 5};
      send_with(cfg, frame);
      finish(first + 1, delta);
      if (env.results[first].status[`MGW_STS_HALVES] != 8 || env.results[first].status[`MGW_STS_EARLY])
        $fatal(1, "early stop: swinging row gave status 0x%08h, 8 halves without a stop expected",
               env.results[first].status);
      $display("iterations: row %0d swinging between codewords ran 8 halves", row);
    end

    // Require the hard build to ignore scale, weights, thresholds and window
    if (hard) begin
      mgw_frame frames[$];
      mgw_cfg   cfg = new();
      int       first = env.results.size();
      for (int i = 0; i < 3; i++) frames.push_back(top.channel_frame(0, 650 + 50 * i, "hard settings"));
      for (int pass = 0; pass < 2; pass++) begin
        if (pass == 1) begin
          cfg.scale = 8'h01;
          cfg.w = '{12, 8, 6, 5, 5, 5};
          cfg.t = '{0, 0, 0, 0, 0, 0};
          cfg.normalise();
        end
        top.set_cfg(cfg);
        foreach (frames[i]) begin
          $display("iterations: %s, %s", frames[i].label, cfg.text());
          env.src.send(frames[i]);
        end
      end
      finish(first + 6, delta);
      for (int i = first; i < first + 3; i++) begin
        for (int b = 0; b < INFO_BITS; b++)
          if (env.results[i].info[b] != env.results[i+3].info[b])
            $fatal(1, "hard settings: frame %0d decisions depend on the soft settings", i - first);
        if (env.results[i].status[31:16] != env.results[i+3].status[31:16])
          $fatal(1, "hard settings: frame %0d status 0x%08h and 0x%08h", i - first,
                 env.results[i].status, env.results[i+3].status);
      end
      $display("iterations: hard build results do not depend on the soft settings");
    end
  endtask
endclass
