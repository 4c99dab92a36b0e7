// Encoder testbench parts

import "DPI-C" mgw_enc_model_frame_dpi = function void mgw_enc_model_frame(
  input  byte info [],
  output byte code []
);

import "DPI-C" mgw_enc_model_awgn_dpi = function void mgw_enc_model_awgn(
  input  byte code    [],
  input  int  snr_cdb,
  input  int  seed,
  output byte llr     []
);

import "DPI-C" function void mgw_enc_sc_block_packed(
  input  bit [127:0] previous[128],
  input  bit [110:0] info    [128],
  output bit [127:0] code    [128]
);

import "DPI-C" function void mgw_enc_sc_awgn(
  input  byte code    [16384],
  input  int  snr_cdb,
  input  int  seed,
  output byte llr     [16384]
);

localparam int ENC_BEATS_IN = `MGW_ENC_BEATS_IN;
localparam int ENC_BEATS_OUT = `MGW_ENC_BEATS_OUT;

// Staircase blocks
localparam int ENC_SC_BEATS = `MGW_SC_BEATS;
localparam int ENC_SC_ROWS = `MGW_SC_ROWS;
localparam int ENC_SC_INFO = `MGW_SC_INFO;
localparam int ENC_SC_BITS = ENC_SC_ROWS * ENC_SC_ROWS;
localparam int ENC_SC_INFO_BITS = ENC_SC_ROWS * ENC_SC_INFO;
`ifdef MGW_ENC_LAT_S
localparam int ENC_LAT_S = `MGW_ENC_LAT_S;
`else
localparam int ENC_LAT_S = -1;
`endif

// Encode a block against its chain's previous block, or a product frame, into its output beats
function automatic void mgw_enc_expect_beats(input bit stair, input bit chain_start,
                                             input bit [110:0] rows[ENC_SC_ROWS],
                                             input byte info[],
                                             inout bit [127:0] chain[ENC_SC_ROWS],
                                             output bit [511:0] beats[ENC_BEATS_OUT]);
  bit  [127:0] code     [ENC_SC_ROWS];
  byte         frame_info[INFO_BITS];
  byte         frame_code[FRAME_BITS];
  beats = '{default: '0};
  if (stair) begin
    if (chain_start) chain = '{default: '0};
    mgw_enc_sc_block_packed(chain, rows, code);
    chain = code;
    for (int k = 0; k < ENC_SC_BEATS; k++)
      beats[k] = {code[4*k+3], code[4*k+2], code[4*k+1], code[4*k]};
    return;
  end
  foreach (frame_info[i]) frame_info[i] = info[i];
  mgw_enc_model_frame(frame_info, frame_code);
  for (int k = 0; k < ENC_BEATS_OUT; k++)
    for (int c = 0; c < 256; c++) begin
      beats[k][c]     = frame_code[2*k*256+c][0];
      beats[k][256+c] = frame_code[(2*k+1)*256+c][0];
    end
endfunction

// Framing cases seen by the reference monitor
localparam int ENC_ERR_EARLY_TLAST = 0;
localparam int ENC_ERR_SOF_TLAST = 1;
localparam int ENC_ERR_NO_TLAST = 2;
localparam int ENC_ERR_CUT = 3;
localparam int ENC_STRAY = 4;
localparam int ENC_CASES = 5;

typedef class mgw_enc_tests;

class mgw_enc_frame;
  byte   info[INFO_BITS];
  string label = "enc";

  // Set beat timing and framing
  int    gap_before = 0;
  int    idle_after[ENC_BEATS_IN];
  int    beats = ENC_BEATS_IN;
  int    tlast_beat = ENC_BEATS_IN - 1;
  bit    with_sof = 1;
  bit    stair = 0;

  function new();
    idle_after = '{default: 0};
  endfunction

  // Draw information bits, one in density_percent on average
  function void fill(int density_percent = 50);
    if (density_percent == 50) begin
      bit [31:0] word;
      for (int i = 0; i < INFO_BITS; i++) begin
        if (i % 32 == 0) word = $urandom;
        info[i] = word[i%32];
      end
    end else
      foreach (info[i]) info[i] = $urandom_range(99, 0) < density_percent;
  endfunction

  function void scatter_idle(int total);
    idle_after = '{default: 0};
    for (int i = 0; i < total; i++)
      idle_after[$urandom_range((stair ? ENC_SC_BEATS : ENC_BEATS_IN) - 2, 0)]++;
  endfunction

  // Turn the frame into a staircase block of 32 beats
  function void make_block();
    stair      = 1;
    beats      = ENC_SC_BEATS;
    tlast_beat = ENC_SC_BEATS - 1;
    for (int i = ENC_SC_INFO_BITS; i < INFO_BITS; i++) info[i] = 0;
  endfunction

  // Stop after beat count beats, with tlast on beat last or on none (-1)
  function void cut(int count, int last);
    beats = count;
    tlast_beat = last;
  endfunction
endclass

// Information stream source
class mgw_enc_source;
  virtual mgw_tb_if vif;
  int               beats_sent = 0;
  bit               stop = 0;

  function new(virtual mgw_tb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.enc_in_tvalid <= 1'b0;
    vif.enc_in_tuser  <= 1'b0;
    vif.enc_in_tlast  <= 1'b0;
  endfunction

  // Drive one beat and hold it until taken or stopped
  task put_beat(mgw_enc_frame frame, int beat);
    bit [477:0] data;
    if (frame.stair) begin
      data = '0;
      for (int i = 0; i < 4; i++)
        for (int c = 0; c < ENC_SC_INFO; c++)
          data[ENC_SC_INFO*i+c] = frame.info[(4*beat+i)*ENC_SC_INFO+c][0];
      put_data(frame, beat, data);
      return;
    end
    for (int c = 0; c < 239; c++) begin
      data[c] = frame.info[2*beat*239+c][0];
      if (beat < ENC_BEATS_IN - 1) data[239+c] = frame.info[(2*beat+1)*239+c][0];
    end

    // Fill the ignored upper field of beat 119 with noise
    if (beat == ENC_BEATS_IN - 1) begin
      bit [31:0] word;
      for (int c = 0; c < 239; c++) begin
        if (c % 32 == 0) word = $urandom;
        data[239+c] = word[c%32];
      end
    end

    put_data(frame, beat, data);
  endtask

  task put_data(mgw_enc_frame frame, int beat, bit [477:0] data);
    vif.enc_in_tvalid <= 1'b1;
    vif.enc_in_tdata  <= data;
    vif.enc_in_tuser  <= (beat == 0 && frame.with_sof);
    vif.enc_in_tlast  <= (beat == frame.tlast_beat);
    do @(posedge vif.clk); while (!(vif.enc_in_tready && vif.rst_n) && !stop);
    if (!stop) beats_sent++;
  endtask

  task send(mgw_enc_frame frame);
    if (frame.gap_before > 0) begin
      idle();
      repeat (frame.gap_before) @(posedge vif.clk);
    end
    for (int beat = 0; beat < frame.beats && !stop; beat++) begin
      put_beat(frame, beat);
      if (beat < frame.beats - 1 && frame.idle_after[beat] > 0) begin
        idle();
        repeat (frame.idle_after[beat]) @(posedge vif.clk);
      end
    end
    idle();
  endtask
endclass

// Coded stream sink
class mgw_enc_sink;
  virtual mgw_tb_if vif;
  mgw_sink_mode_e   mode = SINK_READY;
  int               ready_percent = 70;
  int               burst_max = 40;
  bit               hold = 0;
  int               stall_left = 0;

  function new(virtual mgw_tb_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      bit ready;
      @(posedge vif.clk);
      case (mode)
        SINK_READY:  ready = 1'b1;
        SINK_RANDOM: ready = $urandom_range(99, 0) < ready_percent;
        default: begin
          if (stall_left > 0) stall_left--;
          else if ($urandom_range(99, 0) < 4) stall_left = $urandom_range(burst_max, 1);
          ready = stall_left == 0;
        end
      endcase
      vif.enc_out_tready <= ready && !hold;
    end
  endtask
endclass

// Expected coded frame
class mgw_enc_expect;
  int     index;
  byte    info[INFO_BITS];
  byte    code[FRAME_BITS];
  int     beats_in = 0;
  longint t_in[ENC_BEATS_IN];
  bit     complete = 0;
  int     errors = 0;
  bit     stair = 0;
  bit     chain_start = 0;
  int     chain_index = 0;

  function int beats_in_max();
    return stair ? ENC_SC_BEATS : ENC_BEATS_IN;
  endfunction

  function int beats_out();
    return stair ? ENC_SC_BEATS : ENC_BEATS_OUT;
  endfunction
endclass

// Coded frame as seen on m_axis_enc
class mgw_enc_seen;
  mgw_enc_expect expected;
  byte           code[FRAME_BITS];
  longint        t_first;
  longint        t_last;
endclass

// Reference monitor and scoreboard
class mgw_enc_env;
  virtual mgw_tb_if vif;
  mgw_enc_source    src;
  mgw_enc_sink      sink;
  mgw_apb           apb;
  longint           cyc = 0;
  bit               verbose = 0;
  bit               check_syndromes = 0;

  // Track input framing
  bit               in_frame = 0;
  mgw_enc_expect    current;
  int               started = 0;
  longint           last_in_beat = 0;
  longint           last_sof = -1;
  longint           last_release = -1;
  longint           tlast_cycles[$];
  longint           ready_low_cycles[$];
  longint           closed_from[$];
  longint           closed_to[$];
  bit               hold_pending = 0;
  bit               rst_n_prev = 0;

  // Track the output stream
  mgw_enc_expect    expect_q[$];
  int               out_beat = 0;
  bit               beat_valid = 0;
  longint           beat_t_valid = 0;
  longint           prev_accept = -1000;
  longint           ready_low_last = -1000;
  bit [511:0]       held_data;
  bit               held_user;
  bit               held_last;
  byte              out_code[FRAME_BITS];
  longint           out_t_first = 0;
  longint           last_out_beat = 0;

  // Results and counts since the baseline
  mgw_enc_seen      seen[$];
  int               framing_errors = 0;
  int               frames_out = 0;
  int               frames_flushed = 0;
  int               frames_cut = 0;
  int               exact_beats = 0;
  int               latency_max = 0;
  int               case_count[ENC_CASES];
  longint unsigned  base_frames = 0;
  longint unsigned  base_errors = 0;

  // Follow the staircase chain on both ports
  bit               stair_next = 0;
  bit               chain_fresh = 1;
  int               chain_blocks = 0;
  bit [127:0]       chain_code[128];
  bit [127:0]       seen_code[128];
  int               blocks_out = 0;
  int               rows_checked = 0;
  int               chain_starts_seen = 0;

  // Close the input at a mode change until the old mode's beats have left
  bit               mode_run = 0;
  longint           mode_close_start = -1;
  int               mode_close_index = -1;

  function new(virtual mgw_tb_if vif, mgw_apb apb);
    this.vif = vif;
    this.apb = apb;
    src      = new(vif);
    sink     = new(vif);
    case_count = '{default: 0};
  endfunction

  // Apply the framing rules to accepted beats
  function void framing_error(int kind, string reason);
    framing_errors++;
    current.errors++;
    case_count[kind]++;
    if (verbose) $display("[%0d] enc: frame %0d framing error (%s)", cyc, current.index, reason);
  endfunction

  function void finish_input();
    if (current.stair) encode_block(current);
    else mgw_enc_model_frame(current.info, current.code);
    current.complete = 1;
    in_frame = 0;
    if (verbose)
      $display("[%0d] enc: frame %0d closed after %0d beats, %0d errors", cyc, current.index,
               current.beats_in, current.errors);
  endfunction

  // Encode a block against the previous block of its chain with the model
  function void encode_block(mgw_enc_expect record);
    bit [110:0] info[128];
    bit [127:0] code[128];
    if (record.chain_start) chain_code = '{default: '0};
    for (int r = 0; r < ENC_SC_ROWS; r++)
      for (int c = 0; c < ENC_SC_INFO; c++) info[r][c] = record.info[r*ENC_SC_INFO+c][0];
    mgw_enc_sc_block_packed(chain_code, info, code);
    for (int r = 0; r < ENC_SC_ROWS; r++)
      for (int c = 0; c < ENC_SC_ROWS; c++) record.code[r*ENC_SC_ROWS+c] = code[r][c];
    chain_code = code;
  endfunction

  function void store_beat();
    int beat = current.beats_in;
    if (current.stair) begin
      for (int i = 0; i < 4; i++)
        for (int c = 0; c < ENC_SC_INFO; c++)
          current.info[(4*beat+i)*ENC_SC_INFO+c] = vif.enc_in_tdata[ENC_SC_INFO*i+c];
      current.t_in[beat] = cyc;
      current.beats_in++;
      return;
    end
    for (int c = 0; c < 239; c++) begin
      current.info[2*beat*239+c] = vif.enc_in_tdata[c];
      if (beat < ENC_BEATS_IN - 1) current.info[(2*beat+1)*239+c] = vif.enc_in_tdata[239+c];
    end
    current.t_in[beat] = cyc;
    current.beats_in++;
  endfunction

  function void start_frame();
    current = new();
    current.index = started++;
    current.stair = stair_next;

    // Restart the chain from a zero block after a reset or a product frame
    if (!stair_next) chain_fresh = 1;
    else begin
      current.chain_start = chain_fresh;
      if (chain_fresh) chain_blocks = 0;
      current.chain_index = chain_blocks++;
      chain_fresh = 0;
    end
    expect_q.push_back(current);
    in_frame = 1;
    last_sof = cyc;
  endfunction

  // Note the cycles of closed input that the framing rules give with the output ready
  function void close_input(int cycles);
    closed_from.push_back(cyc + 1);
    closed_to.push_back(cyc + cycles);
  endfunction

  // Close the input from the next cycle for at least one cycle, and up to the cycle in which
  // the last beat of the old mode leaves
  function void change_mode();
    mode_run = stair_next;
    mode_close_start = cyc + 1;
    if (expect_q.size() == 0) close_input(1);
    else mode_close_index = expect_q[$].index;
    if (verbose)
      $display("[%0d] enc: mode change to %s", cyc, stair_next ? "staircase" : "product");
  endfunction

  function void input_step();
    if (!(vif.enc_in_tvalid && vif.enc_in_tready)) return;
    last_in_beat = cyc;
    if ($isunknown({vif.enc_in_tuser, vif.enc_in_tlast, vif.enc_in_tdata}))
      $fatal(1, "enc: unknown bits on an accepted input beat");

    // Expect the input held while the output is stalled
    if (vif.enc_out_tvalid && !vif.enc_out_tready) hold_pending = 1;

    // Take a start of frame, cutting any frame in progress
    if (vif.enc_in_tuser[0]) begin
      if (in_frame) begin
        int cut_beat = current.beats_in;
        bit cut_stair = current.stair;
        framing_error(ENC_ERR_CUT, $sformatf("start of frame on beat %0d", cut_beat));
        finish_input();
        if (!cut_stair) close_input(vif.enc_in_tlast ? 256 - cut_beat : 129 - cut_beat);
        else close_input(vif.enc_in_tlast ? 64 - cut_beat : 33 - cut_beat);
      end else if (vif.enc_in_tlast) close_input(stair_next ? 31 : 127);
      if (stair_next != mode_run) change_mode();
      start_frame();
      store_beat();
      if (vif.enc_in_tlast) begin
        framing_error(ENC_ERR_SOF_TLAST, "start of frame with tlast");
        finish_input();
      end
      return;
    end

    // Discard beats outside a frame
    if (!in_frame) begin
      case_count[ENC_STRAY]++;
      return;
    end

    store_beat();
    if (!current.stair && (current.beats_in == ENC_BEATS_IN || vif.enc_in_tlast))
      close_input(128 - current.beats_in);
    if (current.stair && vif.enc_in_tlast && current.beats_in < ENC_SC_BEATS)
      close_input(ENC_SC_BEATS - current.beats_in);
    if (current.beats_in == current.beats_in_max()) begin
      if (!vif.enc_in_tlast)
        framing_error(ENC_ERR_NO_TLAST, $sformatf("no tlast on beat %0d", current.beats_in - 1));
      else tlast_cycles.push_back(cyc);
      finish_input();
    end else if (vif.enc_in_tlast) begin
      framing_error(ENC_ERR_EARLY_TLAST, $sformatf("tlast on beat %0d", current.beats_in - 1));
      finish_input();
    end
  endfunction

  // Compare a finished output frame with the model
  function void finish_output(mgw_enc_expect record);
    mgw_enc_seen result = new();
    int          mismatches = 0;
    int          width = record.stair ? ENC_SC_ROWS : 256;
    int          bits = record.stair ? ENC_SC_BITS : FRAME_BITS;
    for (int i = 0; i < bits; i++) begin
      if (out_code[i] != record.code[i]) begin
        if (mismatches < 4)
          $display("enc scoreboard: %s %0d row %0d column %0d is %0d, model %0d",
                   record.stair ? "block" : "frame", record.index, i / width, i % width,
                   out_code[i], record.code[i]);
        mismatches++;
      end
    end
    if (record.stair) check_pairs(record);
    else if (check_syndromes) check_codeword(record.index);
    if (mismatches > 0)
      $fatal(1, "enc scoreboard: frame %0d has %0d coded bits unlike the model (%0d input beats, %0d errors)",
             record.index, mismatches, record.beats_in, record.errors);
    result.expected = record;
    result.code     = out_code;
    result.t_first  = out_t_first;
    result.t_last   = cyc;
    seen.push_back(result);
    frames_out++;
    blocks_out += record.stair;
    if (verbose) $display("[%0d] enc scoreboard: frame %0d matched", cyc, record.index);
  endfunction

  // Check every row and column of the frame seen by the testbench syndromes
  function void check_codeword(int index);
    for (int line = 0; line < 256; line++) begin
      bit [255:0] row;
      bit [255:0] column;
      for (int j = 0; j < 256; j++) begin
        row[j]    = out_code[line*256+j][0];
        column[j] = out_code[j*256+line][0];
      end
      if (!mgw_gf::is_codeword(row))
        $fatal(1, "enc codeword: frame %0d row %0d is not a codeword", index, line);
      if (!mgw_gf::is_codeword(column))
        $fatal(1, "enc codeword: frame %0d column %0d is not a codeword", index, line);
    end
  endfunction

  // Check every row of [B_{j-1}^T | B_j] of a block seen on m_axis_enc
  // The previous block is the one seen before it in the chain, not the model's, so that the
  // check holds on its own.
  function void check_pairs(mgw_enc_expect record);
    bit [127:0] block[128];
    if (record.chain_start) begin
      seen_code = '{default: '0};
      chain_starts_seen++;
    end
    for (int r = 0; r < ENC_SC_ROWS; r++)
      for (int c = 0; c < ENC_SC_ROWS; c++) block[r][c] = out_code[r*ENC_SC_ROWS+c][0];
    for (int r = 0; r < ENC_SC_ROWS; r++) begin
      bit [255:0] word;
      for (int q = 0; q < ENC_SC_ROWS; q++) word[q] = seen_code[q][r];
      word[255:128] = block[r];
      if (!mgw_gf::is_codeword(word))
        $fatal(1, "enc codeword: block %0d (chain block %0d) row %0d of [B_{j-1}^T | B_j] is not a codeword",
               record.index, record.chain_index, r);
    end
    rows_checked += ENC_SC_ROWS;
    seen_code = block;
  endfunction

  // Check beat timing against the input handshake or the previous beat
  function void check_timing(mgw_enc_expect record);
    if (record.stair) begin
      check_timing_sc(record);
      return;
    end
    if (out_beat < record.beats_in) begin
      longint t = record.t_in[out_beat];
      int     latency = int'(beat_t_valid - t);
      if (latency < `MGW_ENC_LAT)
        $fatal(1, "enc latency: frame %0d beat %0d valid %0d cycles after its input beat",
               record.index, out_beat, latency);
      if (latency > latency_max) latency_max = latency;
      if (ready_low_last < t && prev_accept <= t + `MGW_ENC_LAT - 1) begin
        exact_beats++;
        if (latency != `MGW_ENC_LAT)
          $fatal(1, "enc latency: frame %0d beat %0d valid %0d cycles after its input beat, expected %0d",
                 record.index, out_beat, latency, `MGW_ENC_LAT);
      end
    end else if (out_beat >= ENC_BEATS_IN && beat_t_valid != prev_accept + 1)
      $fatal(1, "enc timing: frame %0d parity beat %0d valid %0d cycles after the previous beat was taken",
             record.index, out_beat, beat_t_valid - prev_accept);
  endfunction

  // Time a block beat from its own input beat, exactly when nothing stalled it
  function void check_timing_sc(mgw_enc_expect record);
    longint t;
    int     latency;
    if (out_beat >= record.beats_in) return;
    if (ENC_LAT_S < 0) $fatal(1, "enc latency: no staircase latency defined for the encoder");
    t       = record.t_in[out_beat];
    latency = int'(beat_t_valid - t);
    if (latency < ENC_LAT_S)
      $fatal(1, "enc latency: block %0d beat %0d valid %0d cycles after its input beat, at least %0d",
             record.index, out_beat, latency, ENC_LAT_S);
    if (latency > latency_max) latency_max = latency;
    if (ready_low_last < t && prev_accept <= t + ENC_LAT_S - 1) begin
      exact_beats++;
      if (latency != ENC_LAT_S)
        $fatal(1, "enc latency: block %0d beat %0d valid %0d cycles after its input beat, expected %0d",
               record.index, out_beat, latency, ENC_LAT_S);
    end
  endfunction

  function void output_step();
    mgw_enc_expect record;
    if (!vif.enc_out_tready) ready_low_last = cyc;
    if (!vif.enc_out_tvalid) begin
      if (beat_valid) $fatal(1, "enc: m_axis_enc_tvalid fell before the beat was taken");
      return;
    end
    if ($isunknown({vif.enc_out_tdata, vif.enc_out_tuser, vif.enc_out_tlast}))
      $fatal(1, "enc: unknown bits on output beat %0d", out_beat);

    // Hold the beat stable while stalled
    if (beat_valid) begin
      if (vif.enc_out_tdata !== held_data || vif.enc_out_tuser[0] !== held_user ||
          vif.enc_out_tlast !== held_last)
        $fatal(1, "enc: output beat %0d changed while stalled", out_beat);
    end else begin
      beat_valid   = 1;
      beat_t_valid = cyc;
      held_data    = vif.enc_out_tdata;
      held_user    = vif.enc_out_tuser[0];
      held_last    = vif.enc_out_tlast;
      if (expect_q.size() == 0)
        $fatal(1, "enc scoreboard: output beat with no frame started (tuser %b)",
               vif.enc_out_tuser[0]);
      record = expect_q[0];
      if (out_beat == 0) out_t_first = cyc;
      if (vif.enc_out_tuser[0] !== (out_beat == 0))
        $fatal(1, "enc: tuser[0]=%b on output beat %0d of frame %0d", vif.enc_out_tuser[0],
               out_beat, record.index);
      if (vif.enc_out_tlast !== (out_beat == record.beats_out() - 1))
        $fatal(1, "enc: tlast=%b on output beat %0d of frame %0d", vif.enc_out_tlast, out_beat,
               record.index);
      if (out_beat < record.beats_in_max() && !record.complete && out_beat >= record.beats_in)
        $fatal(1, "enc: output beat %0d of frame %0d before its input beat", out_beat,
               record.index);
      check_timing(record);
    end
    if (!vif.enc_out_tready) return;

    // Take the beat
    record = expect_q[0];
    if (record.stair) begin
      for (int i = 0; i < 4; i++)
        for (int c = 0; c < ENC_SC_ROWS; c++)
          out_code[(4*out_beat+i)*ENC_SC_ROWS+c] = vif.enc_out_tdata[ENC_SC_ROWS*i+c];
    end else begin
      for (int c = 0; c < 256; c++) begin
        out_code[2*out_beat*256+c]     = vif.enc_out_tdata[c];
        out_code[(2*out_beat+1)*256+c] = vif.enc_out_tdata[256+c];
      end
    end
    beat_valid    = 0;
    prev_accept   = cyc;
    last_out_beat = cyc;
    if (out_beat == record.beats_out() - 1) begin
      if (!record.complete) $fatal(1, "enc: frame %0d ended before its input", record.index);
      if (record.index == mode_close_index) begin
        closed_from.push_back(mode_close_start);
        closed_to.push_back(cyc > mode_close_start ? cyc : mode_close_start);
        mode_close_index = -1;
      end
      void'(expect_q.pop_front());
      finish_output(record);
      out_beat = 0;
    end else out_beat++;
  endfunction

  // Abandon every frame on a datapath reset
  function void datapath_reset();
    if (out_beat != 0 || beat_valid) frames_cut++;
    frames_flushed += expect_q.size();
    expect_q.delete();
    in_frame   = 0;
    out_beat   = 0;
    beat_valid = 0;
    hold_pending = 0;
    prev_accept = -1000;
    chain_fresh = 1;
    mode_run = 0;
    mode_close_index = -1;
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      // Take an output beat on the edge that samples the reset, then drop the rest
      if (!vif.rst_n) begin
        if (rst_n_prev) output_step();
        datapath_reset();
      end else begin
        if (!rst_n_prev) last_release = cyc;
        if (!vif.enc_in_tready) ready_low_cycles.push_back(cyc);
        if (hold_pending) begin
          if (vif.enc_in_tready)
            $fatal(1, "enc: s_axis_enc_tready high before the stalled output was taken");
          if (vif.enc_out_tready) hold_pending = 0;
        end
        input_step();
        output_step();
      end
      rst_n_prev = vif.rst_n;
    end
  endtask

  // Wait for both encoder streams to go quiet
  task drain(int quiet = 40);
    // Let the monitor see the edge on which the last beat was taken
    @(posedge vif.clk);
    while (cyc - last_in_beat < quiet || cyc - last_out_beat < quiet || expect_q.size() != 0 ||
           out_beat != 0)
      @(posedge vif.clk);
  endtask

  // Read both encoder counters from a fresh snapshot
  task read_counters(output longint unsigned frames, output longint unsigned errors);
    bit [31:0] low;
    bit [31:0] high;
    apb.write(12'h038, 32'd1);
    apb.read(12'h040 + 12'(8 * CNT_ENC_FRAMES), low);
    apb.read(12'h044 + 12'(8 * CNT_ENC_FRAMES), high);
    frames = {high[15:0], low};
    apb.read(12'h040 + 12'(8 * CNT_ENC_FRAMING_ERR), low);
    apb.read(12'h044 + 12'(8 * CNT_ENC_FRAMING_ERR), high);
    errors = {high[15:0], low};
  endtask

  task baseline();
    read_counters(base_frames, base_errors);
    seen.delete();
    tlast_cycles.delete();
    ready_low_cycles.delete();
    closed_from.delete();
    closed_to.delete();
    framing_errors = 0;
    frames_out     = 0;
    frames_flushed = 0;
    exact_beats    = 0;
    latency_max    = 0;
    blocks_out     = 0;
    rows_checked   = 0;
    chain_starts_seen = 0;
  endtask

  // Compare the counters with the monitor since the baseline
  task check_counters(string what);
    longint unsigned frames;
    longint unsigned errors;
    read_counters(frames, errors);
    $display("%s: %0d frames out, %0d framing errors, counters ENC_FRAMES +%0d ENC_FRAMING_ERR +%0d",
             what, frames_out, framing_errors, frames - base_frames, errors - base_errors);
    if (frames - base_frames != frames_out)
      $fatal(1, "%s: ENC_FRAMES rose by %0d, %0d frames seen", what, frames - base_frames,
             frames_out);
    if (errors - base_errors != framing_errors)
      $fatal(1, "%s: ENC_FRAMING_ERR rose by %0d, expected %0d", what, errors - base_errors,
             framing_errors);
  endtask

  // Compare the cycles with s_axis_enc_tready low since the baseline with the framing rules
  function void check_closed(string what);
    longint expected[$];
    bit     closed[longint];
    foreach (closed_from[i])
      for (longint c = closed_from[i]; c <= closed_to[i]; c++) closed[c] = 1;
    foreach (closed[c]) expected.push_back(c);
    for (int i = 0; i < expected.size() || i < ready_low_cycles.size(); i++) begin
      if (i >= ready_low_cycles.size() || (i < expected.size() && expected[i] < ready_low_cycles[i]))
        $fatal(1, "%s: s_axis_enc_tready high in cycle %0d, expected low", what, expected[i]);
      if (i >= expected.size() || ready_low_cycles[i] < expected[i])
        $fatal(1, "%s: s_axis_enc_tready low in cycle %0d, expected high", what,
               ready_low_cycles[i]);
    end
    $display("%s: s_axis_enc_tready low in %0d cycles as the framing rules give", what,
             expected.size());
  endfunction

  function void report();
    $display("enc: %0d frames out, %0d beats on exact latency, latency max %0d, %0d flushed, %0d cut by reset",
             frames_out, exact_beats, latency_max, frames_flushed, frames_cut);
    if (blocks_out > 0)
      $display("enc staircase: %0d blocks out, %0d rows of [B_{j-1}^T | B_j] checked, %0d chain starts",
               blocks_out, rows_checked, chain_starts_seen);
    $display("enc cases: early tlast %0d, start with tlast %0d, no tlast %0d, cut %0d, stray beats %0d",
             case_count[ENC_ERR_EARLY_TLAST], case_count[ENC_ERR_SOF_TLAST],
             case_count[ENC_ERR_NO_TLAST], case_count[ENC_ERR_CUT], case_count[ENC_STRAY]);
  endfunction
endclass
