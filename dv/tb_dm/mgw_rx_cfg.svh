// Decoder configuration of the system tests

class mgw_rx_dec_cfg;
  int mode = 0;
  int stair = 0;
  int iters = 4;
  int window = 4;
  int early = 1;
  int scale = 'h07;
  int w[6] = '{5, 5, 6, 8, 8, 8};
  int t[6] = '{6, 7, 11, 13, 13, 13};

  static function int keep_ones(int value, int width);
    int kept = 0;
    int ones = 0;
    for (int position = width - 1; position >= 0; position--) begin
      if (value[position] && ones < 3) begin
        kept[position] = 1'b1;
        ones++;
      end
    end
    return kept;
  endfunction

  function mgw_rx_dec_cfg copy();
    copy = new();
    copy.mode = mode;
    copy.stair = stair;
    copy.iters = iters;
    copy.window = window;
    copy.early = early;
    copy.scale = scale;
    copy.w = w;
    copy.t = t;
  endfunction

  function int iters_max();
    return mode ? 6 : 4;
  endfunction

  // Running mode: 0 four-iteration, 1 six-iteration, 2 staircase
  function int run_mode();
    return stair ? 2 : mode;
  endfunction

  // Idle allowance and latency of a frame with this configuration
  function int idle_allowance();
    if (stair) return `MGW_SC_GAP;
    return mode ? `MGW_IDLE_MAX_6 : `MGW_IDLE_MAX;
  endfunction

  function int latency();
    if (stair) return `MGW_LATENCY_S;
    return mode ? `MGW_LATENCY_6 : `MGW_LATENCY;
  endfunction

  function void randomize_fields(bit allow_early = 1, int new_mode = 0);
    mode = new_mode;
    iters = $urandom_range(iters_max(), 1);
    window = $urandom_range(iters_max(), 0);
    early = allow_early ? $urandom_range(1, 0) : 0;
    scale = keep_ones($urandom_range(8'h30, 8'h04), 8);
    for (int k = 0; k < 6; k++) begin
      w[k] = keep_ones($urandom_range(14, 1), 5);
      t[k] = $urandom_range(14, 3);
    end
  endfunction

  function void to_model(bit hard, output int model[24]);
    model = '{default: 0};
    model[0] = hard;
    model[1] = iters;
    model[2] = window;
    model[3] = early;
    model[4] = scale;
    for (int k = 0; k < 4; k++) begin
      model[5+k] = w[k];
      model[9+k] = t[k];
    end
    model[13] = mode;
    model[14] = w[4];
    model[15] = w[5];
    model[16] = t[4];
    model[17] = t[5];
  endfunction

  function string text();
    return $sformatf("mode %0s N=%0d l=%0d es=%0d scale=0x%02h w=%0d,%0d,%0d,%0d,%0d,%0d T=%0d,%0d,%0d,%0d,%0d,%0d",
                     stair ? "S" : mode ? "6" : "4", iters, window, early, scale, w[0], w[1], w[2], w[3], w[4], w[5],
                     t[0], t[1], t[2], t[3], t[4], t[5]);
  endfunction

  // Build register words
  function bit [31:0] ctrl_word();
    bit [31:0] word = 0;
    word[2:0] = iters[2:0];
    word[6:4] = window[2:0];
    word[3] = stair[0];
    word[7] = mode[0];
    word[8] = early[0];
    return word;
  endfunction

  function bit [31:0] scale_word();
    return {24'd0, scale[7:0]};
  endfunction

  function bit [31:0] weights_word();
    return {3'd0, w[3][4:0], 3'd0, w[2][4:0], 3'd0, w[1][4:0], 3'd0, w[0][4:0]};
  endfunction

  function bit [31:0] thresh_word();
    return {2'd0, t[3][5:0], 2'd0, t[2][5:0], 2'd0, t[1][5:0], 2'd0, t[0][5:0]};
  endfunction

  function bit [31:0] iter56_word();
    return {2'd0, t[5][5:0], 2'd0, t[4][5:0], 3'd0, w[5][4:0], 3'd0, w[4][4:0]};
  endfunction

  // Apply a register write with its reductions. The iteration and window limits follow the
  // mode bit written in the same byte, not the one in place before.
  function void write_ctrl(bit [31:0] word, bit [3:0] strobe = 4'hF);
    if (strobe[0]) begin
      int limit;
      if (word[3]) word[7] = 1'b0;
      limit  = word[7] ? 6 : 4;
      stair  = word[3];
      mode   = word[7];
      iters  = word[2:0];
      window = word[6:4];
      if (iters == 0) iters = 1;
      if (iters > limit) iters = limit;
      if (window > limit) window = limit;
    end
    if (strobe[1]) early = word[8];
  endfunction

  function void write_scale(bit [31:0] word);
    scale = keep_ones(word[7:0], 8);
  endfunction

  function void write_weights(bit [31:0] word);
    for (int k = 0; k < 4; k++) w[k] = keep_ones(word[8*k+:5], 5);
  endfunction

  function void write_thresh(bit [31:0] word);
    for (int k = 0; k < 4; k++) t[k] = word[8*k+:6];
  endfunction

  function void write_iter56(bit [31:0] word);
    w[4] = keep_ones(word[4:0], 5);
    w[5] = keep_ones(word[12:8], 5);
    t[4] = word[21:16];
    t[5] = word[29:24];
  endfunction
endclass
