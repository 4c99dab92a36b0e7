// Decoding datapath top-level tests

class mgw_datapath_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;

  // Row kinds of the degree test
  typedef enum int {
    ROW_CLEAN,
    ROW_ONE,
    ROW_ONE_PARITY,
    ROW_ONE_EDGE,
    ROW_TWO,
    ROW_TWO_PARITY,
    ROW_RETRY,
    ROW_TIE_BELOW,
    ROW_TIE_ABOVE,
    ROW_FOUR,
    ROW_ZERO,
    ROW_KINDS
  } row_kind_e;

  int kind_rows[ROW_KINDS];
  int kind_ok[ROW_KINDS];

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
      "degree_cases", "hard_degree_cases": test_degree_cases();
      "hidden_rows", "hard_hidden_rows": test_hidden_rows();
      default: taken = 0;
    endcase
  endtask

  // Draw distinct positions from low to high, in rising order
  function void draw_positions(int count, int low, int high, output int positions[8]);
    int drawn = 0;
    positions = '{default: -1};
    while (drawn < count) begin
      int candidate = $urandom_range(high, low);
      bit taken = 0;
      for (int i = 0; i < drawn; i++) if (positions[i] == candidate) taken = 1;
      if (!taken) begin
        int place = drawn;
        while (place > 0 && positions[place-1] > candidate) begin
          positions[place] = positions[place-1];
          place--;
        end
        positions[place] = candidate;
        drawn++;
      end
    end
  endfunction

  // Give a position the wrong sign
  function void set_error(mgw_frame frame, int row, int column, int magnitude);
    frame.set_llr(row, column, mgw_frame::signed_llr(!frame.code_bit(row, column), magnitude));
  endfunction

  // Give a position the right sign
  function void set_right(mgw_frame frame, int row, int column, int magnitude);
    frame.set_llr(row, column, mgw_frame::signed_llr(frame.code_bit(row, column), magnitude));
  endfunction

  // Plant the errors of one kind in a row
  function void plant_row(mgw_frame frame, int row, row_kind_e kind);
    int positions[8];
    int weakest;
    case (kind)
      ROW_CLEAN: ;
      ROW_ONE: begin
        draw_positions(1, 0, 254, positions);
        set_error(frame, row, positions[0], $urandom_range(5, 1));
      end
      ROW_ONE_PARITY: set_error(frame, row, 255, 3);
      ROW_ONE_EDGE: set_error(frame, row, $urandom_range(1, 0) ? 254 : 0, $urandom_range(5, 1));
      ROW_TWO: begin
        draw_positions(2, 0, 254, positions);
        for (int i = 0; i < 2; i++) set_error(frame, row, positions[i], $urandom_range(5, 1));
      end
      ROW_TWO_PARITY: begin
        draw_positions(1, 0, 254, positions);
        set_error(frame, row, positions[0], $urandom_range(5, 1));
        set_error(frame, row, 255, $urandom_range(5, 1));
      end
      ROW_RETRY: begin
        // Keep the errors below the threshold, so that the retry is never vetoed
        draw_positions(3, 0, 255, positions);
        weakest = $urandom_range(2, 0);
        for (int i = 0; i < 3; i++)
          set_error(frame, row, positions[i], i == weakest ? 1 : $urandom_range(5, 2));
      end
      ROW_TIE_BELOW: begin
        draw_positions(1, 0, 120, positions);
        set_right(frame, row, positions[0], 2);
        draw_positions(3, positions[0] + 1, 255, positions);
        for (int i = 0; i < 3; i++) set_error(frame, row, positions[i], 2);
      end
      ROW_TIE_ABOVE: begin
        int last;
        draw_positions(3, 0, 160, positions);
        last = positions[2];
        for (int i = 0; i < 3; i++) set_error(frame, row, positions[i], 2);
        set_right(frame, row, $urandom_range(255, last + 1), 2);
      end
      ROW_FOUR: begin
        draw_positions(4, 0, 255, positions);
        for (int i = 0; i < 4; i++) set_error(frame, row, positions[i], $urandom_range(6, 3));
      end
      ROW_ZERO: begin
        draw_positions(4, 0, 255, positions);
        for (int i = 0; i < 3; i++) frame.set_llr(row, positions[i], 0);
        set_error(frame, row, positions[3], 2);
      end
      default: ;
    endcase
  endfunction

  // Check the model's first row half against the lowest-index rule and count successes
  function void check_rows(mgw_frame frame, row_kind_e kinds[256], mgw_cfg cfg);
    int  lcfg[8];
    byte ch[256];
    byte st_in[256];
    byte st_out[256];
    int  flags[8];
    lcfg = '{hard, 1, cfg.w[0], cfg.t[0], cfg.window >= 1 && !hard, 0, 0, 0};
    for (int row = 0; row < 256; row++) begin
      int lowest = 8;
      int expected = 0;
      for (int column = 0; column < 256; column++) begin
        int x = frame.llr[row*256+column];
        int stored = hard ? int'(x < 0) : mgw_model_store_llr(x, cfg.scale);
        ch[column] = byte'(stored);
        st_in[column] = 0;
        if (!hard && (stored & 7) < lowest) begin
          lowest = stored & 7;
          expected = column;
        end
      end
      mgw_model_lane(lcfg, ch, st_in, st_out, flags);
      if (!hard && flags[5] != expected)
        $fatal(1, "degree cases: row %0d (%s) least reliable position %0d in the model, %0d by rule",
               row, kinds[row].name(), flags[5], expected);
      kind_rows[kinds[row]]++;
      kind_ok[kinds[row]] += flags[0];
    end
  endfunction

  // Build a frame of mixed row kinds, or of retries alone
  function mgw_frame degree_frame(bit retries_only, mgw_cfg cfg);
    mgw_frame  frame = top.codeword_frame(7, 7, retries_only ? "retry rows" : "degree rows");
    row_kind_e kinds[256];
    int        offset = $urandom_range(ROW_KINDS - 1, 0);
    for (int row = 0; row < 256; row++) begin
      kinds[row] = retries_only ? ROW_RETRY : row_kind_e'((row + offset) % ROW_KINDS);
      plant_row(frame, row, kinds[row]);
    end
    frame.expect_clean = 0;
    check_rows(frame, kinds, cfg);
    return frame;
  endfunction

  // Send every degree case through the row decoders, back to back and alone
  task test_degree_cases();
    int windows[2] = '{1, 2};
    int sent = 0;
    env.watchdog = 60000;
    foreach (windows[pass_index]) begin
      mgw_cfg   cfg = new();
      mgw_frame frames[$];
      cfg.scale  = 'h10;
      cfg.iters  = 2;
      cfg.window = windows[pass_index];
      cfg.early  = 0;
      cfg.w      = '{3, 4, 6, 8, 8, 8};
      cfg.t      = '{6, 6, 7, 7, 7, 7};
      cfg.normalise();
      kind_rows = '{default: 0};
      kind_ok   = '{default: 0};
      for (int i = 0; i < 2; i++) begin
        frames.push_back(degree_frame(0, cfg));
        frames.push_back(degree_frame(1, cfg));
      end
      for (int kind = 0; kind < ROW_KINDS; kind++) begin
        row_kind_e shown = row_kind_e'(kind);
        $display("degree cases: %s, %0d rows, %0d decoded in the first half of the model",
                 shown.name(), kind_rows[kind], kind_ok[kind]);
      end
      if (!hard && (2 * kind_ok[ROW_RETRY] < kind_rows[ROW_RETRY] ||
                    2 * kind_ok[ROW_TIE_ABOVE] < kind_rows[ROW_TIE_ABOVE]))
        $fatal(1, "degree cases: the retry decoded too few rows; construction did not hold");
      if (kind_ok[ROW_CLEAN] != kind_rows[ROW_CLEAN] || kind_ok[ROW_ONE] != kind_rows[ROW_ONE])
        $fatal(1, "degree cases: a clean or single-error row failed in the model");
      apply_cfg(cfg);
      $display("degree cases: %s, two frames back to back", cfg.text());
      env.src.send(frames[0]);
      env.src.send(frames[1]);
      $display("degree cases: two frames, each alone in the decoder");
      frames[2].gap_before = 900;
      frames[3].gap_before = 900;
      env.src.send(frames[2]);
      env.src.send(frames[3]);
      sent += 4;
    end
    env.expect_all_out(sent);
  endtask

  task apply_cfg(mgw_cfg cfg);
    top.set_cfg(cfg);
    repeat (4) @(posedge vif.clk);
  endtask

  // Hide weight-six patterns in rows, so that only the columns correct them
  task test_hidden_rows();
    int     positions[5];
    int     rows[8];
    int     halves;
    mgw_cfg cfg = new();
    env.watchdog = 40000;

    // Let the weight outvote the channel, so that a corrected bit stays corrected
    cfg.scale  = 'h10;
    cfg.iters  = 4;
    cfg.window = 0;
    cfg.early  = 1;
    cfg.w      = '{8, 8, 8, 8, 8, 8};
    cfg.normalise();
    apply_cfg(cfg);

    for (int frame_index = 0; frame_index < 4; frame_index++) begin
      mgw_frame frame = top.codeword_frame(6, 7, "hidden rows");
      int       hidden = frame_index % 2 == 0 ? 2 : 1;

      // Share one pattern between the rows, so that each of its columns sees as many errors
      draw_positions(hidden, 0, 254, rows);
      top.weight_six_in_info(positions);
      for (int side = 0; side < hidden; side++) begin
        for (int i = 0; i < 5; i++) set_error(frame, rows[side], positions[i], 7);
        set_error(frame, rows[side], 255, 7);
      end
      $display("hidden rows: frame %0d, %0d rows from %0d, columns %0d %0d %0d %0d %0d 255",
               frame_index, hidden, rows[0], positions[0], positions[1], positions[2],
               positions[3], positions[4]);
      frame.expect_clean = 1;
      frame.gap_before = 700;
      env.src.send(frame);
    end
    env.expect_all_out(4);

    // The rows hold codewords, so the columns correct and the next row half stops
    foreach (env.results[i]) begin
      halves = env.results[i].expected.res[RES_HALVES];
      $display("hidden rows: frame %0d stopped after %0d halves, status 0x%08h", i, halves,
               env.results[i].status);
      if (halves != 3 || !env.results[i].expected.res[RES_EARLY])
        $fatal(1, "hidden rows: model ran %0d halves; construction did not hold", halves);
    end
  endtask
endclass
