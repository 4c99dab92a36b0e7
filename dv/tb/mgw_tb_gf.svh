// Component code arithmetic

class mgw_gf;
  static int exp_table[510];
  static int log_table[256];
  static bit built = 0;

  static function void build();
    int value = 1;
    if (built) return;
    for (int i = 0; i < 255; i++) begin
      exp_table[i] = value;
      exp_table[i+255] = value;
      log_table[value] = i;
      value = value << 1;
      if (value & 'h100) value = value ^ 'h11D;
    end
    built = 1;
  endfunction

  // Map a position below 255 to its locator
  static function int locator(int position);
    build();
    return exp_table[254-position];
  endfunction

  static function int locator_cube(int position);
    build();
    return exp_table[(3*(254-position))%255];
  endfunction

  static function int position_of(int locator_value);
    build();
    return 254 - log_table[locator_value];
  endfunction

  // Compute syndromes and parity (bit j is position j)
  static function void syndromes(bit [255:0] word, output int s1, output int s3,
                                 output bit parity);
    s1 = 0;
    s3 = 0;
    parity = ^word;
    for (int j = 0; j < 255; j++) begin
      if (word[j]) begin
        s1 = s1 ^ locator(j);
        s3 = s3 ^ locator_cube(j);
      end
    end
  endfunction

  static function bit is_codeword(bit [255:0] word);
    int  s1;
    int  s3;
    bit  parity;
    syndromes(word, s1, s3, parity);
    return s1 == 0 && s3 == 0 && !parity;
  endfunction

  // Complete three positions to a weight-6 codeword {a, b, c, d, e, 255}
  static function bit weight_six(int a, int b, int c, output int d, output int e);
    int partial = locator(a) ^ locator(b) ^ locator(c);
    int partial_cube = locator_cube(a) ^ locator_cube(b) ^ locator_cube(c);
    for (d = 0; d < 255; d++) begin
      int rest;
      if (d == a || d == b || d == c) continue;
      rest = partial ^ locator(d);
      if (rest == 0) continue;
      e = position_of(rest);
      if (e == a || e == b || e == c || e <= d) continue;
      if ((partial_cube ^ locator_cube(d) ^ locator_cube(e)) == 0) return 1;
    end
    return 0;
  endfunction
endclass
