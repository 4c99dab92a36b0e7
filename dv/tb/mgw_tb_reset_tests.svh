// Datapath reset top-level tests

class mgw_reset_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;
  mgw_sched_model   sched;
  mgw_enc_tests     encoder;
  mgw_enc_env       enc;

  // Figures of the specification
  localparam int LATENCY = 441;
  localparam int ENC_LATENCY = 3;
  localparam int FILL_WRITE = 4;
  localparam int FRAME_BEATS = 128;
  localparam int SLOT = 16;
  localparam int DECODE_CYCLES = 256;

  // Frames sent after each release, which must all leave before the next pulse
  localparam int FRESH = 2;
  localparam int ENC_FRESH = 3;

  // Flags at the ports, numbered as the scoreboard numbers cycles
  longint           cyc = 0;
  longint           low_first = -1;
  longint           high_first = -1;
  longint           info_quiet_until = -1;
  longint           enc_quiet_until = -1;
  bit               info_valid_at_edge;
  bit               info_ready_at_edge;
  bit               enc_valid_at_edge;
  bit               enc_ready_at_edge;

  // Cycle number of the scoreboard less that of the encoder scoreboard, which starts later
  longint           enc_offset;

  // Frames counted up to the last pulse
  longint unsigned  counts_prev[`MGW_COUNTERS];
  longint           boundary_prev = 0;
  int               enc_errors_prev = 0;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
    sched    = env.sched;
  endfunction

  // Run a test of this class, leaving taken low for any other name
  task run(string name, output bit taken);
    taken = 1;
    case (name)
      "reset_read_sweep": test_read_sweep();
      default: taken = 0;
    endcase
  endtask

  // Check the stream flags against rst_n on every edge
  // A flag read at edge e shows the cycle after edge e - 1, so the reset level that governs it is
  // the one sampled at e - 1. Outputs stay quiet after a release until the first frame that
  // started after it is due.
  task watch_ports();
    bit rst_prev = 1;
    bit rst_prev2 = 1;
    #1;
    cyc = env.cyc;
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (!rst_prev) begin
        if (vif.llr_tready !== 1'b0 || vif.enc_in_tready !== 1'b0 || vif.info_tvalid !== 1'b0 ||
            vif.enc_out_tvalid !== 1'b0)
          $fatal(1, "reset sweep: in cycle %0d after rst_n was sampled low, s_axis_llr_tready %b, s_axis_enc_tready %b, m_axis_info_tvalid %b, m_axis_enc_tvalid %b",
                 cyc, vif.llr_tready, vif.enc_in_tready, vif.info_tvalid, vif.enc_out_tvalid);
      end else begin
        if (vif.llr_tready !== 1'b1)
          $fatal(1, "reset sweep: s_axis_llr_tready %b in cycle %0d after rst_n was sampled high",
                 vif.llr_tready, cyc);
        if (!rst_prev2 && vif.enc_in_tready !== 1'b1)
          $fatal(1, "reset sweep: s_axis_enc_tready %b in cycle %0d, the first after release",
                 vif.enc_in_tready, cyc);
      end
      if (cyc <= info_quiet_until && vif.info_tvalid !== 1'b0)
        $fatal(1, "reset sweep: m_axis_info_tvalid high in cycle %0d, after rst_n was sampled low in cycle %0d and before any later frame is due (cycle %0d)",
               cyc, low_first, info_quiet_until + 1);
      if (cyc <= enc_quiet_until && vif.enc_out_tvalid !== 1'b0)
        $fatal(1, "reset sweep: m_axis_enc_tvalid high in cycle %0d, after rst_n was sampled low in cycle %0d and before any later beat is due (cycle %0d)",
               cyc, low_first, enc_quiet_until + 1);

      // Note the edges that enter and leave the reset
      if (!vif.rst_n && rst_prev) begin
        low_first          = cyc;
        high_first         = -1;
        info_quiet_until   = 64'h7FFF_FFFF_FFFF;
        enc_quiet_until    = 64'h7FFF_FFFF_FFFF;
        info_valid_at_edge = vif.info_tvalid;
        info_ready_at_edge = vif.info_tready;
        enc_valid_at_edge  = vif.enc_out_tvalid;
        enc_ready_at_edge  = vif.enc_out_tready;
      end
      if (vif.rst_n && !rst_prev) begin
        high_first       = cyc;
        info_quiet_until = cyc + LATENCY;
        enc_quiet_until  = cyc + ENC_LATENCY;
      end
      rst_prev2 = rst_prev;
      rst_prev  = vif.rst_n;
    end
  endtask

  // Send the fresh frames back to back, then more frames until the pulse stops them
  task decoder_traffic(bit fresh_only, int gap);
    for (int i = 0; i < FRESH; i++)
      env.src.send(top.channel_frame(0, $urandom_range(720, 620), "fresh after rst_n"));
    if (fresh_only) return;
    forever begin
      mgw_frame frame = top.channel_frame(0, $urandom_range(720, 620), "in flight at rst_n");
      frame.gap_before = gap;
      gap = 0;
      env.src.send(frame);
    end
  endtask

  task encoder_traffic(bit fresh_only);
    for (int i = 0; i < ENC_FRESH; i++) enc.src.send(encoder.clean_frame("fresh after rst_n"));
    if (fresh_only) return;
    forever enc.src.send(encoder.clean_frame("in flight at rst_n"));
  endtask

  // Draw the sinks of a round, backpressured about one round in three
  function string set_sinks(bit ready);
    mgw_sink_mode_e mode = ready || $urandom_range(2, 0) != 0 ? SINK_READY :
        $urandom_range(1, 0) ? SINK_RANDOM : SINK_BURSTS;
    env.sink.mode          = mode;
    env.sink.ready_percent = $urandom_range(90, 50);
    env.sink.burst_max     = $urandom_range(40, 8);
    enc.sink.mode          = mode;
    enc.sink.ready_percent = $urandom_range(90, 50);
    enc.sink.burst_max     = $urandom_range(40, 8);
    case (mode)
      SINK_RANDOM:
      return $sformatf("ready %0d%% and %0d%%", env.sink.ready_percent, enc.sink.ready_percent);
      SINK_BURSTS:
      return $sformatf("stalls up to %0d and %0d", env.sink.burst_max, enc.sink.burst_max);
      default: return "ready";
    endcase
  endfunction

  // Wait for the fresh frames to leave, then stop just after the edge that takes beat 126 of
  // the next frame kept, whose beat 127 follows in the next cycle
  task wait_anchor(int results_first, int seen_first, output mgw_sched_frame anchor);
    forever begin
      @(posedge vif.clk);
      #1;
      if (env.results.size() >= results_first + FRESH && enc.seen.size() >= seen_first + ENC_FRESH &&
          sched.filling != null && sched.filling.beat == FRAME_BEATS - 1 &&
          sched.filling.t_sof > high_first) begin
        anchor = sched.filling;
        return;
      end
    end
  endtask

  // Count the frames stored in cycles first to last
  // A frame is counted when its last stripe write, 4 cycles after beat 127, is no later than
  // the cycle in which rst_n is first sampled low.
  function int frames_stored(longint first, longint last);
    int total = 0;
    foreach (sched.frames[i]) begin
      mgw_sched_frame frame = sched.frames[i];
      longint         written = frame.t_fill + FILL_WRITE;
      if (frame.t_fill < 0 || written < first || written > last) continue;
      if (frame.fate == SCHED_FLUSH && frame.t_leave < written) continue;
      total++;
    end
    return total;
  endfunction

  // Compare the frame counters with the events since the last pulse, up to and including the
  // edge that sampled rst_n low
  // The snapshot is taken after the release and before any frame sent after it can count, so
  // it holds exactly the events up to that edge.
  task check_counters(string what, longint boundary, longint start);
    longint unsigned counts[`MGW_COUNTERS];
    longint unsigned delta[`MGW_COUNTERS];
    int              expected[`MGW_COUNTERS];
    int              unsure_drops = 0;
    longint          first = boundary_prev + 1;
    string           names[`MGW_COUNTERS];
    int              checked[$] = '{CNT_FRAMES_IN, CNT_DROP_SOF, CNT_DROP_DECODE, CNT_FRAMING_ERR,
                                    CNT_FRAMES_OUT, CNT_UNCORR, CNT_ENC_FRAMES,
                                    CNT_ENC_FRAMING_ERR};

    names[CNT_FRAMES_IN]       = "FRAMES_IN";
    names[CNT_DROP_SOF]        = "DROP_SOF";
    names[CNT_DROP_DECODE]     = "DROP_DECODE";
    names[CNT_FRAMING_ERR]     = "FRAMING_ERR";
    names[CNT_FRAMES_OUT]      = "FRAMES_OUT";
    names[CNT_UNCORR]          = "UNCORRECTABLE";
    names[CNT_ENC_FRAMES]      = "ENC_FRAMES";
    names[CNT_ENC_FRAMING_ERR] = "ENC_FRAMING_ERR";

    if (env.cyc + 4 >= start + FRAME_BEATS)
      $fatal(1, "%s: counter snapshot asked in cycle %0d, too late for frames started in cycle %0d",
             what, env.cyc, start);
    env.apb.read_counters(counts);
    foreach (counts[i]) delta[i] = counts[i] - counts_prev[i];

    // Predict each counter from the schedule predictor and both scoreboards
    expected = '{default: 0};
    expected[CNT_FRAMES_IN]   = frames_stored(first, boundary);
    expected[CNT_DROP_SOF]    = sched.count(SCHED_DROP_SET, first, boundary) +
                                sched.count(SCHED_DROP_MODE, first, boundary);
    expected[CNT_DROP_DECODE] = sched.count(SCHED_DROP_DECODE, first, boundary);
    expected[CNT_FRAMING_ERR] = sched.count(SCHED_ABORT, first, boundary);
    expected[CNT_FRAMES_OUT]  = sched.count(SCHED_OUT, first, boundary);
    foreach (env.results[i])
      if (env.results[i].t_last >= first && env.results[i].t_last <= boundary)
        expected[CNT_UNCORR] += env.results[i].status[`MGW_STS_UNCORR];
    foreach (enc.seen[i])
      if (enc.seen[i].t_last + enc_offset >= first && enc.seen[i].t_last + enc_offset <= boundary)
        expected[CNT_ENC_FRAMES]++;
    expected[CNT_ENC_FRAMING_ERR] = enc.framing_errors - enc_errors_prev;

    // A frame whose drop at decode start falls on the edge that samples rst_n low may or may
    // not be counted, because the specification does not say
    foreach (sched.frames[i])
      if (sched.frames[i].fate == SCHED_FLUSH && sched.frames[i].t_leave == boundary &&
          sched.frames[i].t_fill >= 0 && sched.frames[i].t_start < 0 &&
          sched.frames[i].slot_first + SLOT == boundary)
        unsure_drops++;

    foreach (checked[k]) begin
      int i = checked[k];
      bit ok = delta[i] == expected[i] ||
          i == CNT_DROP_DECODE && delta[i] >= expected[i] && delta[i] <= expected[i] + unsure_drops;
      if (!ok)
        $fatal(1, "%s: %s rose by %0d in cycles %0d to %0d, expected %0d", what, names[i],
               delta[i], first, boundary, expected[i]);
    end
    counts_prev     = counts;
    boundary_prev   = boundary;
    enc_errors_prev = enc.framing_errors;
  endtask

  // Check that the fresh frames of a round left in order, once and on time
  function void check_fresh(string what, int results_first, int seen_first, int enc_first,
                            longint start);
    for (int i = 0; i < FRESH; i++) begin
      mgw_result result;
      if (results_first + i >= env.results.size())
        $fatal(1, "%s: fresh frame %0d never left", what, i);
      result = env.results[results_first+i];
      if (result.expected.seq != i || start >= 0 && result.expected.t_sof != start + i * FRAME_BEATS)
        $fatal(1, "%s: output %0d after the release is seq %0d from cycle %0d, expected seq %0d from cycle %0d",
               what, i, result.expected.seq, result.expected.t_sof, i, start + i * FRAME_BEATS);
    end
    if (env.results[results_first].latency != LATENCY)
      $fatal(1, "%s: first frame after the release left %0d cycles after its start of frame, expected %0d",
             what, env.results[results_first].latency, LATENCY);
    for (int i = 0; i < ENC_FRESH; i++) begin
      mgw_enc_seen seen;
      if (seen_first + i >= enc.seen.size())
        $fatal(1, "%s: fresh encoder frame %0d never left", what, i);
      seen = enc.seen[seen_first+i];
      if (seen.expected.index != enc_first + i)
        $fatal(1, "%s: encoder output %0d after the release is frame %0d, expected %0d", what, i,
               seen.expected.index, enc_first + i);
    end
    if (start >= 0 && enc.seen[seen_first].expected.t_in[0] + enc_offset != start)
      $fatal(1, "%s: encoder start of frame taken in cycle %0d, expected %0d", what,
             enc.seen[seen_first].expected.t_in[0] + enc_offset, start);
  endfunction

  // Name the state that a pulse found, from the predictor's view of the anchor frame and of
  // the frame decoding in the other channel
  function string pulse_state(mgw_sched_frame anchor, longint low);
    string          line;
    mgw_sched_frame other;
    if (anchor.t_start >= 0)
      line = $sformatf("decode start %0d, half %0d", anchor.t_start - anchor.t_fill,
                       (low - anchor.t_start) / 32);
    else
      line = $sformatf("decode start %0d not reached", anchor.slot_first - anchor.t_fill);
    foreach (sched.frames[i])
      if (sched.frames[i] != anchor && sched.frames[i].t_start >= 0 &&
          sched.frames[i].t_leave == low && sched.frames[i].fate == SCHED_FLUSH)
        other = sched.frames[i];
    if (other != null && low - other.t_start < DECODE_CYCLES)
      line = {line, $sformatf(", seq %0d in half %0d", other.seq, (low - other.t_start) / 32)};
    else if (other != null)
      line = {line, $sformatf(", seq %0d decoded", other.seq)};
    line = {line, info_valid_at_edge ? (info_ready_at_edge ? ", output beat taken" :
                                                             ", output beat held") : ""};
    line = {line, enc_valid_at_edge ? (enc_ready_at_edge ? ", encoder beat taken" :
                                                           ", encoder beat held") : ""};
    return line;
  endfunction

  // Drop rst_n in the decode of a frame at every offset of two slots, for 1 to 3 cycles
  // Each round starts with fresh frames on both datapaths in the first cycle after the previous
  // release, lets them leave, and pulses at an offset counted from the cycle after beat 127 of
  // the next frame, while the decoder carries traffic on every port.
  task test_read_sweep();
    int     widths[$] = '{1, 2, 3};
    int     offsets = 2 * SLOT;
    int     rounds = widths.size() * offsets;
    int     reached[3][32];
    int     started_reached = 0;
    int     held_reached = 0;
    int     taken_reached = 0;
    int     stored_edges[2] = '{0, 0};
    int     flushed_total = 0;
    int     started_before;
    longint start = -1;

    env.watchdog = env.cyc + 200000;
    encoder      = new(top);
    enc          = encoder.enc;
    enc.verbose  = env.verbose;
    fork
      enc.monitor();
      enc.sink.run();
      watch_ports();
    join_none
    @(posedge vif.clk);
    #1;
    enc_offset = env.cyc - enc.cyc;
    enc.baseline();
    counts_prev = env.base_counters;
    reached     = '{default: 0};

    for (int round = 0; round <= rounds; round++) begin
      bit             last = round == rounds;
      int             width = last ? 0 : widths[round/offsets];
      int             offset = round % offsets;
      int             results_first = env.results.size();
      int             seen_first = enc.seen.size();
      int             enc_first = enc.started;
      int             enc_flushed = enc.frames_flushed;
      int             gap = $urandom_range(SLOT - 1, 0);
      string          sinks = set_sinks(last);
      string          what = $sformatf("reset sweep: round %0d", round);
      mgw_sched_frame anchor;

      fork
        begin
          fork
            decoder_traffic(last, gap);
            encoder_traffic(last);
          join_none
          if (round > 0) check_counters(what, low_first, start);
          if (last) begin
            while (env.results.size() < results_first + FRESH || enc.seen.size() < seen_first + ENC_FRESH)
              @(posedge vif.clk);
          end else begin
            wait_anchor(results_first, seen_first, anchor);
            repeat (offset) @(posedge vif.clk);
            top.pulse_rst_n(width);
          end

          // Stop both sources under the reset, after the last edge that samples it low
          #1;
          disable fork;
        end
      join
      check_fresh(what, results_first, seen_first, enc_first, start);
      if (last) break;

      // Report the pulse against the frame it was timed from
      if (cyc != env.cyc) $fatal(1, "%s: port watch at cycle %0d, scoreboard at %0d", what, cyc, env.cyc);
      if (anchor.t_fill != low_first - 1 - offset || high_first >= 0)
        $fatal(1, "%s: rst_n sampled low from cycle %0d for offset %0d, beat 127 at %0d", what,
               low_first, offset, anchor.t_fill);
      reached[width-1][offset]++;
      started_reached += anchor.t_start >= 0;
      held_reached    += info_valid_at_edge && !info_ready_at_edge;
      taken_reached   += info_valid_at_edge && info_ready_at_edge;
      stored_edges[anchor.t_fill + FILL_WRITE <= low_first]++;
      flushed_total   += sched.count(SCHED_FLUSH, low_first, low_first);
      $display("%s, width %0d, offset %2d, sinks %s: seq %0d beat 127 at %0d, rst_n low in %0d to %0d, %s; %0d decoder and %0d encoder frames discarded",
               what, width, offset, sinks, anchor.seq, anchor.t_fill, low_first,
               low_first + width - 1, pulse_state(anchor, low_first),
               sched.count(SCHED_FLUSH, low_first, low_first), enc.frames_flushed - enc_flushed);
      start = low_first + width + 1;
    end

    // Require every width and offset once
    foreach (reached[w, o])
      if (w < widths.size() && o < offsets && reached[w][o] != 1)
        $fatal(1, "reset sweep: width %0d offset %0d reached %0d times", w + 1, o, reached[w][o]);
    $display("reset sweep: %0d pulses, widths 1 to 3 at offsets 0 to %0d, %0d frames discarded",
             rounds, offsets - 1, flushed_total);
    $display("reset sweep: %0d pulses after the anchor frame's decode start, %0d with an output beat held and %0d with one taken at the edge, %0d with the frame stored before the edge and %0d after",
             started_reached, held_reached, taken_reached, stored_edges[1], stored_edges[0]);

    // Carry on with both streams from fresh counts
    env.drain();
    enc.drain();
    env.baseline();
    enc.baseline();
    started_before = enc.started;
    fork
      for (int i = 0; i < 3; i++) env.src.send(top.channel_frame(0, 700));
      for (int i = 0; i < 3; i++) enc.src.send(encoder.clean_frame("after the sweep"));
    join
    env.expect_all_out(3);
    encoder.expect_all_out("reset sweep", started_before);
  endtask
endclass
