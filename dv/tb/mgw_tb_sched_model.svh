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

// Set and decision-store states seen by a start of frame or a decode start
typedef enum {
  SCHED_FREE,
  SCHED_BUSY,
  SCHED_UNSURE
} mgw_sched_state_e;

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

  // Egress reads a stripe of 16 rows ahead of its beats, so the decision store of a set counts
  // as read only after the last beat is taken, and as unread until beat READ_BEAT is taken.
  localparam int READ_BEAT = 95;
  localparam int LAUNCH_SLACK = 2;

  longint          cyc = 0;
  longint          c0 = 0;
  bit              rst_prev = 1;
  bit              presetn_prev = 1;
  longint          presetn_low = -1;
  longint          presetn_high = -1;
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
  string           unsure[$];

  function new(virtual mgw_tb_if vif);
    this.vif = vif;
  endfunction

  // Start beside the scoreboard in its time base, with the datapath idle
  task start(longint now, longint last_reset, int seq);
    cyc      = now;
    c0       = last_reset + 2;
    seq_next = seq;
    rst_prev = vif.rst_n;
    presetn_prev = vif.presetn;
    fork
      run();
    join_none
  endtask

  function int mark();
    return frames.size();
  endfunction

  function void error(string text);
    errors.push_back($sformatf("[%0d] %s", cyc, text));
    $display("[%0d] schedule: %s", cyc, text);
  endfunction

  function void doubt(string text);
    unsure.push_back($sformatf("[%0d] %s", cyc, text));
    $display("[%0d] schedule: unsure, %s", cyc, text);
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

  // Tell whether a decoded frame has been launched to egress before cycle t
  function mgw_sched_state_e launched(mgw_sched_frame frame, longint t);
    longint previous = prev_leave;
    int     position = -1;
    if (frame.t_first >= 0) return SCHED_FREE;
    if (t <= frame.t_due - 1) return SCHED_BUSY;
    foreach (decode_q[i]) if (decode_q[i] == frame) position = i;
    if (position > 0) return SCHED_BUSY;
    if (previous < frame.t_due) return t > frame.t_due ? SCHED_FREE : SCHED_UNSURE;
    if (t > previous + LAUNCH_SLACK) return SCHED_FREE;
    return SCHED_UNSURE;
  endfunction

  // Tell whether the set at index is free for a start of frame in cycle t
  function mgw_sched_state_e set_state(int index, longint t);
    mgw_sched_frame owner = set_owner[index];
    if (owner == null) return SCHED_FREE;
    case (owner.fate)
      SCHED_FILL, SCHED_WAIT: return SCHED_BUSY;
      SCHED_DECODE: return launched(owner, t);
      SCHED_OUT: return SCHED_FREE;
      default: return t > owner.t_leave ? SCHED_FREE : SCHED_UNSURE;
    endcase
  endfunction

  // Tell whether egress has read the decision store of a set before slot start t
  function mgw_sched_state_e read_state(int index, longint t);
    mgw_sched_frame reader = set_reader[index];
    if (reader == null) return SCHED_FREE;
    if (reader.fate == SCHED_OUT && reader.t_leave < t) return SCHED_FREE;
    if (reader.t_read >= 0 && reader.t_read < t) return SCHED_UNSURE;
    return SCHED_BUSY;
  endfunction

  // Tell whether a start of frame in cycle t could meet a set it cannot be sure of
  function bit sof_unsure(longint t);
    mgw_sched_frame owner = set_owner[fill_pointer];
    if (filling != null || owner == null) return 0;
    if (t >= owner.t_sof + launch_of(owner.mode) - 1 && t <= owner.t_sof + launch_of(owner.mode) + 1)
      return 1;
    if (owner.fate == SCHED_WAIT && t >= owner.slot_first && t <= owner.slot_first + `MGW_SLOT + 1)
      return 1;
    if (owner.fate == SCHED_DROP_DECODE && t <= owner.t_leave + 1) return 1;
    return set_state(fill_pointer, t) == SCHED_UNSURE;
  endfunction

  function bit decoder_holds(longint t, mgw_sched_frame except = null);
    foreach (frames[i]) if (frames[i] != except && frames[i].holds(t)) return 1;
    return 0;
  endfunction

  // Leave a frame at cycle t with a fate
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
      mgw_sched_frame   frame = waiting[i];
      mgw_sched_state_e read;
      bit               free;
      if (cyc != frame.slot_first && cyc != frame.slot_first + `MGW_SLOT) continue;
      free = channel_free[channel] <= cyc;
      read = read_state(frame.set, cyc);
      if (free && read == SCHED_UNSURE)
        doubt($sformatf("decode start of seq %0d meets set %0d in its last reads", frame.seq,
                        frame.set));
      if (free && read != SCHED_BUSY) begin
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
    if (cut == null) begin
      mgw_sched_state_e state = set_state(index, cyc);
      if (state == SCHED_UNSURE)
        doubt($sformatf("start of frame seq %0d meets set %0d as it is freed", frame.seq, index));
      if (state == SCHED_BUSY) begin
        finish(frame, SCHED_DROP_SET);
        return;
      end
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

  // Follow the output stream and check order and latency
  function void egress_step();
    mgw_sched_frame head;
    if (!vif.info_tvalid) return;
    head = decode_q.size() > 0 ? decode_q[0] : null;
    if (!out_started) begin
      out_started = 1;
      if (head == null) error("output frame with no decoded frame waiting");
      else head.t_first = cyc;
    end
    if (!vif.info_tready) return;
    if (head != null && out_beat == READ_BEAT) head.t_read = cyc;
    if (!vif.info_tlast) begin
      out_beat++;
      return;
    end
    out_beat    = 0;
    out_started = 0;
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
    if (head.latency < latency_of_mode(head.mode) ||
        prev_leave < head.t_due && head.latency != latency_of_mode(head.mode))
      error($sformatf("%s left after %0d cycles, expected %0d", head.text(), head.latency,
                      latency_of_mode(head.mode)));
    finish(head, SCHED_OUT);
    prev_leave = cyc;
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

  task run();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (!vif.presetn) begin
        if (presetn_prev) presetn_low = cyc;
        shadow_mode = `MGW_RST_MODE;
        active_mode = `MGW_RST_MODE;
        pending     = 0;
      end else if (!presetn_prev) presetn_high = cyc;
      presetn_prev = vif.presetn;

      if (!vif.rst_n) begin
        if (rst_prev) egress_step();
        datapath_reset();
      end else begin
        egress_step();
        slot_step();
        ingress_step();
      end
      rst_prev = vif.rst_n;

      if (vif.presetn) apb_step();
    end
  endtask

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

  // A frame counts as stored once its last stripe is written, so rst_n that soon after its last
  // beat leaves the count open.
  function int count_filled(longint first = 0, longint last = 64'h7FFF_FFFF_FFFF);
    int total = 0;
    foreach (frames[i]) begin
      if (frames[i].t_fill < first || frames[i].t_fill > last) continue;
      if (frames[i].fate == SCHED_FLUSH && frames[i].t_leave <= frames[i].t_fill + `MGW_FILL_LAT)
        doubt($sformatf("rst_n cuts the store of seq %0d", frames[i].seq));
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

  // Require every frame from index first on to have left, and no error or doubt
  function int check(int first);
    for (int i = first; i < frames.size(); i++)
      if (frames[i].fate inside {SCHED_FILL, SCHED_WAIT, SCHED_DECODE})
        error($sformatf("%s never left", frames[i].text()));
    return errors.size() + unsure.size();
  endfunction
endclass
