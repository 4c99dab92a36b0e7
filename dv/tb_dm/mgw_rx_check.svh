// Register reference and information checker

// What the decoder does with a frame
typedef enum {
  RX_FRAME_KEPT,
  RX_FRAME_ABORTED,
  RX_FRAME_DROPPED
} mgw_rx_fate_e;

// Where a frame stands in the decoder's schedule
typedef enum {
  RX_SCHED_NONE,
  RX_SCHED_FILL,
  RX_SCHED_WAIT,
  RX_SCHED_DECODE,
  RX_SCHED_DROP_SET,
  RX_SCHED_DROP_MODE,
  RX_SCHED_DROP_DECODE,
  RX_SCHED_ABORT
} mgw_rx_sched_e;

typedef class mgw_rx_expect;

// A frame from its first LLR beat on, with the cycles in which the decoder takes its beats
class mgw_rx_frame;
  int            seq;
  int            group;
  int            frame;
  longint        t_first;
  longint        t_last = -1;
  longint        sof_first;
  longint        sof_last;
  bit            started = 0;
  mgw_rx_dec_cfg cfg;

  // Beat 127 at the decoder, or -1 while it has not come or never will
  longint        fill_end = -1;
  bit            tail_lost = 0;
  bit            cut = 0;

  // Fate: a frame dropped at its start of frame is never held, and a held frame leaves in
  // cycle left_at
  bit            dropped = 0;
  bit            mode_dropped = 0;
  bit            aborted = 0;
  longint        left_at = -1;

  // Schedule: the set, the two slot starts considered, the decode start or drop, and the launch
  // and reads that egress shows
  mgw_rx_sched_e sched = RX_SCHED_NONE;
  int            set = -1;
  longint        slot_first = -1;
  longint        start = -1;
  longint        drop_at = -1;
  longint        due = -1;
  longint        launch = -1;
  longint        read_done = -1;
  longint        done_at = -1;
  mgw_rx_expect  record;

  // Staircase block with its LLRs and step
  bit            block = 0;
  byte           llr[];
  longint        step_at = -1;

  // Cycle in which the frame gave its set back, or -1 while it holds it
  function longint freed_at();
    case (sched)
      RX_SCHED_DROP_DECODE: return drop_at;
      RX_SCHED_ABORT:       return left_at;
      RX_SCHED_DECODE:      return launch;
      default:              return -1;
    endcase
  endfunction
endclass

class mgw_rx_expect;
  int            seq;
  int            group;
  int            frame;
  bit            complete = 0;
  mgw_rx_frame   source_frame;
  mgw_rx_dec_cfg cfg;
  byte           info[RX_INFO_BITS];
  int            res[24];
  bit [31:0]     status;
  mgw_rx_bits_t  sent;
  bit            block = 0;
  bit            modelled = 0;

  // Kept frames leave, dropped and aborted ones never do
  function mgw_rx_fate_e fate();
    if (source_frame.dropped) return RX_FRAME_DROPPED;
    if (source_frame.aborted || !complete) return RX_FRAME_ABORTED;
    return RX_FRAME_KEPT;
  endfunction
endclass

class mgw_rx_checker;
  virtual mgw_dm_tb_if vif;
  bit                  hard;
  mgw_rx_source        src;
  longint              cyc = 0;
  longint              watchdog = 400000;
  bit                  verbose = 0;

  // Demapper output timing: a word is taken lat_word (and one more for the first word of a
  // frame) cycles after its last symbol beat, passes the units in unit_stages + 1 cycles that
  // are not holds, and an LLR beat is first valid 2 cycles after the word that completes it
  // enters the output buffer, each no earlier than one cycle after the one before. Word 8m holds
  // the units for a cycle when it would enter while LLR beat 9m - 3 is not yet valid.
  int                  lat_word = 2;
  int                  lat_llr;
  int                  unit_stages;
  longint              hold_at[$];
  int                  hold_group[$];
  longint              tail_before[3] = '{default: -1000};
  longint              word_at = -1000;
  longint              llr_at = -1000;
  longint              word_before = -1000;
  longint              llr_before = -1000;
  int                  next_word = 0;
  int                  next_llr = 0;
  longint              word_valid[RX_GROUP_WORDS];
  longint              llr_valid[RX_GROUP_OUT_BEATS];

  // Egress has read a set at slot start S once beat read_beat of the frame in it was first valid
  // in cycle S - 2 or earlier
  int                  read_beat = 111;

  // The decoder's schedule is followed this many cycles behind the ports, so that every launch
  // and read of egress that a decision depends on has shown on m_axis_info
  int                  lag;

  // Demapper registers
  bit                  dm_valid = 0;
  bit                  dm_pending = 0;
  bit                  dm_pending_sys = 0;
  int                  commits_applied = 0;
  int                  sys_commits_applied = 0;
  int                  table_id = 0;
  longint              dec_commit_at[$];

  // Decoder registers
  mgw_rx_dec_cfg       dec_shadow = new();
  mgw_rx_dec_cfg       dec_active = new();
  bit                  dec_pending = 0;
  int                  dec_writes = 0;
  int                  dec_commit_writes = 0;
  int                  dec_events_near_sof = 0;
  int                  presetn_near_sof = 0;

  // Symbol stream
  bit                  synced = 0;
  int                  beat = 0;
  bit                  group_demapped = 0;
  int                  groups_started = 0;
  int                  groups_demapped = 0;
  int                  groups_discarded = 0;
  int                  flywheel_starts = 0;
  int                  resyncs = 0;
  int                  group_table[$];
  int                  group_syms[];
  mgw_rx_frame         open_frame;
  mgw_rx_frame         last_closed;
  mgw_rx_frame         sof_q[$];
  longint              sof_taken[$];

  // Symbol beat accepted in the cycle before, which the demapper takes in this one
  bit                  beat_held = 0;
  bit [4095:0]         beat_held_data;
  bit                  beat_held_mark;
  longint              beat_held_at;
  int                  seq_next = 0;

  // Decoder occupancy and the running mode
  mgw_rx_frame         held[$];
  int                  running_mode = 0;
  mgw_rx_frame         sof_log[$];
  int                  mode_drops = 0;
  int                  mode_starts = 0;

  // Output frames
  mgw_rx_expect        expect_q[$];
  int                  out_beat = 0;
  byte                 out_info[];
  int                  frames_expected = 0;
  int                  frames_checked = 0;
  int                  frames_missing = 0;
  int                  frames_flushed = 0;
  int                  frames_cut = 0;
  int                  frames_clean = 0;
  int                  frames_aborted = 0;
  int                  frames_dropped = 0;
  int                  aborted_by_resync = 0;
  int                  aborted_by_gap = 0;
  int                  tails_lost = 0;
  int                  heads_lost = 0;
  int                  longest_kept_span = 0;
  int                  shortest_aborted_span = 1000000;
  bit                  check_sent = 0;
  int                  halves_seen[int];
  bit [31:0]           status_seen[int];
  bit                  rst_n_prev = 0;
  bit                  presetn_prev = 0;

  // Output timing
  longint              first_beat_at = -1;
  longint              last_frame_out_at = -1000000;
  bit                  first_beat_stalled = 0;
  int                  frame_stalls = 0;
  int                  latency_exact = 0;
  int                  latency_bounded = 0;

  // Decoder schedule
  longint              c0 = 0;
  longint              decided = 0;
  mgw_rx_frame         arrive_q[$];
  mgw_rx_frame         in_frame;
  mgw_rx_frame         set_owner[`MGW_SETS];
  mgw_rx_frame         set_reader[`MGW_SETS];
  int                  fill_pointer = 0;
  longint              channel_free[2] = '{0, 0};
  mgw_rx_frame         decode_q[$];
  mgw_rx_frame         launch_q[$];
  bit                  out_valid_seen = 0;
  bit                  read_seen = 0;
  int                  set_drops = 0;
  int                  decode_drops = 0;
  int                  decode_starts = 0;
  int                  second_slot_starts = 0;
  int                  reads_near_start = 0;
  int                  launches_near_sof = 0;

  // Output sink of the drop tests. With steer_reads it holds the beat before read_beat, so that
  // read_beat is first valid two cycles or one cycle before a slot start at which the next frame
  // of the set decides.
  bit                  sink_on = 0;
  int                  sink_ready_percent = 100;
  bit                  steer_reads = 0;
  mgw_rx_frame         steer_frame;
  longint              steer_target = -1;
  int                  steer_choice = 0;
  int                  reads_free_at_edge = 0;
  int                  reads_busy_at_edge = 0;

  // Staircase framing, chain and flush
  bit                  dm_stair_shadow = 0;
  bit                  dm_stair_active = 0;
  bit                  group_blocks = 0;
  mgw_rx_frame         block_q[$];
  mgw_rx_frame         fill_q[$];
  mgw_rx_expect        model_q[$];
  bit                  chain_open = 0;
  longint              chain_last_start = -1;
  longint              chain_last_step = -1;
  longint              last_block_start = -1;
  longint              flush_from = -1;
  longint              flush_until = -1;
  bit                  out_block = 0;
  int                  blocks_pushed = 0;
  int                  blocks_checked = 0;
  int                  blocks_flush_dropped = 0;
  int                  blocks_mode_dropped = 0;
  int                  blocks_aborted = 0;
  int                  chain_starts = 0;
  int                  chain_breaks = 0;
  int                  block_latency_exact = 0;
  int                  uncorrectable_blocks = 0;

  // Output hold
  bit                  info_held = 0;
  bit [477:0]          info_held_data;
  bit [33:0]           info_held_user;
  bit                  info_held_last;
  int                  info_stalls = 0;

  function new(virtual mgw_dm_tb_if vif, bit hard, mgw_rx_source src);
    this.vif  = vif;
    this.hard = hard;
    this.src  = src;
    lat_llr   = hard ? 10 : 12;
    unit_stages = lat_llr - 3;
    lag       = `MGW_EG_OUT_LAT + 4;
    group_syms = new[RX_GROUP_SYMS];
    out_info = new[RX_INFO_BITS];
    mgw_dm_dpi_clear(RX_SLOT_SHADOW);
    mgw_dm_dpi_clear(RX_SLOT_ACTIVE);
  endfunction

  // Reset the register reference
  function void regs_reset();
    mgw_dm_dpi_clear(RX_SLOT_SHADOW);
    dm_valid       = 0;
    dm_pending     = 0;
    dm_pending_sys = 0;
    dec_shadow     = new();
    dec_active     = new();
    dec_pending    = 0;
    dec_commit_at.delete();
    dm_stair_shadow = 0;
  endfunction

  static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function bit [31:0] mag_word(int slot, int dim, int half);
    bit [31:0] word = 0;
    for (int k = 0; k < 4; k++) word[8*k+:6] = mgw_dm_dpi_get_mag(slot, dim, 4 * half + k);
    return word;
  endfunction

  // Count decoder register events that land within two cycles of a start of frame
  function void decoder_event(string what);
    foreach (sof_q[i]) if (sof_q[i].sof_first - cyc <= 2) dec_events_near_sof++;
    foreach (sof_taken[i]) if (cyc - sof_taken[i] <= 2) dec_events_near_sof++;
    if (verbose) $display("[%0d] checker: %s", cyc, what);
  endfunction

  // Track a completed APB write
  function void apb_write(bit [12:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [11:0] offset = address[11:0];
    if (address[12]) begin
      if (offset == 12'h008) begin
        mgw_dm_dpi_set_shift(RX_SLOT_SHADOW,
                            merge(mgw_dm_dpi_get_shift(RX_SLOT_SHADOW), data, strobe) & 'hF);
        if (strobe[RX_DM_STAIR_BIT/8]) dm_stair_shadow = data[RX_DM_STAIR_BIT];
      end else if (offset == 12'h00C) begin
        if (strobe[0] && (data[0] || data[1])) begin
          dm_pending = 1;
          dm_pending_sys |= data[1];
        end
      end else if (offset >= 12'h040 && offset <= 12'h05C && offset[1:0] == 0) begin
        int        dim = (offset - 12'h040) / 8;
        int        half = ((offset - 12'h040) / 4) % 2;
        bit [31:0] word = merge(mag_word(RX_SLOT_SHADOW, dim, half), data, strobe);
        for (int k = 0; k < 4; k++) mgw_dm_dpi_set_mag(RX_SLOT_SHADOW, dim, 4 * half + k, word[8*k+:6]);
      end else if (offset >= 12'h100 && offset <= 12'h1FC && offset[1:0] == 0) begin
        int label = (offset - 12'h100) / 4;
        bit [31:0] word = merge(mgw_dm_dpi_get_point(RX_SLOT_SHADOW, label), data, strobe);
        mgw_dm_dpi_set_point(RX_SLOT_SHADOW, label, word[15:0]);
      end
      return;
    end

    // Decoder shadow registers and commit
    case (offset)
      12'h008: dec_shadow.write_ctrl(merge(dec_shadow.ctrl_word(), data, strobe), strobe);
      12'h00C: dec_shadow.write_scale(merge(dec_shadow.scale_word(), data, strobe));
      12'h010: dec_shadow.write_weights(merge(dec_shadow.weights_word(), data, strobe));
      12'h014: dec_shadow.write_thresh(merge(dec_shadow.thresh_word(), data, strobe));
      12'h01C: dec_shadow.write_iter56(merge(dec_shadow.iter56_word(), data, strobe));
      12'h018: if (strobe[0] && data[0]) begin
        dec_pending = 1;
        dec_commit_writes++;
      end
      default: return;
    endcase
    dec_writes++;
    decoder_event($sformatf("decoder write to 0x%03h", offset));
  endfunction

  // Apply a pending commit at a group start
  function void group_start(bit resync, longint accepted);
    if (resync) begin
      resyncs++;
      cut_group(accepted);
    end
    open_frame = null;
    demap_restart(resync, accepted);
    if (dm_pending && presetn_prev) begin
      mgw_dm_dpi_copy(RX_SLOT_ACTIVE, RX_SLOT_SHADOW);
      dm_stair_active = dm_stair_shadow;
      dm_valid = 1;
      commits_applied++;
      table_id++;
      if (dm_pending_sys) begin
        sys_commits_applied++;
        dec_commit_at.push_back(cyc + 1);
      end
      dm_pending = 0;
      dm_pending_sys = 0;
    end
    group_demapped = dm_valid && presetn_prev;
    group_blocks = dm_stair_active;
    groups_started++;
    if (group_demapped) groups_demapped++;
    else if (presetn_prev && vif.presetn) groups_discarded++;
    group_table.push_back(group_demapped ? table_id : -1);
    if (verbose)
      $display("[%0d] checker: group %0d %s with table %0d%s", cyc, groups_started - 1,
               group_demapped ? "demapped" : "discarded", table_id, resync ? " (resync)" : "");
  endfunction

  // Group beat that holds the last quarter of a word
  static function int word_beat(int word);
    return word == RX_GROUP_WORDS - 1 ? RX_GROUP_BEATS - 1 : (3 * word + 2) / 4;
  endfunction

  // Tell whether the demapper's units stand still in a cycle
  function bit units_hold(longint at);
    foreach (hold_at[i]) if (hold_at[i] == at) return 1;
    return 0;
  endfunction

  // Cycle in which the third LLR beat before beat 9m of the group was first valid
  function longint beat_back(int m);
    return m == 0 ? tail_before[0] : llr_valid[9*m-3];
  endfunction

  // Time the words and LLR beats that a symbol beat at group position completes
  function void demap_timing(int position, longint accepted);
    while (hold_at.size() > 0 && hold_at[0] < accepted) begin
      void'(hold_at.pop_front());
      void'(hold_group.pop_front());
    end
    while (next_word < RX_GROUP_WORDS && word_beat(next_word) == position) begin
      bit     first = next_word == 0 || next_word == 114 || next_word == 228;
      longint earliest = accepted + lat_word + (first ? 1 : 0);
      longint enter;
      int     moves = 0;

      // Take the word in the first cycle that is not a hold
      word_at = earliest > word_at + 1 ? earliest : word_at + 1;
      while (units_hold(word_at)) word_at++;
      word_valid[next_word] = word_at;

      // Walk it through the units
      enter = word_at;
      while (moves <= unit_stages) begin
        enter++;
        if (!units_hold(enter)) moves++;
      end

      // Hold the units while the output buffer still has three beats to send
      if (next_word % 8 == 0 && next_word < RX_GROUP_WORDS - 1 &&
          beat_back(next_word / 8) > enter) begin
        hold_at.push_back(enter);
        hold_group.push_back(groups_started);
        enter++;
      end

      // Time the LLR beats it completes
      while (next_llr < RX_GROUP_OUT_BEATS && (8 * next_llr + 7) / 9 == next_word) begin
        llr_at = enter + 2 > llr_at + 1 ? enter + 2 : llr_at + 1;
        llr_valid[next_llr] = llr_at;
        next_llr++;
      end
      next_word++;
    end
  endfunction

  // Start the timing of a new group. A cut keeps every word and beat of earlier groups and those
  // of the cut group due by the cycle after the marked beat, and the new group runs on from them.
  function void demap_restart(bit resync, longint accepted);
    if (resync) begin
      word_at = word_before;
      llr_at  = llr_before;
      for (int j = 0; j < next_word; j++) if (word_valid[j] <= accepted + 1) word_at = word_valid[j];
      for (int n = 0; n < next_llr; n++) if (llr_valid[n] <= accepted + 1) llr_at = llr_valid[n];
      for (int i = hold_at.size() - 1; i >= 0; i--)
        if (hold_group[i] == groups_started && hold_at[i] > accepted) begin
          hold_at.delete(i);
          hold_group.delete(i);
        end
    end
    for (int n = 0; n < next_llr; n++)
      if (!resync || llr_valid[n] <= accepted + 1)
        tail_before = '{tail_before[1], tail_before[2], llr_valid[n]};
    word_before = word_at;
    llr_before  = llr_at;
    next_word   = 0;
    next_llr    = 0;
  endfunction

  // Tell whether an LLR beat first valid in cycle due leaves after a resync whose marked beat
  // was accepted in cycle accepted
  function bit leaves_after_cut(longint due, longint accepted);
    return due <= accepted + 1;
  endfunction

  // Decide what a resynchronisation leaves of the frames of the cut group
  function void cut_group(longint accepted);
    mgw_rx_frame frame = open_frame;
    if (last_closed != null && last_closed.group == groups_started - 1 &&
        last_closed.fill_end >= 0 && !leaves_after_cut(last_closed.fill_end, accepted)) begin

      // Beat 127 of the frame before is discarded, so the decoder aborts that frame too
      last_closed.fill_end  = -1;
      last_closed.tail_lost = 1;
      tails_lost++;
      $display("[%0d] checker: resync discards beat 127 of seq %0d", cyc, last_closed.seq);
    end
    if (frame == null) return;
    frame.cut = 1;
    if (!leaves_after_cut(frame.sof_first, accepted)) begin

      // The first LLR beat is discarded, so the decoder never sees this frame
      if (sof_q.size() == 0 || sof_q[$] != frame || arrive_q.size() == 0 || arrive_q[$] != frame)
        $fatal(1, "checker: cut frame seq %0d is not the last start of frame due", frame.seq);
      void'(sof_q.pop_back());
      void'(arrive_q.pop_back());
      seq_next = (seq_next - 1) & 16'hFFFF;
      heads_lost++;
      $display("[%0d] checker: resync discards the first LLR beat of seq %0d", cyc, frame.seq);
      return;
    end
    push_record(frame);
  endfunction

  // Give a frame its sequence number where its first LLR beat completes; the decoder takes its
  // settings when the start of frame reaches it
  function void frame_start(int f, longint accepted);
    mgw_rx_frame frame = new();
    frame.seq       = seq_next;
    frame.group     = groups_started - 1;
    frame.frame     = f;
    frame.t_first   = accepted;
    frame.sof_first = llr_valid[128*f];
    frame.sof_last  = frame.sof_first;
    open_frame = frame;
    sof_q.push_back(frame);
    arrive_q.push_back(frame);
    seq_next = (seq_next + 1) & 16'hFFFF;
  endfunction

  // Take the decoder settings of every start of frame due at this edge
  function void decoder_sof_step();
    while (sof_q.size() > 0 && sof_q[0].sof_last <= cyc) begin
      mgw_rx_frame frame = sof_q.pop_front();
      if (dec_pending) begin
        dec_active  = dec_shadow.copy();
        dec_pending = 0;
      end
      frame.cfg     = dec_active.copy();
      frame.started = 1;
      sof_taken.push_back(cyc);
      sof_log.push_back(frame);
      if (verbose)
        $display("[%0d] checker: seq %0d starts with %s", cyc, frame.seq, frame.cfg.text());
    end
    while (sof_taken.size() > 0 && cyc - sof_taken[0] > 2) void'(sof_taken.pop_front());
  endfunction

  // Commit strobes of system commits reach the decoder as a write of 1 to COMMIT
  function void commit_pulse_step();
    while (dec_commit_at.size() > 0 && dec_commit_at[0] <= cyc) begin
      void'(dec_commit_at.pop_front());
      dec_pending = 1;
      decoder_event("system commit strobe");
    end
  endfunction

  // Queue the record of a frame in sequence order; its fate is read when it is passed over
  function mgw_rx_expect push_record(mgw_rx_frame frame);
    mgw_rx_expect record = new();
    record.seq   = frame.seq;
    record.group = frame.group;
    record.frame = frame.frame;
    record.source_frame = frame;
    frame.record = record;
    expect_q.push_back(record);
    return record;
  endfunction

  // Predict a frame from the symbols with the group's table, once its last symbol beat is in
  function void frame_expect(int f, longint accepted);
    mgw_rx_frame  frame = open_frame;
    mgw_rx_expect record;
    byte          llr[RX_FRAME_BITS];
    byte          info[RX_INFO_BITS];
    int           model_cfg[24];
    int           first_sym = (RX_FRAME_BITS * f) / 6;
    int           last_sym = (RX_FRAME_BITS * f + RX_FRAME_BITS - 1) / 6;
    open_frame   = null;
    frame.t_last = accepted;
    frame.fill_end = llr_valid[128*f+127];
    last_closed  = frame;
    record = push_record(frame);
    record.complete = 1;

    // Pass over a frame dropped at its start, whose beats the decoder discards unchecked
    if (frame.dropped) return;
    if (!frame.started)
      $fatal(1, "checker: seq %0d complete before its start of frame was taken", frame.seq);

    for (int s = first_sym; s <= last_sym; s++) begin
      int label = hard ? mgw_dm_dpi_label(RX_SLOT_ACTIVE, group_syms[s]) : 0;
      for (int b = 0; b < 6; b++) begin
        int n = 6 * s + b - RX_FRAME_BITS * f;
        if (n < 0 || n >= RX_FRAME_BITS) continue;
        llr[n] = hard ? byte'((label >> b) & 1) : byte'(mgw_dm_dpi_llr(RX_SLOT_ACTIVE, group_syms[s], b));
      end
    end
    record.cfg = frame.cfg;
    record.cfg.to_model(hard, model_cfg);
    mgw_rx_model_decode(model_cfg, llr, info, record.res);
    record.info = info;
    record.status = mgw_rx_model_status(record.res, record.seq);
    if (check_sent && src != null && record.group < src.started.size())
      record.sent = src.started[record.group].info[f];
    if (verbose)
      $display("[%0d] checker: seq %0d expected from group %0d frame %0d, %s, status 0x%08h", cyc,
               record.seq, record.group, f, record.cfg.text(), record.status);
  endfunction

  // Hold each accepted symbol beat for a cycle, because the demapper takes it one cycle later
  function void symbol_step();
    if (beat_held) begin
      beat_held = 0;
      symbol_take(beat_held_data, beat_held_mark, beat_held_at, 1);
    end
    if (!(vif.sym_tvalid && vif.sym_tready)) return;
    beat_held      = 1;
    beat_held_data = vif.sym_tdata;
    beat_held_mark = vif.sym_tuser[0];
    beat_held_at   = cyc;
  endfunction

  // Follow the demapper's group count. A beat taken just before rst_n still starts its group,
  // but none of its frames.
  function void symbol_take(bit [4095:0] data, bit mark, longint accepted, bit frames);
    if (!synced) begin
      if (!mark) return;
      synced = 1;
      beat = 0;
      group_start(0, accepted);
    end else if (beat == RX_GROUP_BEATS) begin
      beat = 0;
      if (!mark) flywheel_starts++;
      group_start(0, accepted);
    end else if (mark) begin
      group_start(1, accepted);
      beat = 0;
    end
    if (!frames) return;
    for (int k = 0; k < RX_SYMS_PER_BEAT; k++) group_syms[beat*RX_SYMS_PER_BEAT+k] = data[32*k+:32];
    if (group_demapped && group_blocks) begin
      demap_timing(beat, accepted);
      for (int b = 0; b < RX_SC_BLOCKS; b++) begin
        if (beat == llr_beat_at(RX_SC_BEATS * b + RX_SC_BEATS - 1) && open_frame != null &&
            open_frame.frame == b)
          block_finish(b, accepted);
        if (beat == llr_beat_at(RX_SC_BEATS * b)) block_begin(b, accepted);
      end
    end else if (group_demapped) begin
      demap_timing(beat, accepted);
      case (beat)
        0:   frame_start(0, accepted);
        86:  frame_start(1, accepted);
        171: frame_start(2, accepted);
        default: ;
      endcase
      case (beat)
        85:  if (open_frame != null) frame_expect(0, accepted);
        170: if (open_frame != null) frame_expect(1, accepted);
        255: if (open_frame != null) frame_expect(2, accepted);
        default: ;
      endcase
    end
    beat++;
  endfunction

  // Symbol beat of the group that completes LLR beat n
  static function int llr_beat_at(int n);
    return word_beat((8 * n + 7) / 9);
  endfunction

  // Open block b of the group where its first LLR beat is timed
  function void block_begin(int b, longint accepted);
    mgw_rx_frame frame = new();
    frame.seq       = seq_next;
    frame.group     = groups_started - 1;
    frame.frame     = b;
    frame.block     = 1;
    frame.t_first   = accepted;
    frame.sof_first = llr_valid[RX_SC_BEATS*b];
    frame.sof_last  = frame.sof_first;
    open_frame = frame;
    sof_q.push_back(frame);
    block_q.push_back(frame);
    seq_next = (seq_next + 1) & 16'hFFFF;
  endfunction

  // Close block b once its last symbol is in, with its LLRs from the group's table
  function void block_finish(int b, longint accepted);
    mgw_rx_frame  frame = open_frame;
    mgw_rx_expect record;
    int           first = RX_SC_BITS * b;
    open_frame     = null;
    frame.t_last   = accepted;
    frame.fill_end = llr_valid[RX_SC_BEATS*b+RX_SC_BEATS-1];
    last_closed    = frame;
    record = push_record(frame);
    record.complete = 1;
    record.block    = 1;
    frame.llr = new[RX_SC_BITS];
    for (int i = 0; i < RX_SC_BITS; i++) begin
      int n = first + i;
      int s = n / 6;
      frame.llr[i] = hard ? byte'((mgw_dm_dpi_label(RX_SLOT_ACTIVE, group_syms[s]) >> (n % 6)) & 1) :
                            byte'(mgw_dm_dpi_llr(RX_SLOT_ACTIVE, group_syms[s], n % 6));
    end
    if (check_sent && src != null && frame.group < src.started.size())
      record.sent = src.started[frame.group].info[b];
  endfunction

  // Take the finished blocks of the model in chain order
  function void model_pop();
    byte info[RX_SC_INFO_BITS];
    int  res[24];
    while (mgw_rx_sc_pop(info, res)) begin
      mgw_rx_expect record;
      if (model_q.size() == 0) $fatal(1, "checker: the model finished a block that was not pushed");
      record = model_q.pop_front();
      if (res[1] != record.seq)
        $fatal(1, "checker: the model finished seq %0d, seq %0d was next", res[1], record.seq);
      foreach (info[i]) record.info[i] = info[i];
      record.res      = res;
      record.status   = res[0];
      record.modelled = 1;
      if (verbose)
        $display("[%0d] checker: seq %0d from the model, status 0x%08h", cyc, record.seq,
                 record.status);
    end
  endfunction

  // End the chain at a break in cycle x and open the flush window up to F
  function void break_chain(longint x, string why);
    longint first_step = chain_last_step + `MGW_SC_STEP > x + `MGW_SC_FLUSH_LEAD ?
        chain_last_step + `MGW_SC_STEP : x + `MGW_SC_FLUSH_LEAD;
    flush_from  = x;
    flush_until = first_step + `MGW_SC_STEP * (`MGW_SC_FLUSH_STEPS - 1);
    chain_open  = 0;
    chain_breaks++;
    void'(mgw_rx_sc_end_chain());
    model_pop();
    $display("[%0d] checker: chain breaks in cycle %0d (%s), flush until %0d", cyc, x, why,
             flush_until);
  endfunction

  // Apply the chain, flush and mode rules to the blocks of cycle t
  function void block_cycle(longint t);
    mgw_rx_frame still[$];

    // Take block starts
    while (block_q.size() > 0 && block_q[0].sof_first <= t) begin
      mgw_rx_frame frame = block_q.pop_front();
      if (frame.sof_first != t) $fatal(1, "checker: start of block seq %0d passed over", frame.seq);
      if (!frame.started) $fatal(1, "checker: seq %0d reached the schedule before its settings", frame.seq);
      if (t >= flush_from && t < flush_until) begin
        frame.dropped = 1;
        frame.sched   = RX_SCHED_DROP_MODE;
        blocks_flush_dropped++;
        $display("[%0d] checker: seq %0d (group %0d block %0d) dropped in the flush", cyc,
                 frame.seq, frame.group, frame.frame);
        continue;
      end
      still.delete();
      foreach (held[i]) if (held[i].left_at < 0 || held[i].left_at >= t) still.push_back(held[i]);
      held = still;
      if (held.size() == 0) begin
        if (frame.cfg.run_mode() != running_mode) mode_starts++;
        running_mode = frame.cfg.run_mode();
      end else if (frame.cfg.run_mode() != running_mode) begin
        frame.dropped      = 1;
        frame.mode_dropped = 1;
        frame.sched        = RX_SCHED_DROP_MODE;
        mode_drops++;
        blocks_mode_dropped++;
        $display("[%0d] checker: seq %0d (group %0d block %0d) in mode %0d dropped at its start, %0d held in mode %0d",
                 cyc, frame.seq, frame.group, frame.frame, frame.cfg.run_mode(), held.size(),
                 running_mode);
        continue;
      end
      held.push_back(frame);
      frame.sched = RX_SCHED_FILL;
      fill_q.push_back(frame);
      last_block_start = t;
    end

    // Complete blocks, aborting those taken in a product mode at their tlast on beat 31
    while (fill_q.size() > 0 && fill_q[0].fill_end >= 0 && fill_q[0].fill_end <= t) begin
      mgw_rx_frame frame = fill_q.pop_front();
      int          model_cfg[24];
      byte         llr[RX_SC_BITS];
      if (frame.cfg.run_mode() != 2) begin
        frame.aborted = 1;
        frame.sched   = RX_SCHED_ABORT;
        frame.left_at = frame.fill_end;
        blocks_aborted++;
        $display("[%0d] checker: seq %0d (group %0d block %0d) aborted by tlast on beat 31 in mode %0d",
                 cyc, frame.seq, frame.group, frame.frame, frame.cfg.run_mode());
        continue;
      end
      frame.sched = RX_SCHED_DECODE;
      frame.step_at = frame.fill_end + `MGW_SC_STEP_LEAD;
      frame.cfg.to_model(hard, model_cfg);
      if (!chain_open) chain_starts++;
      foreach (llr[i]) llr[i] = frame.llr[i];
      void'(mgw_rx_sc_push(llr, model_cfg, frame.seq, !chain_open));
      chain_open       = 1;
      chain_last_start = frame.sof_first;
      chain_last_step  = frame.step_at;
      model_q.push_back(frame.record);
      blocks_pushed++;
      model_pop();
    end

    // Break the chain when no block starts within the period
    if (chain_open && t == chain_last_start + `MGW_SC_PERIOD && last_block_start == chain_last_start)
      break_chain(t, "timeout");
  endfunction

  // Tell whether the next output beat belongs to a block
  function bit block_output_next();
    if (out_beat != 0) return out_block;
    foreach (expect_q[i]) if (expect_q[i].fate() == RX_FRAME_KEPT) return expect_q[i].block;
    return 0;
  endfunction

  // Check one block output beat and the block at its last beat
  function void block_output_step();
    bit [33:0] user = vif.info_tuser;
    if (out_beat == 0) first_beat_at = cyc;
    if (user[0] !== (out_beat == 0) || user[1] !== 1'b1 || vif.info_tlast !== (out_beat == RX_SC_BEATS - 1))
      $fatal(1, "checker: block output beat %0d has tuser %b tlast %b", out_beat, user[1:0],
             vif.info_tlast);
    if (out_beat != RX_SC_BEATS - 1 && user[33:2] !== 0)
      $fatal(1, "checker: status set on block output beat %0d", out_beat);
    if (vif.info_tdata[477:444] !== 0) $fatal(1, "checker: bits 477:444 of block beat %0d not zero", out_beat);
    if ($isunknown(vif.info_tdata) || $isunknown(user)) $fatal(1, "checker: unknown output bits");
    for (int i = 0; i < 4; i++)
      for (int c = 0; c < 111; c++) out_info[(4*out_beat+i)*111+c] = vif.info_tdata[111*i+c];
    if (out_beat < RX_SC_BEATS - 1) begin
      out_beat++;
      return;
    end
    out_beat  = 0;
    out_block = 0;
    finish_block(user[33:2]);
  endfunction

  function void finish_block(bit [31:0] status);
    mgw_rx_expect record;
    mgw_rx_frame  frame;
    int           seq = status[15:0];
    int           wrong = 0;
    longint       due;
    while (expect_q.size() > 0 && expect_q[0].seq != seq) skip_frame(expect_q.pop_front());
    if (expect_q.size() == 0) $fatal(1, "checker: output block seq %0d was not expected", seq);
    record = expect_q.pop_front();
    frame  = record.source_frame;
    if (record.fate() != RX_FRAME_KEPT || !record.block)
      $fatal(1, "checker: seq %0d (group %0d unit %0d) left as a block, but it was %s", seq,
             record.group, record.frame, !record.block ? "a frame" : record.fate().name());
    if (!record.modelled)
      $fatal(1, "checker: seq %0d left before the model finished it", seq);
    frames_expected++;

    // Time the first beat at LAT_S, or in the cycle after the last beat of the block before
    due = frame.sof_first + frame.cfg.latency();
    if (last_frame_out_at + 1 > due) due = last_frame_out_at + 1;
    if (first_beat_at < due)
      $fatal(1, "checker: seq %0d first beat %0d cycles after its start of frame, due after %0d", seq,
             first_beat_at - frame.sof_first, due - frame.sof_first);
    if (!first_beat_stalled) begin
      if (first_beat_at != due || (frame_stalls == 0 && cyc != first_beat_at + RX_SC_BEATS - 1))
        $fatal(1, "checker: seq %0d beats from %0d to %0d cycles after its start of frame, due at %0d",
               seq, first_beat_at - frame.sof_first, cyc - frame.sof_first, due - frame.sof_first);
      if (due == frame.sof_first + frame.cfg.latency()) block_latency_exact++;
    end
    last_frame_out_at  = cyc;
    first_beat_stalled = 0;
    frame_stalls       = 0;
    frame.left_at      = cyc;

    if (status !== record.status)
      $fatal(1, "checker: seq %0d (group %0d block %0d) status 0x%08h, model 0x%08h with %s", seq,
             record.group, record.frame, status, record.status, frame.cfg.text());
    for (int i = 0; i < RX_SC_INFO_BITS; i++) begin
      if (out_info[i] != record.info[i]) begin
        if (wrong < 4)
          $display("checker: seq %0d row %0d column %0d is %0d, model %0d", seq, i / 111, i % 111,
                   out_info[i], record.info[i]);
        wrong++;
      end
    end
    if (wrong != 0)
      $fatal(1, "checker: seq %0d (group %0d block %0d) has %0d information bits unlike the model",
             seq, record.group, record.frame, wrong);
    if (record.sent.size() != 0) begin
      for (int i = 0; i < RX_SC_INFO_BITS; i++) wrong += out_info[i] != record.sent[i];
      if (wrong != 0)
        $fatal(1, "checker: seq %0d (group %0d block %0d) has %0d information bits unlike the source",
               seq, record.group, record.frame, wrong);
      frames_clean++;
    end
    uncorrectable_blocks += status[30];
    halves_seen[status[19:16]]++;
    status_seen[seq] = status;
    frames_checked++;
    blocks_checked++;
    if (verbose || blocks_checked % 48 == 0)
      $display("[%0d] checker: %0d blocks match the model, last seq %0d status 0x%08h", cyc,
               blocks_checked, seq, status);
  endfunction

  function string block_summary();
    return $sformatf({"%0d blocks pushed to the model, %0d checked, %0d chain starts, %0d breaks, ",
                      "%0d dropped in a flush, %0d dropped for their mode, %0d aborted, ",
                      "%0d uncorrectable, latency exact for %0d"},
                     blocks_pushed, blocks_checked, chain_starts, chain_breaks,
                     blocks_flush_dropped, blocks_mode_dropped, blocks_aborted,
                     uncorrectable_blocks, block_latency_exact);
  endfunction

  // Check one output beat and a whole frame at its last beat
  function void output_step();
    bit [33:0] user;

    // Hold a stalled beat to the AXI rules
    if (info_held && (vif.info_tvalid !== 1'b1 || vif.info_tdata !== info_held_data ||
                      vif.info_tuser !== info_held_user || vif.info_tlast !== info_held_last))
      $fatal(1, "checker: output beat %0d changed or dropped while stalled", out_beat);
    info_held = vif.info_tvalid === 1'b1 && vif.info_tready !== 1'b1;
    if (info_held) begin
      info_stalls++;
      frame_stalls++;
      if (out_beat == 0) first_beat_stalled = 1;
      info_held_data = vif.info_tdata;
      info_held_user = vif.info_tuser;
      info_held_last = vif.info_tlast;
    end

    if (!(vif.info_tvalid && vif.info_tready)) return;
    if (block_output_next()) begin
      out_block = 1;
      block_output_step();
      return;
    end
    user = vif.info_tuser;
    if (user[0] && out_beat != 0) begin
      frames_cut++;
      out_beat = 0;
    end
    if (out_beat == 0) first_beat_at = cyc;
    if (user[0] !== (out_beat == 0) || user[1] !== (out_beat < 119) || vif.info_tlast !== (out_beat == 119))
      $fatal(1, "checker: output beat %0d has tuser %b tlast %b", out_beat, user[1:0], vif.info_tlast);
    if (out_beat != 119 && user[33:2] !== 0) $fatal(1, "checker: status set on output beat %0d", out_beat);
    if (out_beat == 119 && vif.info_tdata[477:239] !== 0)
      $fatal(1, "checker: upper field of output beat 119 not zero");
    if ($isunknown(vif.info_tdata) || $isunknown(user)) $fatal(1, "checker: unknown output bits");
    for (int c = 0; c < 239; c++) begin
      out_info[2*out_beat*239+c] = vif.info_tdata[c];
      if (out_beat < 119) out_info[(2*out_beat+1)*239+c] = vif.info_tdata[239+c];
    end
    if (out_beat < 119) begin
      out_beat++;
      return;
    end
    out_beat = 0;
    finish_frame(user[33:2]);
  endfunction

  // Pass over frames that left no output: those predicted aborted or dropped, and any other as
  // missing
  function void skip_frame(mgw_rx_expect record);
    case (record.fate())
      RX_FRAME_ABORTED: begin

        // A frame that a resync cut may overrun before the next group brings a start of frame
        frames_aborted++;
        if (record.source_frame.cut || record.source_frame.tail_lost) aborted_by_resync++;
        else aborted_by_gap++;
        if (verbose) $display("[%0d] checker: seq %0d aborted as predicted", cyc, record.seq);
      end
      RX_FRAME_DROPPED: begin
        frames_dropped++;
        if (verbose) $display("[%0d] checker: seq %0d dropped as predicted", cyc, record.seq);
      end
      default: begin
        frames_expected++;
        $display("[%0d] checker: seq %0d (group %0d frame %0d) did not leave", cyc, record.seq,
                 record.group, record.frame);
        frames_missing++;
      end
    endcase
  endfunction

  function void finish_frame(bit [31:0] status);
    mgw_rx_expect record;
    int           seq = status[15:0];
    int           wrong = 0;
    while (expect_q.size() > 0 && expect_q[0].seq != seq) skip_frame(expect_q.pop_front());
    if (expect_q.size() == 0) $fatal(1, "checker: output frame seq %0d was not expected", seq);
    record = expect_q.pop_front();
    if (record.fate() == RX_FRAME_ABORTED)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) left, but the decoder should have aborted it",
             seq, record.group, record.frame);
    if (record.fate() == RX_FRAME_DROPPED)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) left, but the decoder should have dropped it",
             seq, record.group, record.frame);
    frames_expected++;
    check_latency(record);
    if (status !== record.status)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) status 0x%08h, model 0x%08h with %s", seq,
             record.group, record.frame, status, record.status, record.cfg.text());
    foreach (out_info[i]) begin
      if (out_info[i] != record.info[i]) begin
        if (wrong < 4)
          $display("checker: seq %0d row %0d column %0d is %0d, model %0d", seq, i / 239, i % 239,
                   out_info[i], record.info[i]);
        wrong++;
      end
    end
    if (wrong != 0)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) has %0d information bits unlike the model",
             seq, record.group, record.frame, wrong);
    if (record.sent.size() != 0) begin
      foreach (out_info[i]) wrong += out_info[i] != record.sent[i];
      if (wrong != 0)
        $fatal(1, "checker: seq %0d (group %0d frame %0d) has %0d information bits unlike the source",
               seq, record.group, record.frame, wrong);
      frames_clean++;
    end
    halves_seen[status[19:16]]++;
    status_seen[seq] = status;
    frames_checked++;
    if (verbose || frames_checked % 12 == 0)
      $display("[%0d] checker: %0d frames match the model, last seq %0d status 0x%08h", cyc,
               frames_checked, seq, status);
  endfunction

  // Check when a frame left. With the output ready for its first beat and the frame before it
  // gone ahead of its launch, the first beat leaves exactly at the latency of its mode after the
  // start of frame and the frame's beats follow back to back. Otherwise it leaves no earlier.
  function void check_latency(mgw_rx_expect record);
    mgw_rx_frame frame = record.source_frame;
    int          latency = record.cfg.latency();
    longint      earliest = frame.sof_first + latency;
    longint      latest = frame.sof_last + latency;
    bit          free_run = !first_beat_stalled &&
                            last_frame_out_at < earliest - `MGW_EG_OUT_LAT - 1;
    if (first_beat_at < earliest)
      $fatal(1, "checker: seq %0d first beat left %0d cycles after its start of frame, the latency is %0d",
             record.seq, first_beat_at - frame.sof_first, latency);
    if (free_run) begin
      if (first_beat_at > latest)
        $fatal(1, "checker: seq %0d first beat left %0d to %0d cycles after its start of frame, the latency is %0d",
               record.seq, first_beat_at - frame.sof_last, first_beat_at - frame.sof_first, latency);
      if (frame_stalls == 0 && cyc != first_beat_at + 119)
        $fatal(1, "checker: seq %0d took %0d cycles from its first to its last beat with the output ready",
               record.seq, cyc - first_beat_at);
      if (frame.sof_first == frame.sof_last) latency_exact++;
      else latency_bounded++;
    end
    last_frame_out_at = cyc;
    first_beat_stalled = 0;
    frame_stalls = 0;
  endfunction

  // Slot starts and channels, counted from the first slot start after rst_n
  function longint slot_base();
    return c0 + 15;
  endfunction

  function longint slot_after(longint t);
    if (t < slot_base()) return slot_base();
    return slot_base() + `MGW_SLOT * ((t - slot_base()) / `MGW_SLOT + 1);
  endfunction

  function int channel_of(longint slot);
    return int'(((slot - slot_base()) / `MGW_SLOT) % 2);
  endfunction

  function bit slot_start(longint t);
    return t >= slot_base() && (t - slot_base()) % `MGW_SLOT == 0;
  endfunction

  // Follow the decoder's schedule up to the cycle whose every input has shown at the ports
  function void schedule_step();
    while (decided < cyc - lag) begin
      decided++;
      schedule_cycle(decided);
    end
  endfunction

  // Take the decoder's events of one cycle in the order the specification gives them
  function void schedule_cycle(longint t);
    mgw_rx_frame arriving = null;
    if (arrive_q.size() > 0 && arrive_q[0].sof_first == t) arriving = arrive_q.pop_front();
    if (arrive_q.size() > 0 && arrive_q[0].sof_first <= t)
      $fatal(1, "checker: start of seq %0d at cycle %0d was passed over", arrive_q[0].seq, t);

    // Close or abort the frame in progress
    if (in_frame != null && in_frame.fill_end == t) begin
      in_frame.sched = RX_SCHED_WAIT;
      in_frame.slot_first = first_slot(in_frame);
      decode_q.push_back(in_frame);
      if (t - in_frame.sof_first > longest_kept_span) longest_kept_span = int'(t - in_frame.sof_first);
      if (verbose) $display("[%0d] checker: seq %0d filled set %0d in cycle %0d", cyc, in_frame.seq,
                            in_frame.set, t);
      in_frame = null;
    end else if (in_frame != null && arriving != null) begin
      abort(in_frame, t, "cut by the next start of frame");
    end else if (in_frame != null && t == in_frame.sof_first + 127 + in_frame.cfg.idle_allowance()) begin
      abort(in_frame, t, "beat 127 not taken in time");
    end

    if (slot_start(t)) decode_slot(t);
    if (arriving != null) take_start(arriving, t);
    block_cycle(t);
  endfunction

  // First slot start a filled frame considers
  function longint first_slot(mgw_rx_frame frame);
    return frame.cfg.mode ? slot_after(frame.sof_first + `MGW_START_6) :
                            slot_after(frame.fill_end + `MGW_FILL_LAT);
  endfunction

  // Abort the frame in progress and give its set back to the fill pointer
  function void abort(mgw_rx_frame frame, longint t, string why);
    frame.sched   = RX_SCHED_ABORT;
    frame.aborted = 1;
    frame.left_at = t;
    fill_pointer  = frame.set;
    in_frame      = null;
    if (!frame.cut && !frame.tail_lost && frame.fill_end >= 0 &&
        frame.fill_end - frame.sof_first < shortest_aborted_span)
      shortest_aborted_span = int'(frame.fill_end - frame.sof_first);
    $display("[%0d] checker: seq %0d (group %0d frame %0d) aborted in cycle %0d, %s", cyc, frame.seq,
             frame.group, frame.frame, t, why);
  endfunction

  // Apply the mode rule and the set rule to a start of frame
  function void take_start(mgw_rx_frame frame, longint t);
    mgw_rx_frame still[$];
    mgw_rx_frame owner;
    foreach (held[i]) if (held[i].left_at < 0 || held[i].left_at >= t) still.push_back(held[i]);
    held = still;
    if (!frame.started) $fatal(1, "checker: seq %0d reached the schedule before its settings", frame.seq);
    if (held.size() == 0) begin
      if (frame.cfg.run_mode() != running_mode) mode_starts++;
      running_mode = frame.cfg.run_mode();
    end else if (frame.cfg.run_mode() != running_mode) begin
      frame.sched        = RX_SCHED_DROP_MODE;
      frame.dropped      = 1;
      frame.mode_dropped = 1;
      mode_drops++;
      $display("[%0d] checker: seq %0d (group %0d frame %0d) in mode %0d dropped at its start, %0d frames held in mode %0d (0 four-iteration, 1 six-iteration, 2 staircase)",
               cyc, frame.seq, frame.group, frame.frame, frame.cfg.run_mode(), held.size(),
               running_mode);
      return;
    end

    // A start of frame that aborts the frame in progress reuses its set, which the abort gave
    // back in this cycle
    owner = set_owner[fill_pointer];
    if (owner != null && owner.left_at == t && owner.sched == RX_SCHED_ABORT) owner = null;
    if (owner != null && (owner.freed_at() < 0 || owner.freed_at() >= t)) begin
      frame.sched   = RX_SCHED_DROP_SET;
      frame.dropped = 1;
      set_drops++;
      $display("[%0d] checker: seq %0d (group %0d frame %0d) dropped at its start, set %0d still holds seq %0d",
               cyc, frame.seq, frame.group, frame.frame, fill_pointer, owner.seq);
      return;
    end
    if (owner != null && owner.freed_at() == t - 1) launches_near_sof++;
    frame.sched = RX_SCHED_FILL;
    frame.set   = fill_pointer;
    set_owner[fill_pointer] = frame;
    fill_pointer = (fill_pointer + 1) % `MGW_SETS;
    held.push_back(frame);
    in_frame = frame;
    if (verbose) $display("[%0d] checker: seq %0d fills set %0d from cycle %0d", cyc, frame.seq, frame.set, t);
  endfunction

  // Tell whether egress has finished reading a set before slot start t
  function bit set_read(int set, longint t);
    mgw_rx_frame reader = set_reader[set];
    if (reader == null) return 1;
    if (reader.read_done < 0) return 0;
    return reader.read_done <= t - 2;
  endfunction

  // Start or drop the frames that consider slot start t
  function void decode_slot(longint t);
    mgw_rx_frame still[$];
    foreach (decode_q[i]) begin
      mgw_rx_frame frame = decode_q[i];
      int          channel = channel_of(t);
      bit          second = t == frame.slot_first + `MGW_SLOT;
      if (t != frame.slot_first && !second) begin
        still.push_back(frame);
        continue;
      end
      if (set_reader[frame.set] != null && set_reader[frame.set].read_done >= t - 4 &&
          set_reader[frame.set].read_done <= t) begin
        reads_near_start++;
        if (set_reader[frame.set].read_done == t - 2) reads_free_at_edge++;
        if (set_reader[frame.set].read_done == t - 1) reads_busy_at_edge++;
      end
      if (channel_free[channel] <= t && set_read(frame.set, t)) begin
        frame.sched = RX_SCHED_DECODE;
        frame.start = t;
        frame.due   = frame.sof_first + (frame.cfg.mode ? `MGW_LAUNCH_6 : `MGW_LAUNCH);
        channel_free[channel] = t + (frame.cfg.mode ? `MGW_DECODE_CYCLES_6 : `MGW_DECODE_CYCLES);
        set_reader[frame.set] = frame;
        launch_q.push_back(frame);
        decode_starts++;
        if (second) second_slot_starts++;
        if (verbose)
          $display("[%0d] checker: seq %0d starts decoding in set %0d at slot start %0d", cyc,
                   frame.seq, frame.set, t);
      end else if (second) begin
        frame.sched   = RX_SCHED_DROP_DECODE;
        frame.dropped = 1;
        frame.drop_at = t;
        frame.left_at = t;
        decode_drops++;
        $display("[%0d] checker: seq %0d (group %0d frame %0d) dropped at decode start %0d, %s",
                 cyc, frame.seq, frame.group, frame.frame, t,
                 !set_read(frame.set, t) ? $sformatf("set %0d still read for seq %0d", frame.set,
                                                     set_reader[frame.set].seq) : "channel busy");
      end else still.push_back(frame);
    end
    decode_q = still;
  endfunction

  // Follow egress launches and reads
  function void egress_step();
    mgw_rx_frame head = launch_q.size() > 0 ? launch_q[0] : null;
    if (block_output_next()) return;
    if (vif.info_tvalid === 1'b1 && out_beat == 0 && !out_valid_seen) begin
      out_valid_seen = 1;
      if (head == null) $fatal(1, "checker: output frame with no decoded frame waiting");
      head.launch = cyc - `MGW_EG_OUT_LAT;
      if (head.launch < head.due)
        $fatal(1, "checker: seq %0d launched in cycle %0d, due in %0d", head.seq, head.launch, head.due);
    end
    if (head == null) return;
    if (vif.info_tvalid === 1'b1 && out_beat == read_beat && !read_seen) begin
      read_seen = 1;
      head.read_done = cyc;
    end
    if (!(vif.info_tvalid && vif.info_tready) || out_beat != 119) return;
    if (vif.info_tuser[17:2] != head.seq)
      $fatal(1, "checker: output frame seq %0d, the schedule has seq %0d next", vif.info_tuser[17:2],
             head.seq);
    head.done_at   = cyc;
    head.left_at   = cyc;
    out_valid_seen = 0;
    read_seen      = 0;
    void'(launch_q.pop_front());
  endfunction

  // Drive m_axis_info_tready at random, or steer the reads of a set
  function void sink_step();
    bit          ready = $urandom_range(99, 0) < sink_ready_percent;
    mgw_rx_frame head = launch_q.size() > 0 ? launch_q[0] : null;
    mgw_rx_frame next;
    if (steer_reads && sink_ready_percent < 100 && head != null && out_beat == read_beat - 1) begin
      next = set_owner[head.set];
      if (next != null && next != head && next.sched inside {RX_SCHED_FILL, RX_SCHED_WAIT}) begin

        // Hold the output until the frame that waits for the set has its slot starts
        if (!next.cfg.mode && next.fill_end < 0) ready = 0;
        else begin
          if (steer_frame != head) begin
            longint slot = first_slot(next) + `MGW_SLOT * (steer_choice / 2);
            steer_frame  = head;
            steer_target = slot - 2 + steer_choice % 2;
            steer_choice = (steer_choice + 1) % 4;
            if (steer_target - 2 < cyc) steer_target = -1;
          end
          if (steer_target >= 0) ready = cyc == steer_target - 2;
        end
      end
    end
    vif.info_tready <= ready;
  endfunction

  // Drop what the datapath held
  function void datapath_reset();
    frames_flushed += expect_q.size() + sof_q.size();
    expect_q.delete();
    sof_q.delete();
    if (out_beat != 0) frames_cut++;
    out_beat = 0;
    info_held = 0;
    synced = 0;
    beat = 0;
    beat_held = 0;
    group_demapped = 0;
    word_at = -1000;
    llr_at = -1000;
    word_before = -1000;
    llr_before = -1000;
    next_word = 0;
    next_llr = 0;
    hold_at.delete();
    hold_group.delete();
    tail_before = '{default: -1000};
    seq_next = 0;
    open_frame = null;
    last_closed = null;
    held.delete();
    arrive_q.delete();
    in_frame     = null;
    set_owner    = '{default: null};
    set_reader   = '{default: null};
    fill_pointer = 0;
    channel_free = '{0, 0};
    decode_q.delete();
    launch_q.delete();
    out_valid_seen = 0;
    read_seen    = 0;
    c0           = cyc + 2;
    decided      = cyc;
    last_frame_out_at = -1000000;
    first_beat_stalled = 0;
    frame_stalls = 0;
    block_q.delete();
    fill_q.delete();
    model_q.delete();
    chain_open = 0;
    chain_last_start = -1;
    last_block_start = -1;
    flush_from = -1;
    flush_until = -1;
    out_block = 0;
    mgw_sc_reset();
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (cyc > watchdog) $fatal(1, "watchdog: test still running after %0d cycles", watchdog);

      // Take stream events with the registers as they stood in the cycle, so that a frame or
      // group starting at the edge that first samples presetn low still takes the old values
      if (!vif.rst_n) begin
        if (rst_n_prev) output_step();
        if (beat_held) symbol_take(beat_held_data, beat_held_mark, beat_held_at, 0);
        datapath_reset();
      end else begin
        decoder_sof_step();
        symbol_step();
        egress_step();
        output_step();
        schedule_step();
      end
      if (sink_on) sink_step();
      rst_n_prev = vif.rst_n;

      // Reset the registers at the end of the cycle
      if (!vif.presetn) begin
        if (presetn_prev) begin
          bit near = 0;
          decoder_event("presetn");
          foreach (sof_q[i]) if (sof_q[i].sof_first - cyc <= 2) near = 1;
          foreach (sof_taken[i]) if (cyc - sof_taken[i] <= 2) near = 1;
          presetn_near_sof += near;
          if (verbose) $display("[%0d] checker: presetn low", cyc);
        end
        regs_reset();
      end

      // Land commit strobes and register writes at the end of their cycle
      if (vif.presetn) begin
        commit_pulse_step();
        if (presetn_prev && vif.psel && vif.penable && vif.pready && vif.pwrite)
          apb_write(vif.paddr, vif.pwdata, vif.pstrb);
      end
      presetn_prev = vif.presetn;
    end
  endtask

  function bit kept_waiting();
    foreach (expect_q[i]) if (expect_q[i].fate() == RX_FRAME_KEPT) return 1;
    return 0;
  endfunction

  // Wait until every frame expected out has left
  task drain(int quiet = 1200);
    longint start = cyc;
    while (kept_waiting() && cyc - start < 20000) @(posedge vif.clk);
    repeat (quiet) @(posedge vif.clk);
    while (expect_q.size() > 0) skip_frame(expect_q.pop_front());
  endtask

  function string summary();
    return $sformatf({"%0d groups started (%0d unmarked, %0d resyncs), %0d demapped, %0d discarded, ",
                      "%0d commits (%0d system), %0d decoder writes (%0d commits), ",
                      "%0d register events within two cycles of a start of frame, ",
                      "%0d frames expected, %0d checked, %0d against the source, %0d aborted ",
                      "(%0d by resync, %0d by gaps), %0d first and %0d last LLR beats discarded by a resync, ",
                      "%0d dropped for their mode, %0d for want of a set, ",
                      "%0d at decode start, %0d decode starts (%0d at the second slot), ",
                      "%0d reads ending within two cycles of a slot start, ",
                      "%0d sets freed in the cycle before a start of frame, %0d mode changes, ",
                      "%0d missing, %0d flushed, %0d cut, latency exact for %0d frames and bounded ",
                      "for %0d, output stalled in %0d cycles"},
                     groups_started, flywheel_starts, resyncs, groups_demapped, groups_discarded,
                     commits_applied, sys_commits_applied, dec_writes, dec_commit_writes,
                     dec_events_near_sof + presetn_near_sof, frames_expected, frames_checked,
                     frames_clean, frames_aborted, aborted_by_resync, aborted_by_gap, heads_lost,
                     tails_lost, mode_drops,
                     set_drops, decode_drops, decode_starts, second_slot_starts, reads_near_start,
                     launches_near_sof, mode_starts, frames_missing, frames_flushed, frames_cut,
                     latency_exact, latency_bounded, info_stalls);
  endfunction
endclass
