// Demapper table

class mgw_dm_table;
  bit [5:0]  mag[4][8];
  bit [15:0] point[64];
  bit [3:0]  shift;
  bit        stair;

  function mgw_dm_table copy();
    mgw_dm_table other = new();
    other.mag   = mag;
    other.point = point;
    other.shift = shift;
    other.stair = stair;
    return other;
  endfunction

  // Register words
  function bit [31:0] mag_word(int dim, int half);
    bit [31:0] word = '0;
    for (int k = 0; k < 4; k++) word[8*k+:6] = mag[dim][4*half+k];
    return word;
  endfunction

  function bit [31:0] point_word(int label);
    return {16'd0, point[label]};
  endfunction

  function bit [31:0] ctrl_word();
    return {27'd0, stair, shift};
  endfunction

  // Take register writes as the register file keeps them
  function void write_mag_word(int dim, int half, bit [31:0] word);
    for (int k = 0; k < 4; k++) mag[dim][4*half+k] = 6'(mgw_dm_dpi_keep_ones(int'(word[8*k+:6])));
  endfunction

  // Load into a model slot and back
  function void to_model(int slot);
    mgw_dm_dpi_clear(slot);
    for (int d = 0; d < 4; d++)
      for (int j = 0; j < 8; j++) mgw_dm_dpi_set_mag(slot, d, j, int'(mag[d][j]));
    for (int i = 0; i < 64; i++) mgw_dm_dpi_set_point(slot, i, int'(point[i]));
    mgw_dm_dpi_set_shift(slot, int'(shift));
  endfunction

  function void from_model(int slot);
    for (int d = 0; d < 4; d++)
      for (int j = 0; j < 8; j++) mag[d][j] = 6'(mgw_dm_dpi_get_mag(slot, d, j));
    for (int i = 0; i < 64; i++) point[i] = 16'(mgw_dm_dpi_get_point(slot, i));
    shift = 4'(mgw_dm_dpi_get_shift(slot));
  endfunction

  // Load a format of the model: 0 PM-8QAM, 1 ring-switched 4D, 2 random from the seed
  function void from_format(int format, int seed, int slot = 3);
    mgw_dm_dpi_format(slot, format, seed);
    from_model(slot);
  endfunction

  // Draw magnitudes, entries and shift, with raw magnitudes that the register file trims
  function void randomize_raw(output bit [5:0] raw[4][8]);
    for (int d = 0; d < 4; d++)
      for (int j = 0; j < 8; j++) begin
        raw[d][j] = 6'($urandom_range(63, 0));
        mag[d][j] = 6'(mgw_dm_dpi_keep_ones(int'(raw[d][j])));
      end
    foreach (point[i]) point[i] = 16'($urandom);
    shift = 4'($urandom_range(15, 0));
  endfunction

  function string text();
    return $sformatf("shift %0d, XI magnitudes %0d %0d %0d %0d %0d %0d %0d %0d", shift,
                     mag[0][0], mag[0][1], mag[0][2], mag[0][3], mag[0][4], mag[0][5],
                     mag[0][6], mag[0][7]);
  endfunction
endclass
