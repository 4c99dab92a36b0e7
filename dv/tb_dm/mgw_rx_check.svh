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
  RX_SCHED_OUT,
  RX_SCHED_DROP_SET,
  RX_SCHED_DROP_DECODE,
  RX_SCHED_ABORT
} mgw_rx_sched_e;

// What the schedule knows of a set, a channel or a read at a given edge
typedef enum {
  RX_FREE,
  RX_BUSY,
  RX_LATER,
  RX_UNSURE
} mgw_rx_state_e;

typedef class mgw_rx_expect;

// A frame from its first LLR beat on, with the edges where the decoder may take its start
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

  // Decoder occupancy: a frame dropped at its start of frame is never held, and a held frame
  // leaves at the edge in left_at
  bit            dropped = 0;
  bit            mode_dropped = 0;
  longint        left_at = -1;

  // Schedule: the set, the edges of beat 127 at the decoder, the decode start or drop, and the
  // launch and reads that egress shows
  mgw_rx_sched_e sched = RX_SCHED_NONE;
  int            set = -1;
  bit            keep_pending = 0;
  longint        fill_lo = -1;
  longint        fill_hi = -1;
  longint        start_lo = -1;
  longint        start_hi = -1;
  longint        drop_lo = -1;
  longint        drop_hi = -1;
  longint        due = -1;
  longint        launch = -1;
  longint        read_at = -1;
  longint        done_at = -1;
  mgw_rx_expect  record;
endclass

class mgw_rx_expect;
  int            seq;
  int            group;
  int            frame;
  mgw_rx_fate_e  fate = RX_FRAME_KEPT;
  mgw_rx_frame   source_frame;
  mgw_rx_dec_cfg cfg;
  byte           info[RX_INFO_BITS];
  int            res[24];
  bit [31:0]     status;
  mgw_rx_bits_t  sent;
endclass

class mgw_rx_checker;
  virtual mgw_dm_tb_if vif;
  bit                  hard;
  mgw_rx_source        src;
  longint              cyc = 0;
  longint              watchdog = 400000;
  bit                  verbose = 0;

  // Frame latency of the demapper, and how late a start of frame can reach the decoder when
  // the symbols do not follow the line-rate pattern
  int                  lat_dm;
  int                  sof_slack = 40;

  // Spans from a frame's first to its last completing symbol beat that the decoder surely
  // keeps or surely aborts, less or more than 127 + G by these margins. The specification
  // gives no latency for a frame's last beat, so a margin is left for it: two cycles at the
  // line rate and five otherwise, against up to one and four measured in the demapper's own
  // tests.
  int                  keep_margin_exact = 2;
  int                  keep_margin_other = 5;
  int                  abort_margin = 17;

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
  longint              beat_time[RX_GROUP_BEATS];
  mgw_rx_frame         open_frame;
  mgw_rx_frame         last_closed;
  mgw_rx_frame         sof_q[$];
  longint              sof_taken[$];
  int                  seq_next = 0;

  // Decoder occupancy and the running mode
  mgw_rx_frame         held[$];
  mgw_rx_frame         cut_pending;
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
  int                  longest_kept_span = 0;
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
  bit                  predict_drops = 0;
  longint              c0 = 0;
  mgw_rx_frame         set_owner[`MGW_SETS];
  mgw_rx_frame         set_reader[`MGW_SETS];
  int                  fill_pointer = 0;
  longint              channel_lo[2] = '{0, 0};
  longint              channel_hi[2] = '{0, 0};
  mgw_rx_frame         set_q[$];
  mgw_rx_frame         decode_q[$];
  mgw_rx_frame         launch_q[$];
  mgw_rx_frame         fill_open;
  mgw_rx_frame         keep_open;
  bit                  out_valid_seen = 0;
  int                  set_drops = 0;
  int                  decode_drops = 0;
  int                  decode_starts = 0;
  int                  gap_keeps_by_next = 0;

  // A frame's last LLR beat reaches the decoder no earlier than LAT_DM - 1 cycles after the
  // symbol beat that completes it, the pipeline without the first word's wait, and before the
  // next frame's first beat. With no next frame it is taken to come within fill_cap cycles.
  int                  fill_cap = 64;

  // Egress reads the decision store ahead of its beats. A set counts as read once the last beat
  // is taken and as unread until beat read_beat is taken.
  int                  read_beat = 95;

  // Output sink of the drop tests
  bit                  sink_on = 0;
  int                  sink_ready_percent = 100;
  mgw_rx_frame         sink_forced;
  int                  sink_holds = 0;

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
    lat_dm    = hard ? 12 : 14;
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

  // Symbol beats follow the line-rate pattern, so a start of frame reaches the decoder exactly
  // LAT_DM cycles after the beat that completes it
  function bit exact();
    return src != null && mgw_rx_source::line_subset(src.pace_now) && !src.off_pattern;
  endfunction

  // Refuse a decoder register event at an edge where a start of frame may or may not be taken,
  // and count those that land within two cycles of one
  function void decoder_event(string what);
    foreach (sof_q[i]) begin
      if (sof_q[i].sof_last > sof_q[i].sof_first && cyc >= sof_q[i].sof_first &&
          cyc <= sof_q[i].sof_last)
        $fatal(1, "checker: %s at cycle %0d, while the start of seq %0d may be taken, is not predicted",
               what, cyc, sof_q[i].seq);
      if (sof_q[i].sof_first - cyc <= 2) dec_events_near_sof++;
    end
    foreach (sof_taken[i]) if (cyc - sof_taken[i] <= 2) dec_events_near_sof++;
  endfunction

  // Track a completed APB write
  function void apb_write(bit [12:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [11:0] offset = address[11:0];
    if (address[12]) begin
      if (offset == 12'h008) begin
        mgw_dm_dpi_set_shift(RX_SLOT_SHADOW,
                            merge(mgw_dm_dpi_get_shift(RX_SLOT_SHADOW), data, strobe) & 'hF);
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
  function void group_start(bit resync);
    if (resync) begin
      resyncs++;
      cut_group();
    end
    open_frame = null;
    if (dm_pending && presetn_prev) begin
      mgw_dm_dpi_copy(RX_SLOT_ACTIVE, RX_SLOT_SHADOW);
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
    groups_started++;
    if (group_demapped) groups_demapped++;
    else if (presetn_prev && vif.presetn) groups_discarded++;
    group_table.push_back(group_demapped ? table_id : -1);
    if (verbose)
      $display("[%0d] checker: group %0d %s with table %0d%s", cyc, groups_started - 1,
               group_demapped ? "demapped" : "discarded", table_id, resync ? " (resync)" : "");
  endfunction

  // Decide what a resynchronisation leaves of the frames of the cut group
  function void cut_group();
    mgw_rx_frame frame = open_frame;
    longint      first_edge;
    longint      last_edge;
    if (keep_open != null)
      $fatal(1, "checker: resync at cycle %0d before the start of frame that would keep seq %0d, not predicted",
             cyc, keep_open.seq);
    if (frame != null) begin
      first_edge = frame.t_first + lat_dm - 1;
      last_edge  = exact() ? frame.t_first + lat_dm : frame.sof_last;
      if (cyc >= first_edge && cyc <= last_edge)
        $fatal(1, "checker: resync at cycle %0d, while the first LLR beat of seq %0d may be on its way, is not predicted",
               cyc, frame.seq);
      if (cyc < first_edge) begin

        // The first LLR beat is discarded, so the decoder never sees this frame
        if (sof_q.size() == 0 || sof_q[$] != frame)
          $fatal(1, "checker: cut frame seq %0d is not the last start of frame due", frame.seq);
        void'(sof_q.pop_back());
        seq_next = (seq_next - 1) & 16'hFFFF;
        if (verbose) $display("[%0d] checker: seq %0d cut before it left", cyc, frame.seq);
      end else if (frame.dropped) begin
        push_dropped(frame);
      end else begin

        // The decoder aborts the frame at the next start of frame it sees, or at its overrun
        // edge when the new group brings none
        frame.left_at = frame.sof_last + 127 + frame.cfg.idle_allowance();
        cut_pending = frame;
        push_aborted(frame);
        aborted_by_resync++;
        schedule_abort(frame);
      end
    end
    if (last_closed != null && last_closed.group == groups_started - 1 &&
        cyc <= last_closed.t_last + lat_dm + 4)
      $fatal(1, "checker: resync at cycle %0d, while the last LLR beats of seq %0d may be on their way, is not predicted",
             cyc, last_closed.seq);
  endfunction

  // Give a frame its sequence number where its first LLR beat completes; the decoder takes its
  // settings when the start of frame reaches it
  function void frame_start(int f);
    mgw_rx_frame frame = new();
    frame.seq     = seq_next;
    frame.group   = groups_started - 1;
    frame.frame   = f;
    frame.t_first = cyc;
    frame.sof_first = cyc + lat_dm;
    frame.sof_last  = exact() ? frame.sof_first : frame.sof_first + sof_slack;
    if (cut_pending != null) begin
      if (frame.sof_first < cut_pending.left_at) cut_pending.left_at = frame.sof_first;
      cut_pending = null;
    end
    open_frame = frame;
    sof_q.push_back(frame);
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
      next_start(frame);
      decoder_take(frame);
      sof_taken.push_back(cyc);
      if (verbose)
        $display("[%0d] checker: seq %0d starts with %s", cyc, frame.seq, frame.cfg.text());
    end
    while (sof_taken.size() > 0 && cyc - sof_taken[0] > 2) void'(sof_taken.pop_front());
  endfunction

  // Decide whether the decoder keeps a start of frame. It drops a frame of another mode than the
  // running mode while it holds any frame, and a frame that leaves at the edge of the start of
  // frame still counts as held.
  function void decoder_take(mgw_rx_frame frame);
    int     surely = 0;
    int     maybe = 0;
    mgw_rx_frame still[$];
    foreach (held[i]) begin
      if (held[i].left_at >= 0 && held[i].left_at < frame.sof_first) continue;
      still.push_back(held[i]);
      if (held[i].left_at >= 0 && held[i].left_at < frame.sof_last) maybe++;
      else surely++;
    end
    held = still;
    if (surely == 0 && maybe != 0 && frame.cfg.mode != running_mode)
      $fatal(1, "checker: start of seq %0d in mode %0d may or may not find the decoder empty, not predicted",
             frame.seq, frame.cfg.mode ? 6 : 4);
    if (held.size() == 0) begin
      if (frame.cfg.mode != running_mode) mode_starts++;
      running_mode = frame.cfg.mode;
    end else if (frame.cfg.mode != running_mode) begin
      frame.dropped      = 1;
      frame.mode_dropped = 1;
      mode_drops++;
    end
    if (!frame.dropped) held.push_back(frame);
    if (!frame.dropped && predict_drops) set_q.push_back(frame);
    sof_log.push_back(frame);
    if (verbose || frame.dropped)
      $display("[%0d] checker: seq %0d (group %0d frame %0d) in mode %0d %s, %0d frames held in mode %0d",
               cyc, frame.seq, frame.group, frame.frame, frame.cfg.mode ? 6 : 4,
               frame.dropped ? "dropped at its start" : "kept", held.size(), running_mode ? 6 : 4);
  endfunction

  // Commit strobes of system commits reach the decoder as a write of 1 to COMMIT
  function void commit_pulse_step();
    while (dec_commit_at.size() > 0 && dec_commit_at[0] <= cyc) begin
      void'(dec_commit_at.pop_front());
      dec_pending = 1;
      decoder_event("system commit strobe");
    end
  endfunction

  function void push_dropped(mgw_rx_frame frame);
    mgw_rx_expect record = new();
    record.seq   = frame.seq;
    record.group = frame.group;
    record.frame = frame.frame;
    record.fate  = RX_FRAME_DROPPED;
    record.source_frame = frame;
    expect_q.push_back(record);
  endfunction

  function void push_aborted(mgw_rx_frame frame);
    mgw_rx_expect record = new();
    record.seq   = frame.seq;
    record.source_frame = frame;
    record.group = frame.group;
    record.frame = frame.frame;
    record.fate  = RX_FRAME_ABORTED;
    expect_q.push_back(record);
    if (verbose) $display("[%0d] checker: seq %0d will be aborted", cyc, frame.seq);
  endfunction

  // Predict a frame from the symbols with the group's table
  function void frame_expect(int f);
    mgw_rx_frame  frame = open_frame;
    mgw_rx_expect record;
    byte          llr[RX_FRAME_BITS];
    byte          info[RX_INFO_BITS];
    int           model_cfg[24];
    int           first_sym = (RX_FRAME_BITS * f) / 6;
    int           last_sym = (RX_FRAME_BITS * f + RX_FRAME_BITS - 1) / 6;
    int           span;
    int           keep_span;
    int           abort_span;
    open_frame   = null;
    frame.t_last = cyc;
    last_closed  = frame;
    if (!frame.started)
      $fatal(1, "checker: seq %0d complete before its start of frame was taken", frame.seq);

    // Pass over a frame dropped at its start, whose beats the decoder discards unchecked
    if (frame.dropped) begin
      push_dropped(frame);
      return;
    end

    // The decoder aborts a frame whose beats take longer than the idle allowance of its mode.
    // With its start of frame at a known edge, a frame is surely aborted once its last beat,
    // LAT_DM - 1 cycles or more after its symbols, misses the allowance, and a span between
    // that and the keep margin is kept if the next start of frame comes within 128 + G cycles.
    span = int'(frame.t_last - frame.t_first);
    keep_span = 127 + frame.cfg.idle_allowance() -
        (frame.sof_first == frame.sof_last ? keep_margin_exact : keep_margin_other);
    abort_span = frame.sof_first == frame.sof_last ? 129 + frame.cfg.idle_allowance() :
        127 + frame.cfg.idle_allowance() + abort_margin;
    if (span > keep_span && span < abort_span) begin
      if (frame.sof_first != frame.sof_last)
        $fatal(1, "checker: seq %0d spans %0d cycles of symbol beats, between %0d (kept) and %0d (aborted), not predicted",
               frame.seq, span, keep_span, abort_span);
      frame.keep_pending = 1;
    end
    if (span >= abort_span) begin
      frame.left_at = frame.sof_last + 127 + frame.cfg.idle_allowance();
      push_aborted(frame);
      aborted_by_gap++;
      schedule_abort(frame);
      return;
    end
    if (span > longest_kept_span) longest_kept_span = span;

    for (int s = first_sym; s <= last_sym; s++) begin
      int label = hard ? mgw_dm_dpi_label(RX_SLOT_ACTIVE, group_syms[s]) : 0;
      for (int b = 0; b < 6; b++) begin
        int n = 6 * s + b - RX_FRAME_BITS * f;
        if (n < 0 || n >= RX_FRAME_BITS) continue;
        llr[n] = hard ? byte'((label >> b) & 1) : byte'(mgw_dm_dpi_llr(RX_SLOT_ACTIVE, group_syms[s], b));
      end
    end
    record = new();
    record.seq   = frame.seq;
    record.group = frame.group;
    record.frame = f;
    record.source_frame = frame;
    record.cfg   = frame.cfg;
    frame.record = record;
    record.cfg.to_model(hard, model_cfg);
    mgw_rx_model_decode(model_cfg, llr, info, record.res);
    record.info = info;
    record.status = mgw_rx_model_status(record.res, record.seq);
    if (check_sent && src != null && record.group < src.started.size())
      record.sent = src.started[record.group].info[f];
    expect_q.push_back(record);
    frames_expected++;
    fill_done(frame);
    if (frame.keep_pending) keep_open = frame;
    if (verbose)
      $display("[%0d] checker: seq %0d expected from group %0d frame %0d, %s, status 0x%08h", cyc,
               record.seq, record.group, f, record.cfg.text(), record.status);
  endfunction

  // Follow the demapper's group count
  function void symbol_step();
    bit [4095:0] data;
    bit          mark;
    if (!(vif.sym_tvalid && vif.sym_tready)) return;
    data = vif.sym_tdata;
    mark = vif.sym_tuser[0];
    if (!synced) begin
      if (!mark) return;
      synced = 1;
      beat = 0;
      group_start(0);
    end else if (beat == RX_GROUP_BEATS) begin
      beat = 0;
      if (!mark) flywheel_starts++;
      group_start(0);
    end else if (mark) begin
      group_start(1);
      beat = 0;
    end
    beat_time[beat] = cyc;
    for (int k = 0; k < RX_SYMS_PER_BEAT; k++) group_syms[beat*RX_SYMS_PER_BEAT+k] = data[32*k+:32];
    if (group_demapped) begin
      case (beat)
        0:   frame_start(0);
        86:  frame_start(1);
        171: frame_start(2);
        default: ;
      endcase
      case (beat)
        85:  if (open_frame != null) frame_expect(0);
        170: if (open_frame != null) frame_expect(1);
        255: if (open_frame != null) frame_expect(2);
        default: ;
      endcase
    end
    beat++;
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

  // Pass over frames that left no output: those predicted aborted, and any other as missing
  function void skip_frame(mgw_rx_expect record);
    if (record.fate == RX_FRAME_ABORTED) begin
      frames_aborted++;
      if (verbose) $display("[%0d] checker: seq %0d aborted as predicted", cyc, record.seq);
    end else if (record.fate == RX_FRAME_DROPPED) begin
      frames_dropped++;
      if (verbose) $display("[%0d] checker: seq %0d dropped as predicted", cyc, record.seq);
    end else begin
      if (record.source_frame != null && record.source_frame.left_at < 0)
        record.source_frame.left_at = cyc;
      $display("[%0d] checker: seq %0d (group %0d frame %0d) did not leave", cyc, record.seq,
               record.group, record.frame);
      frames_missing++;
    end
  endfunction

  function void finish_frame(bit [31:0] status);
    mgw_rx_expect record;
    int           seq = status[15:0];
    int           wrong = 0;
    while (expect_q.size() > 0 && expect_q[0].seq != seq) skip_frame(expect_q.pop_front());
    if (expect_q.size() == 0) $fatal(1, "checker: output frame seq %0d was not expected", seq);
    record = expect_q.pop_front();
    if (record.fate == RX_FRAME_ABORTED)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) left, but the decoder should have aborted it",
             seq, record.group, record.frame);
    if (record.fate == RX_FRAME_DROPPED)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) left, but the decoder should have dropped it",
             seq, record.group, record.frame);
    record.source_frame.left_at = cyc;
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

  static function longint lowest(longint values[$]);
    lowest = values[0];
    foreach (values[i]) if (values[i] < lowest) lowest = values[i];
  endfunction

  static function longint highest(longint values[$]);
    highest = values[0];
    foreach (values[i]) if (values[i] > highest) highest = values[i];
  endfunction

  // Slot starts and channels
  function longint slot_after(longint t);
    longint base = c0 + 15;
    if (t < base) return base;
    return base + `MGW_SLOT * ((t - base) / `MGW_SLOT + 1);
  endfunction

  function int channel_of(longint slot);
    return int'(((slot - c0 - 15) / `MGW_SLOT) % 2);
  endfunction

  // Tell whether the set of owner is free for a start of frame in cycle t. A launch shows as the
  // first output beat EG_OUT_LAT cycles later, so a launch before t is known by t + 5.
  function mgw_rx_state_e set_state(mgw_rx_frame owner, longint t);
    if (owner == null) return RX_FREE;
    case (owner.sched)
      RX_SCHED_FILL: return RX_BUSY;
      RX_SCHED_WAIT: return RX_LATER;
      RX_SCHED_DECODE, RX_SCHED_OUT: begin
        if (owner.launch >= 0) return owner.launch < t ? RX_FREE : RX_BUSY;
        if (t <= owner.due || cyc >= t + `MGW_EG_OUT_LAT - 1) return RX_BUSY;
        return RX_LATER;
      end
      RX_SCHED_DROP_DECODE: begin
        if (owner.drop_hi < t) return RX_FREE;
        if (owner.drop_lo >= t) return RX_BUSY;
        return RX_UNSURE;
      end
      default: return RX_FREE;
    endcase
  endfunction

  function mgw_rx_state_e channel_state(int channel, longint slot);
    if (channel_hi[channel] <= slot) return RX_FREE;
    if (channel_lo[channel] > slot) return RX_BUSY;
    return RX_UNSURE;
  endfunction

  // Read state of a set at a slot start
  function mgw_rx_state_e read_state(int set, longint t);
    mgw_rx_frame reader = set_reader[set];
    if (reader == null) return RX_FREE;
    if (reader.done_at >= 0 && reader.done_at < t) return RX_FREE;
    if (reader.read_at >= 0 && reader.read_at < t) return RX_UNSURE;
    return RX_BUSY;
  endfunction

  // Apply the set rule to each start of frame kept for its mode
  function void set_step();
    while (set_q.size() > 0) begin
      mgw_rx_frame   frame = set_q[0];
      mgw_rx_frame   owner = set_owner[fill_pointer];
      mgw_rx_state_e first = set_state(owner, frame.sof_first);
      mgw_rx_state_e last = set_state(owner, frame.sof_last);
      if (first == RX_LATER || last == RX_LATER) return;
      void'(set_q.pop_front());
      if (first == RX_UNSURE || last == RX_UNSURE || first != last)
        $fatal(1, "checker: start of seq %0d meets set %0d (seq %0d) as it is freed, not predicted",
               frame.seq, fill_pointer, owner.seq);
      if (first == RX_BUSY) begin
        frame.sched   = RX_SCHED_DROP_SET;
        frame.dropped = 1;
        frame.left_at = frame.sof_first - 1;
        set_drops++;
        $display("[%0d] checker: seq %0d (group %0d frame %0d) dropped at its start, set %0d still holds seq %0d",
                 cyc, frame.seq, frame.group, frame.frame, fill_pointer, owner.seq);
      end else begin
        frame.sched = RX_SCHED_FILL;
        frame.set   = fill_pointer;
        set_owner[fill_pointer] = frame;
        if (verbose) $display("[%0d] checker: seq %0d fills set %0d", cyc, frame.seq, frame.set);
      end
    end
  endfunction

  // End a fill and move the fill pointer
  function void fill_done(mgw_rx_frame frame);
    if (!predict_drops) return;
    if (frame.sched != RX_SCHED_FILL)
      $fatal(1, "checker: seq %0d complete before its set was decided", frame.seq);
    frame.sched   = RX_SCHED_WAIT;
    frame.fill_lo = cyc + lat_dm - 1;
    fill_pointer  = (frame.set + 1) % `MGW_SETS;
    decode_q.push_back(frame);
    fill_open = frame;
  endfunction

  // Give an aborted frame's set back
  function void schedule_abort(mgw_rx_frame frame);
    mgw_rx_frame still[$];
    if (!predict_drops || frame.dropped) return;
    if (frame.sched == RX_SCHED_NONE)
      $fatal(1, "checker: seq %0d aborted before its set was decided, not predicted", frame.seq);
    frame.sched  = RX_SCHED_ABORT;
    fill_pointer = frame.set;
    foreach (decode_q[i]) if (decode_q[i] != frame) still.push_back(decode_q[i]);
    decode_q = still;
    if (fill_open == frame) fill_open = null;
  endfunction

  // Bound the previous frame's beat 127 by this start of frame
  function void next_start(mgw_rx_frame frame);
    if (keep_open != null) begin
      mgw_rx_frame open = keep_open;
      keep_open = null;
      if (frame.sof_first != frame.sof_last || frame.sof_last - open.sof_first > 128 + open.cfg.idle_allowance())
        $fatal(1, "checker: seq %0d starts %0d cycles after seq %0d, whose span is near its idle allowance, not predicted",
               frame.seq, frame.sof_last - open.sof_first, open.seq);
      open.keep_pending = 0;
      gap_keeps_by_next++;
      if (verbose) $display("[%0d] checker: seq %0d kept, seq %0d starts %0d cycles after it", cyc,
                            open.seq, frame.seq, frame.sof_last - open.sof_first);
    end
    if (fill_open != null) begin
      fill_open.fill_hi = frame.sof_last - 1;
      fill_open = null;
    end
  endfunction

  // Collect the outcomes at slot starts first and first + 16
  function void decode_outcomes(mgw_rx_frame frame, longint first, ref longint starts[$],
                                ref longint drops[$], ref int unsure_reads);
    for (int k = 0; k < 2; k++) begin
      longint        slot = first + `MGW_SLOT * k;
      mgw_rx_state_e channel = channel_state(channel_of(slot), slot);
      mgw_rx_state_e read = read_state(frame.set, slot);
      if (channel == RX_BUSY || read == RX_BUSY) begin
        if (k == 1) drops.push_back(slot);
        continue;
      end
      starts.push_back(slot);
      if (channel == RX_FREE && read == RX_FREE) return;
      if (read == RX_UNSURE) unsure_reads++;
      if (k == 1) drops.push_back(slot);
    end
  endfunction

  // Decide decode starts in frame order
  function void decode_step();
    while (decode_q.size() > 0) begin
      mgw_rx_frame frame = decode_q[0];
      longint      firsts[$];
      longint      starts[$];
      longint      drops[$];
      int          unsure_reads = 0;
      int          hold = frame.cfg.mode ? `MGW_DECODE_CYCLES_6 : `MGW_DECODE_CYCLES;
      if (frame.keep_pending) return;
      if (frame.cfg.mode) begin
        for (longint t = frame.sof_first; t <= frame.sof_last; t++) begin
          longint slot = slot_after(t + `MGW_START_6);
          if (firsts.size() == 0 || firsts[$] != slot) firsts.push_back(slot);
        end
      end else begin
        longint last = frame.fill_lo + fill_cap;
        if (frame.fill_hi < 0 && cyc < last) return;
        if (frame.fill_hi >= 0 && frame.fill_hi < last) last = frame.fill_hi;
        for (longint t = frame.fill_lo; t <= last; t++) begin
          longint slot = slot_after(t + `MGW_FILL_LAT);
          if (firsts.size() == 0 || firsts[$] != slot) firsts.push_back(slot);
        end
      end
      if (cyc < firsts[$] + `MGW_SLOT) return;
      void'(decode_q.pop_front());
      foreach (firsts[i]) decode_outcomes(frame, firsts[i], starts, drops, unsure_reads);
      if (starts.size() != 0 && drops.size() != 0)
        $fatal(1, "checker: decode start of seq %0d in set %0d between %0d and %0d may start or drop (%0d unsure reads), not predicted",
               frame.seq, frame.set, firsts[0], firsts[$] + `MGW_SLOT, unsure_reads);
      if (drops.size() != 0) begin
        frame.sched   = RX_SCHED_DROP_DECODE;
        frame.drop_lo = lowest(drops);
        frame.drop_hi = highest(drops);
        frame.left_at = frame.drop_hi;
        frame.record.fate = RX_FRAME_DROPPED;
        frames_expected--;
        decode_drops++;
        $display("[%0d] checker: seq %0d (group %0d frame %0d) dropped at decode start %0d, set %0d still read for seq %0d",
                 cyc, frame.seq, frame.group, frame.frame, frame.drop_hi, frame.set,
                 set_reader[frame.set] == null ? -1 : set_reader[frame.set].seq);
        continue;
      end

      // Hold each channel the frame may take
      for (int channel = 0; channel < 2; channel++) begin
        longint times[$];
        foreach (starts[i]) if (channel_of(starts[i]) == channel) times.push_back(starts[i]);
        if (times.size() == 0) continue;
        if (times.size() == starts.size()) begin
          channel_lo[channel] = lowest(times) + hold;
          channel_hi[channel] = highest(times) + hold;
        end else begin
          if (lowest(times) + hold < channel_lo[channel]) channel_lo[channel] = lowest(times) + hold;
          if (highest(times) + hold > channel_hi[channel]) channel_hi[channel] = highest(times) + hold;
        end
      end
      frame.sched    = RX_SCHED_DECODE;
      frame.start_lo = lowest(starts);
      frame.start_hi = highest(starts);
      frame.due      = frame.sof_first + (frame.cfg.mode ? `MGW_LAUNCH_6 : `MGW_LAUNCH);
      set_reader[frame.set] = frame;
      launch_q.push_back(frame);
      decode_starts++;
      if (verbose)
        $display("[%0d] checker: seq %0d starts decoding in set %0d at %0d to %0d", cyc, frame.seq,
                 frame.set, frame.start_lo, frame.start_hi);
    end
  endfunction

  // Follow egress launches and reads
  function void egress_step();
    mgw_rx_frame head;
    if (!predict_drops) return;
    head = launch_q.size() > 0 ? launch_q[0] : null;
    if (vif.info_tvalid === 1'b1 && out_beat == 0 && !out_valid_seen) begin
      out_valid_seen = 1;
      if (head == null) $fatal(1, "checker: output frame with no decoded frame waiting");
      head.launch = cyc - `MGW_EG_OUT_LAT;
    end
    if (!(vif.info_tvalid && vif.info_tready) || head == null) return;
    if (out_beat == read_beat) head.read_at = cyc;
    if (out_beat != 119) return;
    if (vif.info_tuser[17:2] != head.seq)
      $fatal(1, "checker: output frame seq %0d, the schedule has seq %0d next", vif.info_tuser[17:2],
             head.seq);
    head.done_at = cyc;
    head.sched   = RX_SCHED_OUT;
    out_valid_seen = 0;
    void'(launch_q.pop_front());
  endfunction

  // Find the decode window of the frame waiting for a set
  function void decode_window(int set, mgw_rx_frame reader, output longint first, output longint last);
    mgw_rx_frame frame = set_owner[set];
    first = -1;
    last  = -1;
    if (frame == null || frame == reader || !(frame.sched inside {RX_SCHED_FILL, RX_SCHED_WAIT})) return;
    last = 64'h7FFF_FFFF_FFFF;
    if (frame.cfg.mode) begin
      first = slot_after(frame.sof_first + `MGW_START_6);
      last  = slot_after(frame.sof_last + `MGW_START_6) + `MGW_SLOT;
    end else if (frame.sched == RX_SCHED_FILL) begin
      first = slot_after(frame.sof_first + 127 + `MGW_FILL_LAT);
    end else begin
      first = slot_after(frame.fill_lo + `MGW_FILL_LAT);
      if (frame.fill_hi >= 0)
        last = slot_after((frame.fill_hi < frame.fill_lo + fill_cap ? frame.fill_hi : frame.fill_lo + fill_cap) +
                          `MGW_FILL_LAT) + `MGW_SLOT;
    end
  endfunction

  // Drive m_axis_info_tready at random. Hold beat read_beat unless the rest of the frame can be
  // taken back to back before the next decode start into its set, or that start has passed,
  // because the specification leaves a decode start during the last reads open.
  function void sink_step();
    bit          ready = $urandom_range(99, 0) < sink_ready_percent;
    mgw_rx_frame reader = launch_q.size() > 0 ? launch_q[0] : null;
    if (reader != null && out_beat == read_beat && sink_forced != reader) begin
      longint first;
      longint last;
      longint taken = cyc + 1;
      decode_window(reader.set, reader, first, last);
      if (first < 0 || taken + 119 - read_beat + 2 < first) sink_forced = reader;
      else if (taken < last) begin
        ready = 0;
        sink_holds++;
      end
    end
    if (reader != null && reader == sink_forced && out_beat >= read_beat) ready = 1;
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
    group_demapped = 0;
    seq_next = 0;
    open_frame = null;
    last_closed = null;
    held.delete();
    cut_pending = null;
    set_owner    = '{default: null};
    set_reader   = '{default: null};
    fill_pointer = 0;
    channel_lo   = '{0, 0};
    channel_hi   = '{0, 0};
    set_q.delete();
    decode_q.delete();
    launch_q.delete();
    fill_open    = null;
    keep_open    = null;
    out_valid_seen = 0;
    sink_forced  = null;
    c0           = cyc + 2;
    last_frame_out_at = -1000000;
    first_beat_stalled = 0;
    frame_stalls = 0;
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
        datapath_reset();
      end else begin
        decoder_sof_step();
        symbol_step();
        egress_step();
        output_step();
        if (predict_drops) begin
          set_step();
          decode_step();
        end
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
    foreach (expect_q[i]) if (expect_q[i].fate == RX_FRAME_KEPT) return 1;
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
                      "(%0d by resync, %0d by gaps), %0d dropped for their mode, %0d for want of a set, ",
                      "%0d at decode start, %0d mode changes, ",
                      "%0d missing, %0d flushed, %0d cut, latency exact for %0d frames and bounded ",
                      "for %0d, output stalled in %0d cycles"},
                     groups_started, flywheel_starts, resyncs, groups_demapped, groups_discarded,
                     commits_applied, sys_commits_applied, dec_writes, dec_commit_writes,
                     dec_events_near_sof + presetn_near_sof, frames_expected, frames_checked,
                     frames_clean, frames_aborted, aborted_by_resync, aborted_by_gap, mode_drops,
                     set_drops, decode_drops, mode_starts, frames_missing, frames_flushed, frames_cut,
                     latency_exact, latency_bounded, info_stalls);
  endfunction
endclass
