// Decoder schedule predictor

typedef enum {
  SCHED_FILL,
  SCHED_WAIT,
  SCHED_DECODE,
  SCHED_OUT,
  SCHED_DROP_SET,
  SCHED_DROP_MODE,
  SCHED_DROP_DECODE,
  SCHED_ABORT,
  SCHED_FLUSH
} mgw_sched_fate_e;

class mgw_sched_frame;
  int              index;
  int              seq;
  longint          t_sof;
  bit              mode;
  mgw_sched_fate_e fate;
  int              set = -1;
  int              beat = 0;
  longint          t_fill = -1;
  longint          slot_first = -1;
  longint          t_start = -1;
  int              channel = -1;
  longint          t_due = -1;
  longint          t_launch = -1;
  longint          t_first = -1;
  longint          t_read = -1;
  longint          t_leave = -1;
  int              latency = -1;

  function bit holds(longint t);
    case (fate)
      SCHED_FILL, SCHED_WAIT, SCHED_DECODE: return 1;
      SCHED_OUT, SCHED_ABORT, SCHED_DROP_DECODE: return t_leave >= t;
      default: return 0;
    endcase
  endfunction

  function string text();
    return $sformatf("seq %0d (%0d-iteration mode, start of frame %0d) %s", seq, mode ? 6 : 4,
                     t_sof, fate.name());
  endfunction
endclass

class mgw_sched_model;
  virtual mgw_tb_if vif;

  // Egress figures at m_axis_info
  // A launch behind a slow frame comes in the cycle after that frame's last beat is accepted.
  // The set of a decoded frame counts as read at a slot start once beat READ_BEAT of the frame
  // was first valid READ_LEAD or more cycles before it.
  localparam int LAUNCH_AFTER_LAST = 1;
  localparam int READ_BEAT = 111;
  localparam int READ_LEAD = 2;

  longint          cyc = 0;
  longint          c0 = 2;
  bit              rst_prev = 0;
  bit              presetn_prev = 0;
  longint          presetn_low = -1;
  longint          presetn_high = -1;
  longint          rst_low = -1;
  bit              verbose = 0;

  // Track the mode bit of the register file
  bit              shadow_mode = `MGW_RST_MODE;
  bit              active_mode = `MGW_RST_MODE;
  bit              pending = 0;

  // Track frames, sets and channels
  mgw_sched_frame  frames[$];
  mgw_sched_frame  filling;
  mgw_sched_frame  waiting[$];
  mgw_sched_frame  decode_q[$];
  mgw_sched_frame  set_owner[`MGW_SETS];
  mgw_sched_frame  set_reader[`MGW_SETS];
  int              fill_pointer = 0;
  longint          channel_free[2];
  int              seq_next = 0;
  bit              running_mode = 0;

  // Observe egress
  bit              out_started = 0;
  int              out_beat = 0;
  longint          prev_leave = -100000;

  string           errors[$];

  function new(virtual mgw_tb_if vif);
    this.vif = vif;
  endfunction

  function int mark();
    return frames.size();
  endfunction

  function void error(string text);
    errors.push_back($sformatf("[%0d] %s", cyc, text));
    $display("[%0d] schedule: %s", cyc, text);
  endfunction

  // Mode figures
  static function int launch_of(bit mode);
    return mode ? `MGW_LAUNCH_6 : `MGW_LAUNCH;
  endfunction

  static function int latency_of_mode(bit mode);
    return mode ? `MGW_LATENCY_6 : `MGW_LATENCY;
  endfunction

  static function int allowance_of(bit mode);
    return mode ? `MGW_IDLE_MAX_6 : `MGW_IDLE_MAX;
  endfunction

  static function int hold_of(bit mode);
    return mode ? `MGW_DECODE_CYCLES_6 : `MGW_DECODE_CYCLES;
  endfunction

  function bit slot_start(longint t);
    return t >= c0 + 15 && (t - c0 - 15) % `MGW_SLOT == 0;
  endfunction

  function longint slot_after(longint t);
    longint base = c0 + 15;
    if (t < base) return base;
    return base + `MGW_SLOT * ((t - base) / `MGW_SLOT + 1);
  endfunction

  function int channel_of(longint slot);
    return int'(((slot - c0 - 15) / `MGW_SLOT) % 2);
  endfunction

  // Give the launch cycle of a decoded frame, or -1 while a frame ahead of it is still being sent
  function longint launch_cycle(mgw_sched_frame frame);
    longint after_previous = prev_leave + LAUNCH_AFTER_LAST;
    if (frame.t_launch >= 0) return frame.t_launch;
    if (decode_q.size() == 0 || decode_q[0] != frame) return -1;
    return frame.t_due > after_previous ? frame.t_due : after_previous;
  endfunction

  // Tell whether the set at index is still held for a start of frame in cycle t
  function bit set_busy(int index, longint t);
    mgw_sched_frame owner = set_owner[index];
    longint         launch;
    if (owner == null) return 0;
    case (owner.fate)
      SCHED_FILL, SCHED_WAIT: return 1;
      SCHED_DECODE: begin
        launch = launch_cycle(owner);
        return launch < 0 || launch >= t;
      end
      SCHED_ABORT, SCHED_DROP_DECODE: return owner.t_leave >= t;
      default: return 0;
    endcase
  endfunction

  // Tell whether egress has finished reading the decision store of a set before slot start t
  function bit read_done(int index, longint t);
    mgw_sched_frame reader = set_reader[index];
    if (reader == null) return 1;
    return reader.t_read >= 0 && reader.t_read <= t - READ_LEAD;
  endfunction

  function bit decoder_holds(longint t, mgw_sched_frame except = null);
    foreach (frames[i]) if (frames[i] != except && frames[i].holds(t)) return 1;
    return 0;
  endfunction

  // Leave a frame in this cycle with a fate
  function void finish(mgw_sched_frame frame, mgw_sched_fate_e fate);
    frame.fate    = fate;
    frame.t_leave = cyc;
    if (verbose) $display("[%0d] schedule: %s", cyc, frame.text());
  endfunction

  // Decide the frames whose candidate slot starts now
  function void slot_step();
    int channel;
    if (!slot_start(cyc)) return;
    channel = channel_of(cyc);
    for (int i = 0; i < waiting.size(); i++) begin
      mgw_sched_frame frame = waiting[i];
      if (cyc != frame.slot_first && cyc != frame.slot_first + `MGW_SLOT) continue;
      if (channel_free[channel] <= cyc && read_done(frame.set, cyc)) begin
        frame.fate    = SCHED_DECODE;
        frame.t_start = cyc;
        frame.channel = channel;
        frame.t_due   = frame.t_sof + launch_of(frame.mode);
        channel_free[channel] = cyc + hold_of(frame.mode);
        set_reader[frame.set] = frame;
        decode_q.push_back(frame);
        if (verbose)
          $display("[%0d] schedule: seq %0d starts on channel %0d in set %0d", cyc, frame.seq,
                   channel, frame.set);
      end else if (cyc == frame.slot_first + `MGW_SLOT) begin
        finish(frame, SCHED_DROP_DECODE);
      end else continue;
      waiting.delete(i);
      i--;
    end
  endfunction

  // Follow one start-of-frame beat
  function void start_of_frame();
    mgw_sched_frame frame = new();
    mgw_sched_frame cut = filling;
    int             index;

    if (cut != null) begin
      finish(cut, SCHED_ABORT);
      filling = null;
    end
    frame.index = frames.size();
    frame.seq   = seq_next;
    frame.t_sof = cyc;
    seq_next    = (seq_next + 1) & 16'hFFFF;
    if (pending) begin
      active_mode = shadow_mode;
      pending     = 0;
    end
    frame.mode = active_mode;
    frames.push_back(frame);

    // Apply the mode rule, then the set rule
    if (decoder_holds(cyc, frame) && frame.mode != running_mode) begin
      finish(frame, SCHED_DROP_MODE);
      return;
    end
    index = cut != null ? cut.set : fill_pointer;
    if (cut == null && set_busy(index, cyc)) begin
      finish(frame, SCHED_DROP_SET);
      return;
    end
    frame.fate       = SCHED_FILL;
    frame.set        = index;
    frame.beat       = 1;
    set_owner[index] = frame;
    filling          = frame;
    running_mode     = frame.mode;
    if (vif.llr_tlast) begin
      finish(frame, SCHED_ABORT);
      filling = null;
    end
  endfunction

  // Follow the input stream and its framing
  function void ingress_step();
    if (vif.llr_tvalid && vif.llr_tready) begin
      if (vif.llr_tuser[0]) start_of_frame();
      else if (filling != null) begin
        if (filling.beat < 127 && vif.llr_tlast || filling.beat == 127 && !vif.llr_tlast) begin
          finish(filling, SCHED_ABORT);
          filling = null;
        end else if (filling.beat == 127) begin
          filling.fate   = SCHED_WAIT;
          filling.t_fill = cyc;
          filling.slot_first = slot_after(filling.mode ? filling.t_sof + `MGW_START_6 :
                                                         cyc + `MGW_FILL_LAT);
          waiting.push_back(filling);
          fill_pointer = (filling.set + 1) % `MGW_SETS;
          filling = null;
        end else filling.beat++;
      end
    end
    if (filling != null && cyc >= filling.t_sof + 127 + allowance_of(filling.mode)) begin
      finish(filling, SCHED_ABORT);
      filling = null;
    end
  endfunction

  // Follow the output stream and check order, launch and latency
  function void egress_step();
    mgw_sched_frame head;
    if (!vif.info_tvalid) return;
    head = decode_q.size() > 0 ? decode_q[0] : null;
    if (!out_started) begin
      out_started = 1;
      if (head == null) error("output frame with no decoded frame waiting");
      else begin
        longint launch = launch_cycle(head);
        head.t_first  = cyc;
        head.t_launch = launch;
        if (cyc != launch + `MGW_EG_OUT_LAT)
          error($sformatf("%s presented its first beat in cycle %0d, expected %0d (due %0d, previous last beat %0d)",
                          head.text(), cyc, launch + `MGW_EG_OUT_LAT, head.t_due, prev_leave));
      end
    end
    if (head != null && out_beat == READ_BEAT && head.t_read < 0) head.t_read = cyc;
    if (!vif.info_tready) return;
    if (!vif.info_tlast) begin
      out_beat++;
      return;
    end
    out_beat    = 0;
    out_started = 0;
    prev_leave  = cyc;
    if (head == null) return;
    void'(decode_q.pop_front());
    if (vif.info_tuser[17:2] != head.seq) begin
      mgw_sched_frame other;
      foreach (frames[i]) if (frames[i].seq == vif.info_tuser[17:2]) other = frames[i];
      error($sformatf("output frame has seq %0d, expected %s; seq %0d was predicted %s",
                      vif.info_tuser[17:2], head.text(), vif.info_tuser[17:2],
                      other == null ? "never started" : other.fate.name()));
    end
    head.latency = int'(head.t_first - head.t_sof);
    finish(head, SCHED_OUT);
  endfunction

  // Discard every frame on a datapath reset
  function void datapath_reset();
    foreach (frames[i])
      if (frames[i].fate inside {SCHED_FILL, SCHED_WAIT, SCHED_DECODE})
        finish(frames[i], SCHED_FLUSH);
    filling      = null;
    waiting.delete();
    decode_q.delete();
    set_owner    = '{default: null};
    set_reader   = '{default: null};
    fill_pointer = 0;
    channel_free = '{default: 0};
    seq_next     = 0;
    out_started  = 0;
    out_beat     = 0;
    prev_leave   = -100000;
    c0           = cyc + 2;
  endfunction

  // Follow the mode bit through writes, commits and presetn
  function void apb_step();
    if (!(vif.psel && vif.penable && vif.pready && vif.pwrite && vif.pstrb[0])) return;
    if (vif.paddr == 12'h008) shadow_mode = vif.pwdata[7];
    if (vif.paddr == 12'h018 && vif.pwdata[0]) pending = 1;
  endfunction

  // Follow one clock edge, numbered as the scoreboard numbers it
  function void step(longint now);
    cyc = now;
    if (!vif.presetn) begin
      if (presetn_prev) presetn_low = cyc;
      shadow_mode = `MGW_RST_MODE;
      active_mode = `MGW_RST_MODE;
      pending     = 0;
    end else if (!presetn_prev) presetn_high = cyc;
    presetn_prev = vif.presetn;

    if (!vif.rst_n) begin
      if (rst_prev) begin
        rst_low = cyc;
        egress_step();
      end
      datapath_reset();
    end else begin
      egress_step();
      slot_step();
      ingress_step();
    end
    rst_prev = vif.rst_n;

    if (vif.presetn) apb_step();
  endfunction

  // Count the events of a fate in cycles first to last, as the counters see them
  function int count(mgw_sched_fate_e fate, longint first = 0, longint last = 64'h7FFF_FFFF_FFFF);
    int total = 0;
    foreach (frames[i]) begin
      longint t = fate inside {SCHED_DROP_SET, SCHED_DROP_MODE} ? frames[i].t_sof :
          frames[i].t_leave;
      if (frames[i].fate == fate && t >= first && t <= last) total++;
    end
    return total;
  endfunction

  // Count the frames stored in cycles first to last, each when its last stripe is written
  // The write of a frame that rst_n cuts never lands, so it is counted only when it falls
  // before the edge that samples rst_n low.
  function int count_filled(longint first = 0, longint last = 64'h7FFF_FFFF_FFFF);
    int total = 0;
    foreach (frames[i]) begin
      longint written = frames[i].t_fill + `MGW_FILL_LAT;
      if (frames[i].t_fill < 0 || written < first || written > last) continue;
      if (frames[i].fate == SCHED_FLUSH && frames[i].t_leave <= written) continue;
      total++;
    end
    return total;
  endfunction

  // List the fates from frame index first on
  function string fates(int first);
    string line = "";
    for (int i = first; i < frames.size(); i++) begin
      string tag;
      case (frames[i].fate)
        SCHED_OUT: tag = "out";
        SCHED_DROP_SET: tag = "drop(set)";
        SCHED_DROP_MODE: tag = "drop(mode)";
        SCHED_DROP_DECODE: tag = "drop(decode)";
        SCHED_ABORT: tag = "abort";
        SCHED_FLUSH: tag = "flush";
        default: tag = "in flight";
      endcase
      line = {line, $sformatf(" %0d:%0d%s", frames[i].seq, frames[i].mode ? 6 : 4, tag)};
    end
    return line;
  endfunction

  // Require every frame from index first on to have left, and no error
  function int check(int first);
    for (int i = first; i < frames.size(); i++)
      if (frames[i].fate inside {SCHED_FILL, SCHED_WAIT, SCHED_DECODE})
        error($sformatf("%s never left", frames[i].text()));
    return errors.size();
  endfunction
endclass
