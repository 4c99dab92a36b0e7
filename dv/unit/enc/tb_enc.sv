// Encoder unit testbench

`include "mgw_defs.vh"

module tb_enc;

  localparam integer N = `MGW_N;
  localparam integer K = `MGW_K;
  localparam integer IN_W = `MGW_ENC_IN_W;
  localparam integer OUT_W = `MGW_ENC_OUT_W;
  localparam integer BEATS_IN = `MGW_ENC_BEATS_IN;
  localparam integer BEATS_OUT = `MGW_ENC_BEATS_OUT;
  localparam integer LAT = `MGW_ENC_LAT;
  localparam integer PARITY_BEATS = BEATS_OUT - BEATS_IN;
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

  // Queue input beats
  bit [IN_W-1:0] beat_data[$];
  bit beat_sof[$];
  bit beat_last[$];
  integer gap_percent = 0;

  task automatic queue_beat(input bit sof, input bit last);
    bit [IN_W-1:0] data;
    for (int w = 0; w < IN_W; w += 32) data[w+:32] = $urandom;
    beat_data.push_back(data);
    beat_sof.push_back(sof);
    beat_last.push_back(last);
  endtask

  // Queue a frame of a given number of beats, with tlast on its final beat if asked
  task automatic queue_frame(input int beats, input bit last);
    for (int b = 0; b < beats; b++) queue_beat(b == 0, last && b == beats - 1);
  endtask

  // Drive the input stream
  wire accept = s_tvalid && s_tready;

  always @(posedge clk) begin
    if (accept) begin
      void'(beat_data.pop_front());
      void'(beat_sof.pop_front());
      void'(beat_last.pop_front());
    end
    // Present the next beat, and take back a waiting beat during a reset
    if (!s_tvalid || accept || !rst_n) begin
      if (beat_data.size() > 0 && $urandom_range(99) >= gap_percent) begin
        s_tvalid <= 1'b1;
        s_tdata  <= beat_data[0];
        s_tuser  <= beat_sof[0];
        s_tlast  <= beat_last[0];
      end else begin
        s_tvalid <= 1'b0;
      end
    end
  end

  // Drive the output backpressure
  integer ready_mode = 0;
  integer stall_left = 0;

  always @(posedge clk) begin
    case (ready_mode)
      0: m_tready <= 1'b1;
      1: m_tready <= $urandom_range(1);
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
  bit [K-1:0] ref_rows[0:K-1];
  bit ref_in_frame = 0;
  integer ref_beat = 0;
  bit [K*K-1:0] expected[$];
  integer expected_errors = 0;
  integer expected_frames = 0;

  task automatic ref_push();
    bit [K*K-1:0] info;
    for (int r = 0; r < K; r++) info[r*K+:K] = ref_rows[r];
    expected.push_back(info);
    expected_frames++;
    ref_in_frame = 0;
  endtask

  task automatic ref_store(input int beat, input bit [IN_W-1:0] data);
    ref_rows[2*beat] = data[K-1:0];
    if (beat < BEATS_IN - 1) ref_rows[2*beat+1] = data[2*K-1:K];
  endtask

  task automatic ref_accept(input bit [IN_W-1:0] data, input bit sof, input bit last);
    if (sof) begin
      if (ref_in_frame) begin
        expected_errors++;
        ref_push();
      end
      for (int r = 0; r < K; r++) ref_rows[r] = '0;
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
      if (ref_beat == BEATS_IN - 1) begin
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

  // Expect the low time that follows a beat
  function automatic integer low_cycles(input bit sof, input bit last);
    if (sof && ref_in_frame) return 129 - ref_beat + (last ? 127 : 0);
    if (sof && last) return 127;
    if (!sof && ref_in_frame && (last || ref_beat == BEATS_IN - 1)) return 127 - ref_beat;
    return 0;
  endfunction

  // Take accepted beats into the reference and the timing checks
  bit check_timing = 0;
  integer info_cycle[$];

  always @(posedge clk) begin
    if (rst_n && accept) begin
      if (check_timing && (s_tuser || ref_in_frame)) info_cycle.push_back(cycle);
      if (check_ready && low_cycles(s_tuser, s_tlast) > 0) begin
        ready_low_left <= low_cycles(s_tuser, s_tlast);
      end
      ref_accept(s_tdata, s_tuser, s_tlast);
    end
  end

  // Collect and check output frames
  bit [N-1:0] out_rows[0:N-1];
  integer out_beat = 0;
  integer frames_checked = 0;
  integer last_start = -1;
  bit check_rate = 0;
  integer rate_frames = 0;

  task automatic check_frame();
    bit [K*K-1:0] info;
    bit [  N-1:0] column;
    integer bad_rows, bad_columns, bad_info;
    if (expected.size() == 0) begin
      $error("output frame without an input frame");
      errors++;
      return;
    end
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

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= 0;
    end else if (m_tvalid && m_tready) begin
      if (m_tuser[0] != (out_beat == 0) || m_tlast != (out_beat == BEATS_OUT - 1)) begin
        $error("output beat %0d has tuser %0b and tlast %0b", out_beat, m_tuser[0], m_tlast);
        errors++;
      end
      if (m_tuser[0]) begin
        if (check_rate && last_start >= 0 && cycle - last_start != BEATS_OUT) begin
          $error("frames started %0d cycles apart back to back", cycle - last_start);
          errors++;
        end
        if (check_rate && last_start >= 0) rate_frames++;
        last_start = cycle;
      end
      if (check_timing && out_beat < BEATS_IN) begin
        if (info_cycle.size() == 0) begin
          $error("information beat %0d on the output without an input beat", out_beat);
          errors++;
        end else if (cycle - info_cycle[0] != LAT) begin
          $error("information beat %0d out %0d cycles after it was accepted", out_beat,
                 cycle - info_cycle[0]);
          errors++;
          void'(info_cycle.pop_front());
        end else begin
          void'(info_cycle.pop_front());
        end
      end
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
    $display("%s done: %0d frames checked, %0d framing errors expected, %0d errors so far", phase,
             frames_checked, expected_errors, errors);
  endtask

  // Run the phases
  integer seed;
  integer cut_at;
  integer discarded;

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

    // Reset in mid-frame, then a start of frame in the first cycle after release
    ready_mode  = 1;
    queue_frame(BEATS_IN, 1);
    queue_frame(BEATS_IN, 1);
    while (expected.size() != 1 || out_beat <= 20) @(posedge clk);
    rst_n <= 1'b0;
    beat_data.delete();
    beat_sof.delete();
    beat_last.delete();
    repeat (3) @(posedge clk);
    discarded = expected.size();
    expected.delete();
    ref_in_frame = 0;
    queue_frame(BEATS_IN, 1);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!accept || !s_tuser) begin
      $error("start of frame not accepted in the first cycle after reset");
      errors++;
    end
    drain("reset in mid-frame");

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

    if (errors == 0) begin
      $display("PASS tb_enc: %0d frames, %0d framing errors", frames_checked, expected_errors);
    end else begin
      $display("FAIL tb_enc: %0d errors", errors);
    end
    $finish;
  end

endmodule
