// Register reference and information checker

// What the decoder does with a frame
typedef enum {
  RX_FRAME_KEPT,
  RX_FRAME_ABORTED,
  RX_FRAME_DROPPED
} mgw_rx_fate_e;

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
  longint        left_at = -1;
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
      frame.dropped = 1;
      mode_drops++;
    end
    if (!frame.dropped) held.push_back(frame);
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

    // The decoder aborts a frame whose beats take longer than the idle allowance of its mode
    span = int'(frame.t_last - frame.t_first);
    keep_span = 127 + frame.cfg.idle_allowance() -
        (frame.sof_first == frame.sof_last ? keep_margin_exact : keep_margin_other);
    abort_span = 127 + frame.cfg.idle_allowance() + abort_margin;
    if (span > keep_span && span < abort_span)
      $fatal(1, "checker: seq %0d spans %0d cycles of symbol beats, between %0d (kept) and %0d (aborted), not predicted",
             frame.seq, span, keep_span, abort_span);
    if (span >= abort_span) begin
      frame.left_at = frame.sof_last + 127 + frame.cfg.idle_allowance();
      push_aborted(frame);
      aborted_by_gap++;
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
    record.cfg.to_model(hard, model_cfg);
    mgw_rx_model_decode(model_cfg, llr, info, record.res);
    record.info = info;
    record.status = mgw_rx_model_status(record.res, record.seq);
    if (check_sent && src != null && record.group < src.started.size())
      record.sent = src.started[record.group].info[f];
    expect_q.push_back(record);
    frames_expected++;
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
      $fatal(1, "checker: seq %0d (group %0d frame %0d) left, but the decoder should have dropped it at its start of frame",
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
        output_step();
      end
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
                      "(%0d by resync, %0d by gaps), %0d dropped for their mode, %0d mode changes, ",
                      "%0d missing, %0d flushed, %0d cut, latency exact for %0d frames and bounded ",
                      "for %0d, output stalled in %0d cycles"},
                     groups_started, flywheel_starts, resyncs, groups_demapped, groups_discarded,
                     commits_applied, sys_commits_applied, dec_writes, dec_commit_writes,
                     dec_events_near_sof + presetn_near_sof, frames_expected, frames_checked,
                     frames_clean, frames_aborted, aborted_by_resync, aborted_by_gap, mode_drops,
                     mode_starts, frames_missing, frames_flushed, frames_cut, latency_exact,
                     latency_bounded, info_stalls);
  endfunction
endclass
