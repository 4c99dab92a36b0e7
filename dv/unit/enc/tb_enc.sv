// Encoder unit testbench

`include "mgw_defs.vh"

import "DPI-C" function void mgw_enc_sc_block_packed(
  input  bit [127:0] previous[128],
  input  bit [110:0] info    [128],
  output bit [127:0] code    [128]
);

module tb_enc;

  localparam integer N = `MGW_N;
  localparam integer K = `MGW_K;
  localparam integer IN_W = `MGW_ENC_IN_W;
  localparam integer OUT_W = `MGW_ENC_OUT_W;
  localparam integer BEATS_IN = `MGW_ENC_BEATS_IN;
  localparam integer BEATS_OUT = `MGW_ENC_BEATS_OUT;
  localparam integer LAT = `MGW_ENC_LAT;
  localparam integer LAT_S = `MGW_ENC_LAT_S;
  localparam integer ROWS = `MGW_SC_ROWS;
  localparam integer INFO = `MGW_SC_INFO;
  localparam integer BEATS_S = `MGW_SC_BEATS;
  localparam integer PER_BEAT = `MGW_SC_ROWS_BEAT;
  localparam integer COLUMNS = `MGW_SC_TILES;
  localparam integer COLUMN_BEATS = ROWS / COLUMNS / PER_BEAT;
  localparam [8:0] POLY = 9'h11D;
  localparam integer TIMEOUT = 200000;

  // Generate clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Connect the design
  reg enc_stair = 1'b0;
  reg s_tvalid = 1'b0;
  wire s_tready;
  reg [IN_W-1:0] s_tdata = '0;
  reg s_tuser = 1'b0;
  reg s_tlast = 1'b0;
  wire m_tvalid;
  reg m_tready = 1'b0;
  wire [OUT_W-1:0] m_tdata;
  wire [0:0] m_tuser;
  wire m_tlast;
  wire ev_enc_frame;
  wire [1:0] ev_enc_framing_err;

  mgw_enc dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .enc_stair         (enc_stair),
      .s_axis_enc_tvalid (s_tvalid),
      .s_axis_enc_tready (s_tready),
      .s_axis_enc_tdata  (s_tdata),
      .s_axis_enc_tuser  (s_tuser),
      .s_axis_enc_tlast  (s_tlast),
      .m_axis_enc_tvalid (m_tvalid),
      .m_axis_enc_tready (m_tready),
      .m_axis_enc_tdata  (m_tdata),
      .m_axis_enc_tuser  (m_tuser),
      .m_axis_enc_tlast  (m_tlast),
      .ev_enc_frame      (ev_enc_frame),
      .ev_enc_framing_err(ev_enc_framing_err)
  );

  // Build the powers of alpha
  reg [7:0] alpha_pow[0:254];

  initial begin : build_field
    integer e;
    reg [8:0] value;
    value = 9'd1;
    for (e = 0; e < 255; e = e + 1) begin
      alpha_pow[e] = value[7:0];
      value = value << 1;
      if (value[8]) value = value ^ POLY;
    end
  end

  // Check one 256-bit word as a codeword
  function automatic bit is_codeword(input bit [N-1:0] word);
    bit [7:0] s1, s3;
    bit parity;
    s1 = 0;
    s3 = 0;
    parity = ^word;
    for (int j = 0; j < 255; j++) begin
      if (word[j]) begin
        s1 ^= alpha_pow[254-j];
        s3 ^= alpha_pow[(3*(254-j))%255];
      end
    end
    return s1 == 0 && s3 == 0 && !parity;
  endfunction

  // Queue input beats with the mode each one is sent in and the idle cycles before it
  bit [IN_W-1:0] beat_data[$];
  bit beat_sof[$];
  bit beat_last[$];
  bit beat_mode[$];
  integer beat_idle[$];
  integer gap_percent = 0;
  bit next_mode = 0;
  bit hold_sof = 0;

  task automatic queue_beat(input bit sof, input bit last, input int idle = 0);
    bit [IN_W-1:0] data;
    for (int w = 0; w < IN_W; w += 32) data[w+:32] = $urandom;
    beat_data.push_back(data);
    beat_sof.push_back(sof);
    beat_last.push_back(last);
    beat_mode.push_back(next_mode);
    beat_idle.push_back(idle);
  endtask

  // Queue a frame of a given number of beats, with tlast on its final beat if asked
  task automatic queue_frame(input int beats, input bit last);
    for (int b = 0; b < beats; b++) queue_beat(b == 0, last && b == beats - 1);
  endtask

  // Queue a block with the input idle before the first beat of each tile column set in columns
  task automatic queue_block(input int beats, input bit last, input int idle,
                             input bit [COLUMNS-1:0] columns);
    bit starts;
    for (int b = 0; b < beats; b++) begin
      starts = b % COLUMN_BEATS == 0 && b / COLUMN_BEATS < COLUMNS && columns[b/COLUMN_BEATS];
      queue_beat(b == 0, last && b == beats - 1, starts ? idle : 0);
    end
  endtask

  function automatic integer info_beats(input bit stair);
    return stair ? BEATS_S : BEATS_IN;
  endfunction

  function automatic integer out_beats(input bit stair);
    return stair ? BEATS_S : BEATS_OUT;
  endfunction

  // Drive the input stream
  wire accept = s_tvalid && s_tready;

  function automatic bit beat_ready();
    return beat_data.size() > 0 && !(hold_sof && beat_sof[0]);
  endfunction

  // A beat presented in a reset cycle is not taken, so it stays at the head of the queue.
  always @(posedge clk) begin
    if (accept && rst_n) begin
      void'(beat_data.pop_front());
      void'(beat_sof.pop_front());
      void'(beat_last.pop_front());
      void'(beat_mode.pop_front());
      void'(beat_idle.pop_front());
    end
    // Present the next beat after its idle cycles, and take back a waiting beat during a reset
    if (!s_tvalid || accept || !rst_n) begin
      if (beat_ready() && beat_idle[0] > 0) begin
        beat_idle[0] = beat_idle[0] - 1;
        s_tvalid <= 1'b0;
      end else if (beat_ready() && $urandom_range(99) >= gap_percent) begin
        s_tvalid  <= 1'b1;
        s_tdata   <= beat_data[0];
        s_tuser   <= beat_sof[0];
        s_tlast   <= beat_last[0];
        enc_stair <= beat_mode[0];
      end else begin
        s_tvalid <= 1'b0;
      end
    end
  end

  // Count the accepted beats, to place stalls and resets on chosen ones
  integer accepted_beats = 0;

  always @(posedge clk) begin
    if (rst_n && accept) accepted_beats <= accepted_beats + 1;
  end

  // Drive the output backpressure
  // In mode 4 the output stalls for stall_after[n] cycles from the cycle after beat n is accepted,
  // which is while that beat is in the path's first stage.
  integer ready_mode = 0;
  integer stall_left = 0;
  integer stall_after[int];

  always @(posedge clk) begin
    case (ready_mode)
      0: m_tready <= 1'b1;
      1: m_tready <= $urandom_range(1);
      // Leave the ready to a directed phase
      3: ;
      4: begin
        if (stall_left > 0) begin
          stall_left <= stall_left - 1;
          m_tready   <= 1'b0;
        end else if (rst_n && accept && stall_after.exists(accepted_beats)) begin
          stall_left <= stall_after[accepted_beats] - 1;
          m_tready   <= 1'b0;
        end else begin
          m_tready <= 1'b1;
        end
      end
      default: begin
        if (stall_left > 0) begin
          stall_left <= stall_left - 1;
          m_tready   <= 1'b0;
        end else begin
          m_tready <= 1'b1;
          if ($urandom_range(99) < 5) stall_left <= $urandom_range(40, 1);
        end
      end
    endcase
  end

  // Apply the framing rules to accepted beats
  // A staircase block's rows come from the model, given the expected block before it, so a
  // wrong block fails once and the chain carries on from the right one.
  bit [K-1:0] ref_rows[0:K-1];
  bit [INFO-1:0] ref_info[128];
  bit [ROWS-1:0] ref_previous[128];
  bit ref_chained = 0;
  bit ref_mode = 0;
  bit ref_in_frame = 0;
  integer ref_beat = 0;
  bit expected_stair[$];
  bit opened_stair[$];
  bit [K*K-1:0] expected[$];
  bit [128*ROWS-1:0] expected_code[$];
  bit expected_start[$];
  integer expected_errors = 0;
  integer expected_frames = 0;
  integer expected_blocks = 0;

  task automatic ref_push();
    bit [K*K-1:0] info;
    bit [ROWS-1:0] code[128];
    bit [128*ROWS-1:0] packed_code;
    expected_stair.push_back(ref_mode);
    if (ref_mode) begin
      if (!ref_chained) foreach (ref_previous[r]) ref_previous[r] = '0;
      mgw_enc_sc_block_packed(ref_previous, ref_info, code);
      foreach (code[r]) packed_code[r*ROWS+:ROWS] = code[r];
      expected_code.push_back(packed_code);
      expected_start.push_back(!ref_chained);
      expected.push_back('0);
      ref_previous = code;
      ref_chained  = 1;
      expected_blocks++;
    end else begin
      for (int r = 0; r < K; r++) info[r*K+:K] = ref_rows[r];
      expected.push_back(info);
      expected_code.push_back('0);
      expected_start.push_back(0);
    end
    expected_frames++;
    ref_in_frame = 0;
  endtask

  task automatic ref_store(input int beat, input bit [IN_W-1:0] data);
    if (ref_mode) begin
      for (int i = 0; i < PER_BEAT; i++) ref_info[PER_BEAT*beat+i] = data[i*INFO+:INFO];
    end else begin
      ref_rows[2*beat] = data[K-1:0];
      if (beat < BEATS_IN - 1) ref_rows[2*beat+1] = data[2*K-1:K];
    end
  endtask

  task automatic ref_accept(input bit [IN_W-1:0] data, input bit sof, input bit last,
                            input bit stair);
    if (sof) begin
      if (ref_in_frame) begin
        expected_errors++;
        ref_push();
      end
      // Restart the chain when the mode changes
      if (stair != ref_mode) ref_chained = 0;
      ref_mode = stair;
      opened_stair.push_back(stair);
      for (int r = 0; r < K; r++) ref_rows[r] = '0;
      foreach (ref_info[r]) ref_info[r] = '0;
      ref_store(0, data);
      if (last) begin
        expected_errors++;
        ref_push();
      end else begin
        ref_in_frame = 1;
        ref_beat = 1;
      end
    end else if (ref_in_frame) begin
      ref_store(ref_beat, data);
      if (ref_beat == info_beats(ref_mode) - 1) begin
        if (!last) expected_errors++;
        ref_push();
      end else if (last) begin
        expected_errors++;
        ref_push();
      end else begin
        ref_beat++;
      end
    end
  endtask

  // Forget the chain and the frames in flight at a reset
  task automatic ref_reset();
    ref_in_frame = 0;
    ref_chained = 0;
    ref_mode = 0;
  endtask

  // Count the events
  integer event_errors = 0;
  integer event_frames = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      event_errors <= event_errors + ev_enc_framing_err;
      event_frames <= event_frames + ev_enc_frame;
    end
  end

  // Check the ready pattern with the output ready
  bit check_ready = 0;
  integer ready_low_left = 0;

  always @(posedge clk) begin
    if (rst_n && check_ready) begin
      if (ready_low_left > 0) begin
        if (s_tready) begin
          $error("s_axis_enc_tready high with %0d cycles of its low time left", ready_low_left);
          errors++;
        end
        ready_low_left <= ready_low_left - 1;
      end else if (!s_tready) begin
        $error("s_axis_enc_tready low in cycle %0d", cycle);
        errors++;
      end
    end
  end

  // Expect the low time that follows a beat, from the zero and parity rows it starts
  function automatic integer low_cycles(input bit sof, input bit last, input bit stair);
    integer frame_out;
    frame_out = out_beats(stair);
    if (sof && ref_in_frame) return frame_out + 1 - ref_beat + (last ? frame_out - 1 : 0);
    if (sof && last) return frame_out - 1;
    if (!sof && ref_in_frame && (last || ref_beat == info_beats(stair) - 1))
      return frame_out - 1 - ref_beat;
    return 0;
  endfunction

  // Take accepted beats into the reference and the timing checks
  bit check_timing = 0;
  integer info_cycle[$];

  always @(posedge clk) begin
    if (rst_n && accept) begin
      if (check_timing && (s_tuser || ref_in_frame)) info_cycle.push_back(cycle);
      if (check_ready && low_cycles(s_tuser, s_tlast, enc_stair) > 0) begin
        ready_low_left <= low_cycles(s_tuser, s_tlast, enc_stair);
      end
      ref_accept(s_tdata, s_tuser, s_tlast, enc_stair);
    end
  end

  // Collect and check output frames
  bit [N-1:0] out_rows[0:N-1];
  bit [ROWS-1:0] out_block[128];
  bit [ROWS-1:0] seen_previous[128];
  integer out_beat = 0;
  integer frames_checked = 0;
  integer blocks_checked = 0;
  integer last_start = -1;
  bit check_rate = 0;
  integer rate_frames = 0;

  task automatic check_frame();
    bit [K*K-1:0] info;
    bit [  N-1:0] column;
    integer bad_rows, bad_columns, bad_info;
    void'(opened_stair.pop_front());
    if (expected_stair.pop_front()) begin
      $error("product frame where a staircase block was expected");
      errors++;
    end
    void'(expected_code.pop_front());
    void'(expected_start.pop_front());
    info = expected.pop_front();
    bad_rows = 0;
    bad_columns = 0;
    bad_info = 0;
    for (int r = 0; r < N; r++) begin
      if (!is_codeword(out_rows[r])) bad_rows++;
      if (r < K && out_rows[r][K-1:0] != info[r*K+:K]) bad_info++;
    end
    for (int c = 0; c < N; c++) begin
      for (int r = 0; r < N; r++) column[r] = out_rows[r][c];
      if (!is_codeword(column)) bad_columns++;
    end
    if (bad_rows + bad_columns + bad_info > 0) begin
      $error("frame %0d: %0d rows and %0d columns not codewords, %0d information rows wrong",
             frames_checked, bad_rows, bad_columns, bad_info);
      errors++;
    end
    frames_checked++;
  endtask

  // Compare a block with the model, and check every row of [B_{j-1}^T | B_j] as a codeword
  // The row check takes the block before as it was sent, so it does not lean on the model.
  task automatic check_block();
    bit [128*ROWS-1:0] code;
    bit start;
    bit [N-1:0] word;
    integer bad_rows, wrong_rows;
    void'(opened_stair.pop_front());
    if (!expected_stair.pop_front()) begin
      $error("staircase block where a product frame was expected");
      errors++;
    end
    void'(expected.pop_front());
    code  = expected_code.pop_front();
    start = expected_start.pop_front();
    if (start) foreach (seen_previous[r]) seen_previous[r] = '0;
    bad_rows   = 0;
    wrong_rows = 0;
    for (int r = 0; r < ROWS; r++) begin
      for (int q = 0; q < ROWS; q++) word[q] = seen_previous[q][r];
      word[N-1:ROWS] = out_block[r];
      if (!is_codeword(word)) bad_rows++;
      if (out_block[r] != code[r*ROWS+:ROWS]) wrong_rows++;
    end
    if (bad_rows + wrong_rows > 0) begin
      $error(
          "block %0d%s: %0d rows of [B_{j-1}^T | B_j] not codewords, %0d rows differ from the model",
          blocks_checked, start ? " (chain start)" : "", bad_rows, wrong_rows);
      errors++;
    end
    seen_previous = out_block;
    blocks_checked++;
    frames_checked++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= 0;
    end else if (m_tvalid && m_tready) begin
      if (opened_stair.size() == 0) begin
        $error("output beat without an input frame");
        errors++;
        $fatal(1, "output ran ahead of the input");
      end
      if (m_tuser[0] != (out_beat == 0) || m_tlast != (out_beat == out_beats(
              opened_stair[0]
          ) - 1)) begin
        $error("output beat %0d has tuser %0b and tlast %0b", out_beat, m_tuser[0], m_tlast);
        errors++;
      end
      if (m_tuser[0]) begin
        if (check_rate && last_start >= 0 && cycle - last_start != out_beats(opened_stair[0])) begin
          $error("frames started %0d cycles apart back to back", cycle - last_start);
          errors++;
        end
        if (check_rate && last_start >= 0) rate_frames++;
        last_start = cycle;
      end
      if (check_timing && out_beat < info_beats(opened_stair[0])) begin
        if (info_cycle.size() == 0) begin
          $error("information beat %0d on the output without an input beat", out_beat);
          errors++;
        end else if (cycle - info_cycle[0] != (opened_stair[0] ? LAT_S : LAT)) begin
          $error("information beat %0d out %0d cycles after it was accepted", out_beat,
                 cycle - info_cycle[0]);
          errors++;
          void'(info_cycle.pop_front());
        end else begin
          void'(info_cycle.pop_front());
        end
      end
      if (opened_stair[0]) begin
        for (int i = 0; i < PER_BEAT; i++) out_block[PER_BEAT*out_beat+i] = m_tdata[i*ROWS+:ROWS];
        if (out_beat == BEATS_S - 1) begin
          check_block();
          out_beat <= 0;
        end else begin
          out_beat <= out_beat + 1;
        end
      end else begin
        out_rows[2*out_beat]   = m_tdata[N-1:0];
        out_rows[2*out_beat+1] = m_tdata[2*N-1:N];
        if (out_beat == BEATS_OUT - 1) begin
          check_frame();
          out_beat <= 0;
        end else begin
          out_beat <= out_beat + 1;
        end
      end
    end
  end

  // Wait until every queued beat has been sent and every frame checked
  task automatic drain(input string phase);
    integer start;
    start = cycle;
    while (beat_data.size() > 0 || expected.size() > 0 || ref_in_frame) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        $fatal(1, "%s: timed out with %0d beats and %0d frames left", phase, beat_data.size(),
               expected.size());
      end
    end
    repeat (4) @(posedge clk);
    $display(
        "%s done: %0d frames checked (%0d staircase blocks), %0d framing errors expected, %0d errors so far",
        phase, frames_checked, blocks_checked, expected_errors, errors);
  endtask

  // Reset in mid-frame, then a start of frame in the first cycle after release
  integer discarded = 0;

  task automatic reset_in_frame(input bit stair);
    next_mode = stair;
    queue_frame(info_beats(stair), 1);
    queue_frame(info_beats(stair), 1);
    while (expected.size() != 1 || out_beat <= out_beats(stair) / 6) @(posedge clk);
    rst_n <= 1'b0;
    beat_data.delete();
    beat_sof.delete();
    beat_last.delete();
    beat_mode.delete();
    beat_idle.delete();
    repeat (3) @(posedge clk);
    discarded += expected.size();
    expected.delete();
    expected_stair.delete();
    opened_stair.delete();
    expected_code.delete();
    expected_start.delete();
    ref_reset();
    queue_frame(info_beats(stair), 1);
    queue_frame(info_beats(stair), 1);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!accept || !s_tuser) begin
      $error("start of frame not accepted in the first cycle after reset");
      errors++;
    end
    drain(stair ? "reset in mid-block" : "reset in mid-frame");
  endtask

  // Change the mode with a start of frame accepted while the old mode's last beat is stalled
  // The ready must rise in the cycle after that beat is taken.
  task automatic change_on_stall(input bit stair, input int stall);
    integer last_out;
    integer ready_cycle;
    integer sof_cycle;
    integer first_cycle;
    integer latency;
    bit formed;
    last_out = out_beats(!stair) - 1;
    latency = stair ? LAT_S : LAT;
    ready_mode = 3;
    gap_percent = 0;
    m_tready <= 1'b1;
    drain("idle before the stalled mode change");

    // Send a whole frame of the old mode and hold back the new mode's start of frame
    next_mode = !stair;
    queue_frame(info_beats(!stair), 1);
    while (beat_data.size() == info_beats(!stair)) @(posedge clk);
    hold_sof <= 1'b1;
    next_mode = stair;
    queue_frame(info_beats(stair), 1);

    // Release the start of frame so that it meets the old mode's last beat
    do @(posedge clk); while (!(m_tvalid && m_tready && out_beat == last_out - 2));
    hold_sof <= 1'b0;
    @(posedge clk);
    if (!(m_tvalid && m_tready && out_beat == last_out - 1)) begin
      $error("stalled mode change: beat %0d not taken in the cycle before the last", last_out - 1);
      errors++;
    end
    m_tready <= 1'b0;

    // Stall the last beat, with the start of frame accepted in the first stalled cycle
    @(posedge clk);
    formed = m_tvalid && m_tlast && accept && s_tuser && enc_stair == stair;
    sof_cycle = cycle;
    if (!formed) begin
      $error("stalled mode change: start of frame not accepted with the last beat stalled");
      errors++;
    end
    for (int wait_cycle = 1; wait_cycle < stall; wait_cycle++) begin
      @(posedge clk);
      if (s_tready) begin
        $error("stalled mode change: s_axis_enc_tready high while the last beat waits");
        errors++;
      end
    end
    m_tready <= 1'b1;

    // Expect the ready low while the last beat is taken and high in the next cycle
    @(posedge clk);
    if (!(m_tvalid && m_tready && m_tlast)) begin
      $error("stalled mode change: last beat of the old mode not taken");
      errors++;
    end
    if (s_tready) begin
      $error("stalled mode change: s_axis_enc_tready high as the last beat is taken");
      errors++;
    end
    ready_cycle = cycle;
    @(posedge clk);
    if (!s_tready) begin
      $error("stalled change to %s: s_axis_enc_tready low in cycle %0d, after the last beat",
             stair ? "staircase" : "product", ready_cycle + 1);
      errors++;
    end

    // Expect the new mode's first beat in the cycle after, or its latency after it was accepted
    ready_mode  = 0;
    first_cycle = ready_cycle + 1;
    if (sof_cycle + latency > first_cycle) first_cycle = sof_cycle + latency;
    while (!(m_tvalid && m_tuser[0]) && cycle <= first_cycle) @(posedge clk);
    if (!(m_tvalid && m_tuser[0]) || cycle != first_cycle) begin
      $error("stalled mode change: first beat of the new mode in cycle %0d, %0d expected", cycle,
             first_cycle);
      errors++;
    end
    drain(stair ? "stalled change to staircase" : "stalled change to product");
  endtask

  // Report the start of a case
  string case_name = "";

  task automatic start_case(input string name);
    case_name = name;
    $display("%s: started in cycle %0d", name, cycle);
  endtask

  // Number that the next queued beat will have among the accepted beats
  // It holds only with the input drained, as after drain().
  function automatic integer next_index();
    return accepted_beats + beat_data.size();
  endfunction

  // Queue a whole block that stalls the output behind each beat set in beats
  task automatic queue_stalled_block(input bit [BEATS_S-1:0] beats, input int length,
                                     input int idle = 0);
    for (int b = 0; b < BEATS_S; b++) begin
      if (beats[b]) stall_after[next_index()] = length;
      queue_beat(b == 0, b == BEATS_S - 1, b % COLUMN_BEATS == 0 ? idle : 0);
    end
  endtask

  // Pick beat 4c+3 of every tile column, or of column c alone
  function automatic bit [BEATS_S-1:0] column_ends();
    bit [BEATS_S-1:0] beats = '0;
    for (int c = 0; c < COLUMNS; c++) beats[COLUMN_BEATS*c+COLUMN_BEATS-1] = 1'b1;
    return beats;
  endfunction

  function automatic bit [BEATS_S-1:0] column_end(input int column);
    bit [BEATS_S-1:0] beats = '0;
    beats[COLUMN_BEATS*column+COLUMN_BEATS-1] = 1'b1;
    return beats;
  endfunction

  // Leave the case with the output ready and no checks of timing or ready
  task automatic end_case();
    ready_mode = 0;
    m_tready <= 1'b1;
    stall_after.delete();
    gap_percent  = 0;
    check_timing = 0;
    check_ready  = 0;
  endtask

  // Idle the input for 1 to 8 cycles before the first beat of tile columns of chained blocks
  // The idle before column 0 follows beat 31 of the block before, while its last tile row waits
  // to be written.
  task automatic idle_at_columns();
    start_case("idle at tile-column starts");
    end_case();
    next_mode = 1;
    check_timing = 1;
    check_ready = 1;
    for (int idle = 1; idle <= 8; idle++) begin
      queue_frame(BEATS_S, 1);
      queue_block(BEATS_S, 1, idle, '1);
      for (int column = 0; column < COLUMNS; column++) begin
        queue_block(BEATS_S, 1, idle, COLUMNS'(1) << column);
      end
      drain($sformatf("idle of %0d cycles at tile-column starts", idle));
    end
    end_case();
  endtask

  // Stall the output with the last beat of a tile column in the first stage, then elsewhere
  task automatic stall_at_columns();
    start_case("stalls at tile-column ends");
    end_case();
    next_mode  = 1;
    ready_mode = 4;
    for (int length = 1; length <= 6; length++) begin
      queue_stalled_block(column_ends(), length);
      for (int column = 0; column < COLUMNS; column++) begin
        queue_stalled_block(column_end(column), length);
      end
      queue_stalled_block(column_ends(), length, length + 1);
      drain($sformatf("stalls of %0d cycles at tile-column ends", length));
    end

    start_case("stalls at other beats");
    for (int offset = 0; offset < COLUMN_BEATS - 1; offset++) begin
      for (int length = 1; length <= 6; length++) begin
        queue_stalled_block(column_ends() >> (COLUMN_BEATS - 1 - offset), length);
      end
    end
    for (int b = 0; b < BEATS_S; b++) begin
      if (b % COLUMN_BEATS != COLUMN_BEATS - 1) queue_stalled_block(1 << b, 1 + b % 6);
    end
    drain("stalls at other beats");
    end_case();
  endtask

  // Send beats outside a frame while the next block's first tile column is predicted
  task automatic discarded_beats();
    start_case("beats outside a frame");
    end_case();
    next_mode = 1;
    check_timing = 1;
    check_ready = 1;
    queue_frame(BEATS_S, 1);
    queue_beat(0, 0);
    queue_frame(BEATS_S, 1);
    queue_beat(0, 0, 3);
    queue_beat(0, 1, 2);
    queue_block(BEATS_S, 1, 4, 1);
    queue_frame(BEATS_S, 0);
    queue_beat(0, 0);
    queue_beat(0, 0, 5);
    queue_frame(BEATS_S, 1);
    drain("beats outside a frame with the output ready");

    // Leave the latency unchecked, because the zero rows of a block that ends early have no
    // input beats
    check_timing = 0;
    queue_frame(3 * COLUMN_BEATS + 1, 1);
    queue_beat(0, 0);
    queue_block(BEATS_S, 1, 2, 1);
    drain("beats outside a frame after an early end");
    end_case();

    // Hold a discarded beat behind beat 31, which drops the predicted column
    ready_mode = 4;
    for (int length = 1; length <= 6; length++) begin
      queue_stalled_block(column_end(COLUMNS - 1), length);
      queue_beat(0, 0);
      if (length % 2 == 0) queue_beat(0, 0);
    end
    queue_frame(BEATS_S, 1);
    drain("beats outside a frame behind a stall");
    end_case();
  endtask

  // Cut blocks at a tile-column start and one beat after it, and end blocks early there
  task automatic cuts_at_columns();
    start_case("cuts at tile-column starts");
    end_case();
    next_mode   = 1;
    check_ready = 1;
    for (int column = 0; column < COLUMNS; column++) begin
      if (column > 0) queue_frame(COLUMN_BEATS * column, 0);
      queue_frame(COLUMN_BEATS * column + 1, 0);
    end
    queue_frame(BEATS_S, 1);
    for (int column = 1; column < COLUMNS; column++) begin
      queue_frame(COLUMN_BEATS * column, 0);
      queue_block(BEATS_S, 1, column + 1, 1);
    end
    queue_frame(COLUMN_BEATS * 2, 0);
    queue_frame(1, 1);
    queue_frame(COLUMN_BEATS * 5 + 1, 0);
    queue_frame(1, 1);
    queue_frame(BEATS_S, 1);
    drain("cuts at tile-column starts");

    start_case("early ends at tile-column starts");
    for (int column = 0; column < COLUMNS; column++) begin
      queue_frame(COLUMN_BEATS * column + 1, 1);
      if (column > 0) queue_frame(COLUMN_BEATS * column, 1);
      queue_frame(BEATS_S, 1);
    end
    for (int column = 1; column < COLUMNS; column++) begin
      queue_block(COLUMN_BEATS * column + 1, 1, column, COLUMNS'(1) << column);
      queue_frame(BEATS_S, 1);
    end
    drain("early ends at tile-column starts");
    end_case();
  endtask

  // Restart the chain on a block whose first tile column was fetched while the input was idle
  // A product frame in between makes the staircase start of frame a mode change, which restarts.
  task automatic restart_after_idle();
    start_case("chain restart after an idle");
    end_case();
    for (int idle = 2; idle <= 8; idle += 3) begin
      next_mode = 1;
      queue_frame(BEATS_S, 1);
      next_mode = 0;
      queue_block(BEATS_IN, 1, idle, 1);
      next_mode = 1;
      queue_block(BEATS_S, 1, idle, 1);
      queue_frame(BEATS_S, 1);
      drain($sformatf("chain restart after %0d idle cycles", idle));
    end

    // Bring the product start of frame in behind a stalled beat 31
    ready_mode = 4;
    next_mode  = 1;
    queue_stalled_block(column_end(COLUMNS - 1), 3);
    next_mode = 0;
    queue_frame(BEATS_IN, 1);
    next_mode = 1;
    queue_block(BEATS_S, 1, 4, 1);
    queue_frame(BEATS_S, 1);
    drain("chain restart after a stall");
    end_case();
  endtask

  // Reset for length cycles from the cycle in which a tile column is fetched, or the cycle after
  // The column's fetch is in the cycle after beat 4c-1 is accepted, whether or not the input then
  // idles, because it is predicted from the path's registers.
  task automatic reset_at_fetch(input int column, input int idle, input int delay,
                                input int length);
    integer target;
    string  name;
    name = $sformatf("reset of %0d cycles, %0d after column %0d's fetch", length, delay, column);
    name = $sformatf("%s, idle %0d", name, idle);
    start_case(name);
    end_case();
    next_mode = 1;
    target = next_index() + BEATS_S + COLUMN_BEATS * column - 1;
    queue_frame(BEATS_S, 1);
    queue_block(BEATS_S, 1, idle, COLUMNS'(1) << column);
    do @(posedge clk); while (!(rst_n && accept && accepted_beats == target));
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;

    // Forget the beats and blocks in flight, then queue a chain for after the reset
    @(negedge clk);
    beat_data.delete();
    beat_sof.delete();
    beat_last.delete();
    beat_mode.delete();
    beat_idle.delete();
    discarded += expected.size();
    expected.delete();
    expected_stair.delete();
    opened_stair.delete();
    expected_code.delete();
    expected_start.delete();
    ref_reset();
    queue_frame(BEATS_S, 1);
    queue_block(BEATS_S, 1, idle, COLUMNS'(1) << column);
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    drain(name);
  endtask

  // Run the phases
  integer seed;
  integer cut_at;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Clean frames with gaps and the output ready
    check_timing = 1;
    check_ready  = 1;
    gap_percent  = 30;
    repeat (4) queue_frame(BEATS_IN, 1);
    drain("clean frames with input gaps");

    // Back-to-back frames at line rate
    gap_percent = 0;
    check_rate  = 1;
    last_start  = -1;
    repeat (5) queue_frame(BEATS_IN, 1);
    drain("back-to-back frames");
    check_rate   = 0;
    check_timing = 0;
    check_ready  = 0;
    if (rate_frames < 4) begin
      $error("only %0d back-to-back frame starts measured", rate_frames);
      errors++;
    end

    // Clean frames under random and bursty backpressure
    gap_percent = 20;
    ready_mode  = 1;
    repeat (3) queue_frame(BEATS_IN, 1);
    drain("random backpressure");
    ready_mode  = 2;
    gap_percent = 0;
    repeat (3) queue_frame(BEATS_IN, 1);
    drain("bursty backpressure");

    // Framing errors under random backpressure
    ready_mode  = 1;
    gap_percent = 10;
    queue_frame($urandom_range(BEATS_IN - 1, 1), 1);
    queue_frame(1, 1);
    queue_frame(BEATS_IN, 0);
    repeat (3) queue_beat(0, $urandom_range(1));
    cut_at = $urandom_range(BEATS_IN - 1, 2);
    queue_frame(cut_at, 0);
    queue_frame(BEATS_IN, 1);
    queue_frame(BEATS_IN, 0);
    queue_frame(1, 1);
    queue_frame(BEATS_IN - 1, 0);
    queue_frame(1, 1);
    queue_frame(BEATS_IN, 1);
    drain("framing errors");

    // Framing errors with the output ready, cuts on the first and last information beats
    ready_mode  = 0;
    gap_percent = 0;
    repeat (8) @(posedge clk);
    check_ready = 1;
    queue_frame(1, 0);
    queue_frame(BEATS_IN - 1, 0);
    queue_frame(BEATS_IN, 1);
    queue_frame($urandom_range(BEATS_IN - 1, 2), 1);
    queue_frame(1, 1);
    queue_frame($urandom_range(BEATS_IN - 1, 2), 0);
    queue_frame(1, 1);
    queue_frame(BEATS_IN, 0);
    repeat (2) queue_beat(0, 0);
    queue_frame(BEATS_IN, 1);
    drain("framing errors with the output ready");
    check_ready = 0;

    reset_in_frame(0);

    // Staircase blocks with gaps, the output ready and a product frame before them
    next_mode = 1;
    check_timing = 1;
    gap_percent = 30;
    repeat (6) queue_frame(BEATS_S, 1);
    drain("staircase blocks with input gaps");

    // Back-to-back blocks at line rate, tready never low
    gap_percent = 0;
    check_ready = 1;
    check_rate  = 1;
    last_start  = -1;
    rate_frames = 0;
    repeat (12) queue_frame(BEATS_S, 1);
    drain("back-to-back staircase blocks");
    check_rate   = 0;
    check_timing = 0;
    check_ready  = 0;
    if (rate_frames < 11) begin
      $error("only %0d back-to-back block starts measured", rate_frames);
      errors++;
    end

    // Blocks under random and bursty backpressure, with and without input gaps
    gap_percent = 20;
    ready_mode  = 1;
    repeat (6) queue_frame(BEATS_S, 1);
    drain("staircase random backpressure");
    ready_mode  = 2;
    gap_percent = 0;
    repeat (10) queue_frame(BEATS_S, 1);
    drain("staircase bursty backpressure");

    // Cut blocks inside a chain: they stay in it with zero rows
    ready_mode  = 1;
    gap_percent = 10;
    queue_frame(BEATS_S, 1);
    queue_frame($urandom_range(BEATS_S - 1, 1), 1);
    queue_frame(BEATS_S, 1);
    queue_frame(1, 1);
    queue_frame(BEATS_S, 0);
    repeat (3) queue_beat(0, $urandom_range(1));
    queue_frame($urandom_range(BEATS_S - 1, 2), 0);
    queue_frame(BEATS_S, 1);
    queue_frame(BEATS_S - 1, 0);
    queue_frame(1, 1);
    queue_frame(BEATS_S, 1);
    queue_frame(BEATS_S, 1);
    drain("staircase framing errors");

    // Framing errors with the output ready, to check the ready pattern
    ready_mode  = 0;
    gap_percent = 0;
    repeat (8) @(posedge clk);
    check_ready = 1;
    queue_frame(1, 0);
    queue_frame(BEATS_S - 1, 0);
    queue_frame(BEATS_S, 1);
    queue_frame($urandom_range(BEATS_S - 1, 2), 1);
    queue_frame(1, 1);
    queue_frame($urandom_range(BEATS_S - 1, 2), 0);
    queue_frame(1, 1);
    queue_frame(BEATS_S, 0);
    repeat (2) queue_beat(0, 0);
    queue_frame(BEATS_S, 1);
    queue_frame(BEATS_S, 1);
    drain("staircase framing errors with the output ready");
    check_ready = 0;

    // Mode changes each way, between whole frames and cutting frames, under backpressure
    ready_mode  = 2;
    gap_percent = 10;
    for (int change = 0; change < 8; change++) begin
      next_mode = !next_mode;
      repeat ($urandom_range(3, 1)) queue_frame(info_beats(next_mode), 1);
      if (change % 2 == 1) queue_frame($urandom_range(info_beats(next_mode) - 1, 1), 0);
    end
    next_mode = 1;
    repeat (3) queue_frame(BEATS_S, 1);
    drain("mode changes");

    // Mode changes with the output ready and no gaps
    ready_mode  = 0;
    gap_percent = 0;
    for (int change = 0; change < 6; change++) begin
      next_mode = !next_mode;
      repeat (2) queue_frame(info_beats(next_mode), 1);
    end
    drain("mode changes at line rate");

    // Mode changes on a stalled last beat, each way, with short and long stalls
    change_on_stall(!next_mode, 1);
    change_on_stall(!next_mode, 1);
    change_on_stall(!next_mode, 3);
    change_on_stall(!next_mode, 3);

    reset_in_frame(1);

    // Drive the staircase store's read schedule into its corners
    idle_at_columns();
    stall_at_columns();
    discarded_beats();
    cuts_at_columns();
    restart_after_idle();
    for (int column = 0; column < COLUMNS; column += 5) begin
      for (int idle = 0; idle <= 4; idle += 4) begin
        for (int delay = 0; delay <= 1; delay++) begin
          for (int length = 1; length <= 3; length++) reset_at_fetch(column, idle, delay, length);
        end
      end
    end

    // Compare the event counts
    if (event_errors != expected_errors) begin
      $error("%0d framing errors counted, %0d expected", event_errors, expected_errors);
      errors++;
    end
    if (event_frames != frames_checked) begin
      $error("%0d frames counted, %0d checked", event_frames, frames_checked);
      errors++;
    end
    if (frames_checked != expected_frames - discarded) begin
      $error("%0d frames checked, %0d expected", frames_checked, expected_frames - discarded);
      errors++;
    end
    if (blocks_checked < 60) begin
      $error("only %0d staircase blocks checked", blocks_checked);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS tb_enc: %0d frames, %0d staircase blocks, %0d framing errors", frames_checked,
               blocks_checked, expected_errors);
    end else begin
      $display("FAIL tb_enc: %0d errors", errors);
    end
    $finish;
  end

endmodule
