// Frame configuration and register images

function automatic int keep_three_ones(int value, int width);
  int kept = 0;
  int ones = 0;
  for (int bit_index = width - 1; bit_index >= 0; bit_index--) begin
    if (value[bit_index] && ones < 3) begin
      kept[bit_index] = 1'b1;
      ones++;
    end
  end
  return kept;
endfunction

class mgw_cfg;
  int mode = `MGW_RST_MODE;
  int iters = `MGW_RST_ITERS;
  int window = `MGW_RST_WINDOW;
  int early = `MGW_RST_ES;
  int scale = `MGW_RST_SCALE;
  int w[6] = '{`MGW_RST_W1, `MGW_RST_W2, `MGW_RST_W3, `MGW_RST_W4, `MGW_RST_W5, `MGW_RST_W6};
  int t[6] = '{`MGW_RST_T1, `MGW_RST_T2, `MGW_RST_T3, `MGW_RST_T4, `MGW_RST_T5, `MGW_RST_T6};

  function mgw_cfg copy();
    copy = new();
    copy.mode = mode;
    copy.iters = iters;
    copy.window = window;
    copy.early = early;
    copy.scale = scale;
    copy.w = w;
    copy.t = t;
  endfunction

  function int max_iters();
    return mode ? `MGW_ITERS_MAX_6 : `MGW_ITERS_MAX;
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
    string line;
    line = $sformatf("N=%0d l=%0d es=%0d scale=0x%02h w=%0d,%0d,%0d,%0d T=%0d,%0d,%0d,%0d", iters,
                     window, early, scale, w[0], w[1], w[2], w[3], t[0], t[1], t[2], t[3]);
    if (mode)
      line = $sformatf("mode 6 %s w56=%0d,%0d T56=%0d,%0d", line, w[4], w[5], t[4], t[5]);
    return line;
  endfunction

  // Build register images
  function bit [31:0] ctrl_word();
    bit [31:0] word = 0;
    word[2:0] = iters[2:0];
    word[6:4] = window[2:0];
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

  // Apply register writes with their reductions
  function void write_ctrl(bit [31:0] word);
    mode   = word[7];
    iters  = word[2:0];
    window = word[6:4];
    early  = word[8];
    if (iters == 0) iters = 1;
    if (iters > max_iters()) iters = max_iters();
    if (window > max_iters()) window = max_iters();
  endfunction

  function void write_scale(bit [31:0] word);
    scale = keep_three_ones(word[7:0], 8);
  endfunction

  function void write_weights(bit [31:0] word);
    for (int k = 0; k < 4; k++) w[k] = keep_three_ones(word[8*k+:5], 5);
  endfunction

  function void write_thresh(bit [31:0] word);
    for (int k = 0; k < 4; k++) t[k] = word[8*k+:6];
  endfunction

  function void write_iter56(bit [31:0] word);
    w[4] = keep_three_ones(word[4:0], 5);
    w[5] = keep_three_ones(word[12:8], 5);
    t[4] = word[21:16];
    t[5] = word[29:24];
  endfunction

  // Reduce values as a register write would
  function void normalise();
    write_ctrl(ctrl_word());
    write_scale(scale);
    write_weights(weights_word());
    write_iter56(iter56_word());
  endfunction
endclass
