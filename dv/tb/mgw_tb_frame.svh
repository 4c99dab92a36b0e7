// Input frame and its timing

class mgw_frame;
  byte   llr[65536];
  byte   code[65536];
  bit    known_code = 0;
  bit    expect_clean = 0;
  string label = "frame";

  // Set beat timing and framing
  int    gap_before = 0;
  int    idle_after[128];
  int    beats = 128;
  int    tlast_beat = 127;
  bit    with_sof = 1;

  function new();
    idle_after = '{default: 0};
  endfunction

  // Draw a frame from the model's channel
  function void from_channel(int kind, int snr_cdb, int seed);
    mgw_model_channel(kind, snr_cdb, seed, code, llr);
    known_code = 1;
  endfunction

  // Encode random information with random magnitudes
  function void from_codeword(int magnitude_low, int magnitude_high);
    byte info[57121];
    foreach (info[i]) info[i] = $urandom_range(1, 0);
    mgw_model_encode(info, code);
    known_code = 1;
    foreach (llr[i]) llr[i] = signed_llr(code[i], $urandom_range(magnitude_high, magnitude_low));
  endfunction

  // Give value's sign to a magnitude of 0 to 32
  static function byte signed_llr(byte value, int magnitude);
    if (value != 0) begin
      if (magnitude == 0) magnitude = 1;
      return byte'(-magnitude);
    end
    if (magnitude > 31) magnitude = 31;
    return byte'(magnitude);
  endfunction

  function void set_llr(int row, int column, int value);
    llr[row*256+column] = byte'(value);
  endfunction

  function bit code_bit(int row, int column);
    return code[row*256+column] != 0;
  endfunction

  // Scatter idle cycles inside the frame
  function void scatter_idle(int total);
    idle_after = '{default: 0};
    for (int i = 0; i < total; i++) idle_after[$urandom_range(126, 0)]++;
  endfunction

  function int idle_inside();
    int total = 0;
    for (int k = 0; k < beats - 1 && k < 127; k++) total += idle_after[k];
    return total;
  endfunction
endclass
