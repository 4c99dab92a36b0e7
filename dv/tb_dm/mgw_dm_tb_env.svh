// Demapper reference monitor and scoreboard

// Counters
localparam int CNT_GROUPS = 0;
localparam int CNT_RESYNCS = 1;
localparam int CNT_DISCARDED = 2;
localparam int CNT_SAT_LLRS = 3;

// Interrupt bits
localparam int IRQ_RESYNC = 0;
localparam int IRQ_DISCARD = 1;
localparam int IRQ_SAT = 2;
localparam int IRQ_CNT_SAT = 3;
localparam int IRQ_COMMIT = 4;

// Register offsets
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_BUILD = 12'h004;
localparam bit [11:0] REG_CTRL = 12'h008;
localparam bit [11:0] REG_COMMIT = 12'h00C;
localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
localparam bit [11:0] REG_SNAPSHOT = 12'h018;
localparam bit [11:0] REG_CNT = 12'h020;
localparam bit [11:0] REG_MAG = 12'h040;
localparam bit [11:0] REG_POINT = 12'h100;

// Stream geometry
localparam int GROUP_BEATS = 256;
localparam int GROUP_SYMS = 32768;
localparam int GROUP_LLRS = 6 * GROUP_SYMS;
localparam int GROUP_OUT_BEATS = 384;
localparam int WORD_SYMS = 96;

// Cycles without stream traffic after which counters and interrupts are settled
localparam int QUIET = 48;

// Counter limit
localparam longint unsigned COUNT_MAX = 48'hFFFF_FFFF_FFFF;

// Counter placement, served by the module bound into the register file
bit                         place_request = 0;
longint unsigned            place_values[4];
int                         place_served = 0;

class mgw_dm_group;
  int          serial;
  bit          demapped;
  bit          resync_start;
  int          slot;
  longint      t_start;
  int          beats_in = 0;
  int          made = 0;
  int          taken = 0;
  bit          cut = 0;
  bit          sat_fuzzy = 0;
  longint      sat_low = 0;
  mgw_dm_table table_used;
  int          syms[];
  byte         llr[];
  byte         sat[];
endclass

class mgw_dm_llr_beat;
  mgw_dm_group group;
  int          index;
  bit [3071:0] data;
  longint      t_complete;
  longint      t_due;

  function bit sof();
    return index % 128 == 0;
  endfunction

  function bit last();
    return index % 128 == 127;
  endfunction
endclass

class mgw_dm_env;
  // Public API, used by mgw_dm_tests and mgw_rx_tests:
  //   start()                        fork the monitor, the symbol source and the LLR sink
  //   reset_all(), pulse_rst_n(n), pulse_presetn(n)
  //   reg_write(offset, data, strobe), reg_read(offset, data), expect_reg(offset, value, what)
  //                                  demapper offsets, the mgw_rx window base is added here
  //   write_table(table, commit)     shadow shift, magnitudes and points, then DM_COMMIT
  //                                  (COMMIT_NONE, COMMIT_PLAIN or COMMIT_SYSTEM)
  //   commit(system)
  //   push_group(kind, mark), push_beat(data, mark), random_beat(), channel_beat(...)
  //   src.pattern(gap, percent), src.hold, sink.mode, sink.ready_percent, sink.hold
  //   wait_sent(), wait_quiet(cycles), check_all(), read_counters(counters)
  //   groups, discarded, resyncs, frames_out, beats_out, expect_q (the predicted LLR beats)
  virtual mgw_dm_tb_if vif;
  bit                  hard;
  bit                  rx;
  mgw_dm_apb           apb;
  mgw_dm_source        src;
  mgw_dm_sink          sink;
  longint              cyc = 0;
  longint              watchdog = 100000;
  bit                  verbose = 0;

  // Register file reference
  mgw_dm_table         shadow = new();
  mgw_dm_table         applied = new();
  bit                  valid = 0;
  bit                  pending = 0;
  bit                  pending_sys = 0;
  bit [4:0]            irq_status = 0;
  bit [4:0]            irq_enable = 0;
  bit [4:0]            edge_events = 0;
  longint unsigned     counters[4];
  longint unsigned     counters_before[4];
  longint unsigned     sat_base = 0;
  bit                  sat_count_flagged = 0;
  bit                  sat_count_unknown = 0;
  int                  counters_saturated = 0;
  longint unsigned     snapshot[4];
  bit                  snapshot_known[4];
  longint              last_reg_write = 0;

  // Saturated LLRs in bounds, as a cut group may or may not count its discarded LLRs
  longint              sat_low_done = 0;
  longint              sat_high_done = 0;
  longint              sat_low_cleared = 0;
  longint              sat_high_cleared = 0;

  // Group tracking
  bit                  synced = 0;
  int                  next_beat = 0;
  int                  serial = 0;
  mgw_dm_group         group;
  mgw_dm_group         previous;
  int                  complete_beat[GROUP_OUT_BEATS];
  bit                  rst_n_prev = 0;

  // Predicted LLR beats, in order
  mgw_dm_llr_beat      expect_q[$];

  // Output tracking
  bit                  out_waiting = 0;
  longint              out_first_valid = 0;
  bit                  check_latency = 0;
  bit                  check_framing = 0;
  longint              frame_start = 0;
  int                  frame_cycles_max = 0;
  longint              frame_in_start = 0;
  int                  span_growth_min = 1000;
  int                  span_growth_max = -1000;
  int                  lat_dm = -1;
  int                  lat_min[3] = '{1000, 1000, 1000};
  int                  lat_max[3] = '{-1, -1, -1};

  // Statistics
  int                  groups = 0;
  int                  discarded = 0;
  int                  resyncs = 0;
  int                  cut_groups = 0;
  int                  resync_commits = 0;
  int                  stalled_starts = 0;
  int                  stalled_resyncs = 0;
  int                  resyncs_in_cut_frame = 0;
  mgw_dm_llr_beat      last_taken;
  int                  sat_positive = 0;
  int                  sat_negative = 0;
  int                  unsynced_beats = 0;
  int                  beats_in = 0;
  int                  beats_out = 0;
  int                  frames_out = 0;
  longint              in_first = -1;
  longint              in_last = 0;
  longint              last_traffic = 0;
  int                  ready_low = 0;
  longint              rst_n_release = -1;
  longint              presetn_release = -1;
  longint              first_beat_after_release = -1;
  longint              last_group_start = -1;

  // Output timing with m_axis_llr_tready high: a word is taken 2 cycles after its last symbol
  // beat (3 for the first word of a frame), passes the units in unit_stages + 1 cycles that are
  // not holds, and an LLR beat is first valid 2 cycles after the word that completes it enters
  // the output buffer, each no earlier than one cycle after the one before. Word 8m holds the
  // units for a cycle when it would enter while LLR beat 9m - 3 is not yet valid. The model
  // holds until the output is stalled, and again once the demapper has emptied.
  int                  lat_llr;
  int                  unit_stages;
  longint              hold_at[$];
  int                  hold_group[$];
  int                  holds_predicted = 0;
  longint              tail_before[3] = '{default: -1000};
  longint              word_at = -1000;
  longint              llr_at = -1000;
  longint              word_before = -1000;
  longint              llr_before = -1000;
  int                  next_word = 0;
  int                  next_llr = 0;
  longint              word_time[342];
  longint              llr_time[GROUP_OUT_BEATS];
  bit                  timing_known = 1;
  int                  beats_timed = 0;
  int                  cut_checks = 0;
  int                  cut_beats_late = 0;
  int                  cut_beats_discarded = 0;
  mgw_dm_llr_beat      recent[$];

  // Beat accepted in the cycle before, which the demapper takes in this one
  bit                  in_held = 0;
  bit [4095:0]         in_held_data;
  bit                  in_held_mark;
  longint              in_held_at;
  longint              last_apb_done = -1;
  bit                  presetn_prev = 0;
  bit                  valid_before = 0;
  longint              presetn_first_low = -1;
  int                  presetn_edge_starts = 0;
  int                  dec_commit_expected = 0;
  int                  dec_commit_seen = 0;
  int                  dec_commit_delay = -1;
  longint              dec_commit_due[$];

  function new(virtual mgw_dm_tb_if vif, bit hard, bit rx);
    this.vif  = vif;
    this.hard = hard;
    this.rx   = rx;
    apb       = new(vif);
    src       = new(vif);
    sink      = new(vif);
    lat_llr   = hard ? 10 : 12;
    unit_stages = lat_llr - 3;
    counters  = '{default: 0};
    snapshot  = '{default: 0};
    snapshot_known = '{default: 1};

    // Each LLR beat waits for the last input beat of the 96-symbol word holding its last LLR
    for (int k = 0; k < GROUP_OUT_BEATS; k++) begin
      int symbol = (512 * k + 511) / 6;
      int word_end = (symbol / WORD_SYMS) * WORD_SYMS + WORD_SYMS - 1;
      if (word_end > GROUP_SYMS - 1) word_end = GROUP_SYMS - 1;
      complete_beat[k] = word_end / 128;
    end
  endfunction

  // Register file reset
  function void regs_reset();
    shadow           = new();
    valid            = 0;
    pending          = 0;
    pending_sys      = 0;
    irq_status       = 0;
    irq_enable       = 0;
    counters         = '{default: 0};
    snapshot         = '{default: 0};
    snapshot_known   = '{default: 1};
    sat_low_done     = 0;
    sat_high_done    = 0;
    sat_low_cleared  = 0;
    sat_high_cleared = 0;
    sat_base          = 0;
    sat_count_flagged = 0;
    sat_count_unknown = 0;
    dec_commit_due.delete();
    if (group != null && group.demapped) group.sat_fuzzy = 1;
  endfunction

  // Count an event, holding at 2^48-1 and flagging the first time a counter gets there
  function void count(int index);
    if (counters[index] == COUNT_MAX) return;
    counters[index]++;
    if (counters[index] == COUNT_MAX) begin
      edge_events[IRQ_CNT_SAT] = 1;
      counters_saturated++;
    end
  endfunction

  // SAT_LLRS from a count of saturated LLRs, above any placed value
  function longint unsigned sat_count(longint amount);
    longint unsigned total = sat_base + longint'(amount);
    return total > COUNT_MAX || total < sat_base ? COUNT_MAX : total;
  endfunction

  // Flag SAT_LLRS reaching 2^48-1 once it must have, and leave the bit open while it may have
  function void sat_count_step();
    longint low, high;
    if (sat_count_flagged || sat_base == 0) return;
    sat_bounds(low, high);
    sat_count_unknown = 0;
    if (sat_count(low) == COUNT_MAX) begin
      edge_events[IRQ_CNT_SAT] = 1;
      sat_count_flagged = 1;
      counters_saturated++;
    end else if (sat_count(high) == COUNT_MAX) sat_count_unknown = 1;
  endfunction

  // Saturated LLRs of a group: those it must have counted and those it may have
  function void group_sat(mgw_dm_group g, output longint low, output longint high);
    int done_syms;
    low  = 0;
    high = 0;
    if (g == null || !g.demapped || hard) return;
    if (g.cut) done_syms = (512 * g.taken) / 6;
    else if (g.beats_in == GROUP_BEATS) done_syms = GROUP_SYMS;
    else done_syms = ((128 * g.beats_in) / WORD_SYMS) * WORD_SYMS;
    for (int s = 0; s < 128 * g.beats_in; s++) begin
      high += g.sat[s];
      if (s < done_syms) low += g.sat[s];
    end
    if (g.sat_fuzzy) low = 0;
  endfunction

  function void sat_bounds(output longint low, output longint high);
    longint group_low, group_high;
    group_sat(group, group_low, group_high);
    low  = sat_low_done + group_low;
    high = sat_high_done + group_high;
  endfunction

  // Close the current group, whole or cut
  function void close_group(bit cut);
    longint low, high;
    if (group == null) return;
    if (group.demapped && cut && group.taken < GROUP_OUT_BEATS) begin
      group.cut = 1;
      cut_groups++;
    end
    group_sat(group, low, high);
    group.sat_low = low;
    sat_low_done  += low;
    sat_high_done += high;
    previous = group;
    group    = null;
  endfunction

  // Drop predicted beats of a cut group, keeping the one on the bus if it is the group's
  function void drop_cut_beats(mgw_dm_group g, bit keep_front);
    mgw_dm_llr_beat kept[$];
    int             dropped = 0;
    if (rx) return;
    foreach (expect_q[i]) begin
      if (expect_q[i].group != g || (keep_front && i == 0)) kept.push_back(expect_q[i]);
      else dropped++;
    end
    expect_q = kept;
    if (verbose && dropped > 0)
      $display("[%0d] scoreboard: %0d beats of group %0d dropped", cyc, dropped, g.serial);
  endfunction

  // At a resync, which takes effect in the cycle after its marked beat was accepted, the beats
  // of the cut group first valid by this cycle leave and the others are discarded
  function void cut_check(mgw_dm_group g);
    int late = 0;
    int discarded = 0;
    foreach (recent[i]) if (recent[i].group == g && recent[i].t_due >= cyc - 1) late++;
    foreach (expect_q[i]) begin
      if (expect_q[i].group != g) continue;
      if (expect_q[i].t_due <= cyc)
        $fatal(1, "cut: group %0d beat %0d, due in cycle %0d, is still held at the resync in cycle %0d",
               g.serial, expect_q[i].index, expect_q[i].t_due, cyc);
      discarded++;
    end
    cut_checks++;
    cut_beats_late += late;
    cut_beats_discarded += discarded;
    if (verbose)
      $display("[%0d] cut: group %0d, %0d beats left in the cycles of the resync, %0d discarded", cyc,
               g.serial, late, discarded);
  endfunction

  // Tell whether the units stand still in a cycle
  function bit units_hold(longint at);
    foreach (hold_at[i]) if (hold_at[i] == at) return 1;
    return 0;
  endfunction

  // Forget the holds, when nothing is left in the units
  function void holds_reset();
    hold_at.delete();
    hold_group.delete();
    tail_before = '{default: -1000};
  endfunction

  // Cycle in which the third LLR beat before beat 9m of the group was first valid
  function longint beat_back(int m);
    return m == 0 ? tail_before[0] : llr_time[9*m-3];
  endfunction

  // Time the words and LLR beats of a group up to its beat position
  function void time_words(mgw_dm_group g, int position, longint accepted);
    while (hold_at.size() > 0 && hold_at[0] < accepted) begin
      void'(hold_at.pop_front());
      void'(hold_group.pop_front());
    end
    while (next_word < 342 && (next_word == 341 ? 255 : (3 * next_word + 2) / 4) == position) begin
      longint earliest = accepted + 2 + ((next_word == 0 || next_word == 114 || next_word == 228) ? 1 : 0);
      longint enter;
      int     moves = 0;

      // Take the word in the first cycle that is not a hold
      word_at = earliest > word_at + 1 ? earliest : word_at + 1;
      while (units_hold(word_at)) word_at++;
      word_time[next_word] = word_at;

      // Walk it through the units
      enter = word_at;
      while (moves <= unit_stages) begin
        enter++;
        if (!units_hold(enter)) moves++;
      end

      // Hold the units while the output buffer still has three beats to send
      if (next_word % 8 == 0 && next_word < 341 && beat_back(next_word / 8) > enter) begin
        hold_at.push_back(enter);
        hold_group.push_back(g.serial);
        holds_predicted++;
        enter++;
      end

      // Time the LLR beats it completes
      while (next_llr < GROUP_OUT_BEATS && (8 * next_llr + 7) / 9 == next_word) begin
        llr_at = enter + 2 > llr_at + 1 ? enter + 2 : llr_at + 1;
        llr_time[next_llr] = llr_at;
        next_llr++;
      end
      next_word++;
    end
  endfunction

  // Start a group at an accepted beat, marked or flywheel
  function void group_start(bit resync);
    mgw_dm_group g = new();
    bit          keep_front;
    bit          counting = vif.presetn;

    // Note starts taken while the output is held, and resyncs inside a frame already cut
    if (!rx && vif.llr_tvalid && !vif.llr_tready) begin
      if (resync) stalled_resyncs++;
      else stalled_starts++;
    end
    if (resync && !rx && last_taken != null && !last_taken.last() && last_taken.group.cut)
      resyncs_in_cut_frame++;

    if (resync && group != null) begin
      keep_front = !rx && vif.llr_tvalid && !vif.llr_tready && expect_q.size() > 0 &&
                   expect_q[0].group == group;
      if (!rx && timing_known && group.demapped) cut_check(group);
      drop_cut_beats(group, keep_front);
    end

    // A cut keeps every word and beat of earlier groups and those of the cut group due by this
    // cycle, and the new group runs on from them
    if (resync) begin
      word_at = word_before;
      llr_at  = llr_before;
      for (int j = 0; j < next_word; j++) if (word_time[j] <= cyc) word_at = word_time[j];
      for (int n = 0; n < next_llr; n++) if (llr_time[n] <= cyc) llr_at = llr_time[n];
      for (int i = hold_at.size() - 1; i >= 0; i--)
        if (hold_group[i] == group.serial && hold_at[i] >= cyc) begin
          hold_at.delete(i);
          hold_group.delete(i);
        end
    end
    for (int n = 0; n < next_llr; n++)
      if (!resync || llr_time[n] <= cyc)
        tail_before = '{tail_before[1], tail_before[2], llr_time[n]};
    word_before = word_at;
    llr_before  = llr_at;
    next_word   = 0;
    next_llr    = 0;
    close_group(resync);

    g.serial       = serial++;
    g.t_start      = cyc;
    g.resync_start = resync;
    if (pending && counting) begin
      applied = shadow.copy();
      applied.to_model(SLOT_APPLIED);
      valid   = 1;
      pending = 0;
      edge_events[IRQ_COMMIT] = 1;
      if (resync) resync_commits++;
      if (pending_sys) begin
        dec_commit_expected++;
        dec_commit_due.push_back(cyc);
      end
      pending_sys = 0;
    end
    g.demapped = valid && counting;
    if (!counting && valid_before) begin
      g.demapped  = 1;
      g.sat_fuzzy = 1;
      presetn_edge_starts++;
    end
    if (g.demapped) begin
      g.table_used = applied.copy();
      g.slot       = SLOT_GROUP + g.serial % 2;
      mgw_dm_dpi_copy(g.slot, SLOT_APPLIED);
      g.syms = new[GROUP_SYMS];
      g.llr  = new[GROUP_LLRS];
      g.sat  = new[GROUP_SYMS];
      groups++;
    end else discarded++;
    if (resync) resyncs++;
    if (counting) begin
      if (g.demapped) count(CNT_GROUPS);
      else begin
        count(CNT_DISCARDED);
        edge_events[IRQ_DISCARD] = 1;
      end
      if (resync) begin
        count(CNT_RESYNCS);
        edge_events[IRQ_RESYNC] = 1;
      end
    end
    group            = g;
    next_beat        = 0;
    last_group_start = cyc;
    if (verbose)
      $display("[%0d] source: group %0d starts%s, %s", cyc, g.serial, resync ? " (resync)" : "",
               g.demapped ? g.table_used.text() : "discarded");
  endfunction

  // Demap one accepted beat of the current group with the model
  function void demap_beat(bit [4095:0] data, longint accepted);
    mgw_dm_group g = group;
    int          k = g.beats_in;
    for (int i = 0; i < 128; i++) begin
      int s = 128 * k + i;
      int symbol = int'(data[32*i+:32]);
      g.syms[s] = symbol;
      if (hard) begin
        int label = mgw_dm_dpi_label(g.slot, symbol);
        for (int b = 0; b < 6; b++) g.llr[6*s+b] = byte'((label >> b) & 1);
        g.sat[s] = 0;
      end else begin
        int mask = mgw_dm_dpi_sat(g.slot, symbol);
        for (int b = 0; b < 6; b++) begin
          g.llr[6*s+b] = byte'(mgw_dm_dpi_llr(g.slot, symbol, b));
          if (mask[b] && g.llr[6*s+b] > 0) sat_positive++;
          if (mask[b] && g.llr[6*s+b] < 0) sat_negative++;
        end
        g.sat[s] = byte'($countones(mask[5:0]));
      end
    end
    g.beats_in++;
    time_words(g, k, accepted);

    // Predict the LLR beats this input beat completes
    while (g.made < GROUP_OUT_BEATS && complete_beat[g.made] == k) begin
      mgw_dm_llr_beat beat = new();
      beat.group      = g;
      beat.index      = g.made;
      beat.t_complete = accepted;
      beat.t_due      = llr_time[g.made];
      beat.data       = '0;
      for (int n = 0; n < 512; n++) begin
        byte value = g.llr[512*g.made+n];
        if (hard) beat.data[n] = value[0];
        else beat.data[6*n+:6] = value[5:0];
      end
      expect_q.push_back(beat);
      g.made++;
    end
  endfunction

  // Hold each accepted beat for a cycle, because the demapper's input register passes it on one
  // cycle later, and its group starts then
  function void input_step();
    if (in_held) begin
      in_held = 0;
      take_beat(in_held_data, in_held_mark, in_held_at);
    end
    if (!(vif.sym_tvalid && vif.sym_tready)) return;
    in_held      = 1;
    in_held_data = vif.sym_tdata;
    in_held_mark = vif.sym_tuser[0];
    in_held_at   = cyc;
    beats_in++;
    if (first_beat_after_release < 0) first_beat_after_release = cyc;
    if (in_first < 0) in_first = cyc;
    in_last      = cyc;
    last_traffic = cyc;
  endfunction

  function void take_beat(bit [4095:0] data, bit mark, longint accepted);
    if (!synced) begin
      if (!mark) begin
        unsynced_beats++;
        return;
      end
      synced = 1;
      group_start(0);
    end else if (next_beat == GROUP_BEATS) group_start(0);
    else if (mark) group_start(1);
    if (group.demapped) demap_beat(data, accepted);
    else group.beats_in++;
    next_beat++;
  endfunction

  // Compare a taken LLR beat with the prediction
  function void output_step();
    mgw_dm_llr_beat beat;
    int             width = hard ? 512 : 3072;
    int             mismatches = 0;
    if (rx || vif.llr_tvalid !== 1'b1) return;
    if (!out_waiting) begin
      out_waiting     = 1;
      out_first_valid = cyc;
    end
    if (vif.llr_tready !== 1'b1) begin
      timing_known = 0;
      return;
    end
    out_waiting  = 0;
    last_traffic = cyc;
    if (expect_q.size() == 0)
      $fatal(1, "scoreboard: LLR beat %0d was not expected (tuser %b, tlast %b)", beats_out,
             vif.llr_tuser[0], vif.llr_tlast);
    beat = expect_q.pop_front();
    if (vif.llr_tuser[0] !== beat.sof() || vif.llr_tlast !== beat.last())
      $fatal(1, "scoreboard: group %0d beat %0d has tuser %b and tlast %b, expected %b and %b",
             beat.group.serial, beat.index, vif.llr_tuser[0], vif.llr_tlast, beat.sof(),
             beat.last());
    for (int n = 0; n < 512; n++) begin
      bit [5:0] seen = hard ? 6'(vif.llr_tdata[n]) : vif.llr_tdata[6*n+:6];
      bit [5:0] want = hard ? 6'(beat.data[n]) : beat.data[6*n+:6];
      if (seen !== want) begin
        if (mismatches < 4) begin
          int llr_index = 512 * beat.index + n;
          int s = llr_index / 6;
          $display("scoreboard: group %0d LLR %0d (symbol %0d 0x%08h, bit %0d) is %0d, model %0d",
                   beat.group.serial, llr_index, s, beat.group.syms[s], llr_index % 6,
                   hard ? int'(seen) : int'($signed(seen)), hard ? int'(want) : int'($signed(want)));
        end
        mismatches++;
      end
    end
    if (mismatches > 0)
      $fatal(1, "scoreboard: group %0d beat %0d has %0d LLRs unlike the model", beat.group.serial,
             beat.index, mismatches);
    if (timing_known) begin
      if (out_first_valid != beat.t_due)
        $fatal(1, "timing: group %0d beat %0d first valid in cycle %0d, due in %0d", beat.group.serial,
               beat.index, out_first_valid, beat.t_due);
      beats_timed++;
    end
    recent.push_back(beat);
    if (recent.size() > 4) void'(recent.pop_front());
    beat.group.taken++;
    last_taken = beat;
    beats_out++;
    if (beat.last()) frames_out++;

    // Hold each frame to the decoder's idle allowance
    if (beat.sof()) begin
      frame_start    = cyc;
      frame_in_start = beat.t_complete;
    end
    if (beat.last()) begin
      int frame_cycles = int'(cyc - frame_start);
      int growth = frame_cycles - int'(beat.t_complete - frame_in_start);
      if (growth < span_growth_min) span_growth_min = growth;
      if (growth > span_growth_max) span_growth_max = growth;
      if (frame_cycles > frame_cycles_max) frame_cycles_max = frame_cycles;
      if (check_framing && frame_cycles > 127 + `MGW_IDLE_MAX)
        $fatal(1, "framing: group %0d frame %0d took %0d cycles from beat 0 to beat 127, above %0d",
               beat.group.serial, beat.index / 128, frame_cycles, 127 + `MGW_IDLE_MAX);
    end

    // Latency from the input beat that completed a frame's first LLR beat
    if (beat.sof()) begin
      int position = beat.index / 128;
      int latency = int'(out_first_valid - beat.t_complete);
      if (latency < lat_min[position]) lat_min[position] = latency;
      if (latency > lat_max[position]) lat_max[position] = latency;
      if (check_latency) begin
        if (lat_dm < 0) lat_dm = latency;
        if (latency != lat_dm || latency > 16)
          $fatal(1, "latency: group %0d frame %0d valid %0d cycles after its input beat, LAT_DM %0d",
                 beat.group.serial, position, latency, lat_dm);
      end
    end
    if (verbose && beat.last())
      $display("[%0d] scoreboard: group %0d frame %0d matched", cyc, beat.group.serial,
               beat.index / 128);
  endfunction

  // Drop everything held on a datapath reset
  function void datapath_reset();
    longint      low, high;
    mgw_dm_group older = previous;
    if (group != null && group.demapped) drop_cut_beats(group, 0);
    close_group(1);

    // The group before may still have had beats in the pipeline
    if (older != null && older.demapped && older.taken < GROUP_OUT_BEATS && !older.cut) begin
      older.cut = 1;
      group_sat(older, low, high);
      sat_low_done -= older.sat_low - low;
      older.sat_low = low;
    end
    if (expect_q.size() > 0 && verbose)
      $display("[%0d] scoreboard: %0d beats dropped by rst_n", cyc, expect_q.size());
    if (!rx) expect_q.delete();
    last_taken  = null;
    in_held     = 0;
    timing_known = 1;
    word_at     = -1000;
    llr_at      = -1000;
    word_before = -1000;
    llr_before  = -1000;
    next_word   = 0;
    next_llr    = 0;
    holds_reset();
    recent.delete();
    synced      = 0;
    next_beat   = 0;
    out_waiting = 0;
  endfunction

  // Address map of the demapper window
  function bit mapped(bit [11:0] offset);
    if (offset[1:0] != 0) return 0;
    if (offset <= REG_SNAPSHOT) return 1;
    if (offset >= REG_CNT && offset < REG_CNT + 12'h020) return 1;
    if (offset >= REG_MAG && offset < REG_MAG + 12'h020) return 1;
    return offset >= REG_POINT && offset < REG_POINT + 12'h100;
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function bit quiet();
    return cyc - last_traffic > QUIET && cyc - last_reg_write > 2;
  endfunction

  // Interrupt status as predicted, with the saturation bit known only when settled
  function bit [4:0] irq_predict(output bit known);
    longint   low, high;
    bit [4:0] status = irq_status;
    sat_bounds(low, high);
    known = quiet() && !sat_count_unknown;
    if (low > sat_high_cleared) status[IRQ_SAT] = 1;
    else if (high > sat_low_cleared) known = 0;
    return status;
  endfunction

  function bit [31:0] predict_read(bit [11:0] offset, output bit known);
    known = 1;
    if (!mapped(offset)) return 0;
    if (offset >= REG_CNT && offset < REG_MAG) begin
      int i = (offset - REG_CNT) / 8;
      known = snapshot_known[i];
      return offset[2] ? {16'd0, snapshot[i][47:32]} : snapshot[i][31:0];
    end
    if (offset >= REG_MAG && offset < REG_POINT)
      return shadow.mag_word((offset - REG_MAG) / 8, ((offset - REG_MAG) / 4) % 2);
    if (offset >= REG_POINT) return shadow.point_word((offset - REG_POINT) / 4);
    case (offset)
      REG_ID:         return 32'h4D47444D;
      REG_BUILD:      return {16'h0002, 15'd0, hard};
      REG_CTRL:       return shadow.ctrl_word();
      REG_COMMIT:     return {29'd0, valid, pending_sys, pending};
      REG_IRQ_STATUS: return {27'd0, irq_predict(known)};
      REG_IRQ_ENABLE: return {27'd0, irq_enable};
      default:        return 0;
    endcase
  endfunction

  function bit ours();
    return vif.psel && vif.penable && vif.pready && (!rx || vif.paddr[12]);
  endfunction

  // Check a completed read against the state before this edge
  function void apb_read_step();
    bit        known;
    bit [31:0] expected;
    bit [11:0] offset = vif.paddr[11:0];
    if (!ours()) return;
    expected = predict_read(offset, known);
    if (vif.pslverr !== !mapped(offset))
      $fatal(1, "apb: pslverr %b at offset 0x%03h", vif.pslverr, offset);
    if (!vif.pwrite && known && vif.prdata !== expected)
      $fatal(1, "apb: read of 0x%03h gave 0x%08h, expected 0x%08h", offset, vif.prdata, expected);
  endfunction

  // Apply a completed write after this edge's stream events
  function void apb_write_step();
    bit [11:0] offset = vif.paddr[11:0];
    bit [31:0] data = vif.pwdata;
    bit [3:0]  strobe = vif.pstrb;
    if (!ours() || !vif.pwrite || !mapped(offset)) return;
    last_reg_write = cyc;
    if (offset >= REG_MAG && offset < REG_POINT) begin
      int d = (offset - REG_MAG) / 8;
      int h = ((offset - REG_MAG) / 4) % 2;
      shadow.write_mag_word(d, h, merge(shadow.mag_word(d, h), data, strobe));
    end else if (offset >= REG_POINT) begin
      int i = (offset - REG_POINT) / 4;
      shadow.point[i] = merge(shadow.point_word(i), data, strobe)[15:0];
    end else begin
      case (offset)
        REG_CTRL: begin
          shadow.shift = merge(shadow.ctrl_word(), data, strobe)[3:0];
          shadow.stair = merge(shadow.ctrl_word(), data, strobe)[4];
        end
        REG_COMMIT:
        if (strobe[0] && (data[0] || data[1])) begin
          pending = 1;
          if (data[1]) pending_sys = 1;
        end
        REG_IRQ_STATUS:
        if (strobe[0]) begin
          longint low, high;
          irq_status &= ~data[4:0];
          irq_status |= edge_events;
          if (data[IRQ_SAT]) begin
            sat_bounds(low, high);
            sat_low_cleared  = low;
            sat_high_cleared = high;
          end
        end
        REG_IRQ_ENABLE: irq_enable = merge({27'd0, irq_enable}, data, strobe)[4:0];
        REG_SNAPSHOT:
        if (strobe[0] && data[0]) begin
          longint low, high;
          sat_bounds(low, high);
          for (int i = 0; i < 3; i++) begin
            snapshot[i]       = counters_before[i];
            snapshot_known[i] = 1;
          end
          snapshot[CNT_SAT_LLRS]       = sat_count(low);
          snapshot_known[CNT_SAT_LLRS] = sat_count(low) == sat_count(high) && quiet();
        end
        default: ;
      endcase
    end
  endfunction

  // Check the interrupt line and the decoder commit strobe
  function void irq_step();
    bit       known;
    bit [4:0] status = irq_predict(known);
    bit       line = |(status & irq_enable);

    // In the system top the decoder's interrupt shares the line, so only a missing one is known
    if (known && vif.presetn && (rx ? line && vif.irq !== 1'b1 : vif.irq !== line))
      $fatal(1, "irq: line %b with status 0x%02h and enable 0x%02h", vif.irq, status, irq_enable);
    if (!rx && vif.dec_commit === 1'b1) begin
      dec_commit_seen++;
      if (dec_commit_due.size() == 0 || cyc - dec_commit_due[0] > 4)
        $fatal(1, "dec_commit: pulse with no system commit applied in the last 4 cycles");
      if (dec_commit_delay < 0) dec_commit_delay = int'(cyc - dec_commit_due[0]);
      else if (cyc - dec_commit_due[0] != dec_commit_delay)
        $fatal(1, "dec_commit: pulse %0d cycles after its group start, an earlier one %0d",
               cyc - dec_commit_due[0], dec_commit_delay);
      void'(dec_commit_due.pop_front());
    end
    if (!rx && dec_commit_due.size() > 0 && cyc - dec_commit_due[0] > 4)
      $fatal(1, "dec_commit: no pulse within 4 cycles of the system commit applied at cycle %0d",
             dec_commit_due[0]);
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (cyc > watchdog) $fatal(1, "watchdog: test still running after %0d cycles", watchdog);
      edge_events     = 0;
      counters_before = counters;

      // Registers reset first, so that a group starting now finds no table, except at the edge
      // that first samples presetn low, where a group start sees the registers as they stood
      valid_before = valid && presetn_prev;
      if (!vif.presetn) regs_reset();
      else apb_read_step();
      if (!vif.presetn && presetn_prev) presetn_first_low = cyc;

      // Take the output beat of this edge older the input, which may cut a group
      output_step();
      if (!vif.rst_n) begin

        // A beat taken just before rst_n still starts its group
        if (in_held) take_beat(in_held_data, in_held_mark, in_held_at);
        datapath_reset();
      end else begin
        if (!rst_n_prev) begin
          rst_n_release            = cyc;
          first_beat_after_release = -1;
        end else if (vif.sym_tready !== 1'b1) ready_low++;
        input_step();
        if (!timing_known && !rx && expect_q.size() == 0 && !in_held && !out_waiting) begin
          timing_known = 1;
          word_at = -1000;
          llr_at  = -1000;
          word_before = -1000;
          llr_before  = -1000;
          for (int j = 0; j < next_word; j++) word_time[j] = -1000;
          for (int n = 0; n < next_llr; n++) llr_time[n] = -1000;
          holds_reset();
        end
      end
      rst_n_prev = vif.rst_n;
      if (vif.presetn && !presetn_prev) presetn_release = cyc;
      presetn_prev = vif.presetn;
      if (vif.psel && vif.penable && vif.pready) last_apb_done = cyc;

      if (vif.presetn) begin
        sat_count_step();
        irq_status |= edge_events;
        apb_write_step();
        irq_step();
      end
    end
  endtask

  task start();
    verbose = $test$plusargs("VERBOSE");
    fork
      monitor();
      src.run();
      if (!rx) sink.run();
    join_none
  endtask

  // Resets
  task reset_all();
    vif.rst_n   <= 1'b0;
    vif.presetn <= 1'b0;
    repeat (8) @(posedge vif.clk);
    vif.rst_n   <= 1'b1;
    vif.presetn <= 1'b1;
    repeat (4) @(posedge vif.clk);
  endtask

  task pulse_rst_n(int cycles);
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
  endtask

  task pulse_presetn(int cycles);
    @(posedge vif.clk);
    vif.presetn <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.presetn <= 1'b1;
  endtask

  // Register access within the demapper window
  function bit [12:0] address(bit [11:0] offset);
    return rx ? {1'b1, offset} : {1'b0, offset};
  endfunction

  task reg_write(bit [11:0] offset, bit [31:0] data, bit [3:0] strobe = 4'hF);
    apb.write(address(offset), data, strobe);
  endtask

  task reg_read(bit [11:0] offset, output bit [31:0] data);
    apb.read(address(offset), data);
  endtask

  task expect_reg(bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] data;
    reg_read(offset, data);
    if (data !== expected)
      $fatal(1, "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, offset, data, expected);
  endtask

  // Write the shadow table and request a commit
  typedef enum {
    COMMIT_NONE,
    COMMIT_PLAIN,
    COMMIT_SYSTEM
  } commit_e;

  task commit(bit system = 0);
    reg_write(REG_COMMIT, system ? 32'd2 : 32'd1);
  endtask

  task write_table(mgw_dm_table table_in, commit_e kind = COMMIT_PLAIN);
    reg_write(REG_CTRL, table_in.ctrl_word());
    for (int d = 0; d < 4; d++)
      for (int h = 0; h < 2; h++) reg_write(REG_MAG + 12'(8 * d + 4 * h), table_in.mag_word(d, h));
    for (int i = 0; i < 64; i++) reg_write(REG_POINT + 12'(4 * i), table_in.point_word(i));
    if (kind != COMMIT_NONE) commit(kind == COMMIT_SYSTEM);
  endtask

  // Symbol beats
  function bit [4095:0] random_beat();
    bit [4095:0] data;
    for (int i = 0; i < 128; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  // Noisy symbols of random labels of the format in a model slot
  function bit [4095:0] channel_beat(int slot, int snr_cdb, int seed, int first_index);
    bit [4095:0] data;
    for (int i = 0; i < 128; i++)
      data[32*i+:32] = mgw_dm_dpi_channel(slot, $urandom_range(63, 0), snr_cdb, seed,
                                          first_index + i);
    return data;
  endfunction

  function void push_beat(bit [4095:0] data, bit mark = 0);
    src.push(data, mark);
  endfunction

  // Queue a whole group of random symbols, its first beat marked or not
  function void push_group(bit mark = 1);
    for (int k = 0; k < GROUP_BEATS; k++) src.push(random_beat(), mark && k == 0);
  endfunction

  // Waits
  task wait_sent();
    src.wait_empty();
  endtask

  task wait_quiet(int cycles = QUIET + 8);
    src.wait_empty();
    while (cyc - last_traffic < cycles || (!rx && vif.llr_tvalid === 1'b1)) @(posedge vif.clk);
  endtask

  // Snapshot and read every counter
  task read_counters(output longint unsigned values[4]);
    bit [31:0] low;
    bit [31:0] high;
    reg_write(REG_SNAPSHOT, 32'd1);
    for (int i = 0; i < 4; i++) begin
      reg_read(REG_CNT + 12'(8 * i), low);
      reg_read(REG_CNT + 12'(8 * i + 4), high);
      values[i] = {high[15:0], low};
    end
  endtask

  // Require every predicted beat out and the counters as predicted
  task check_all();
    longint unsigned values[4];
    longint          low, high;
    wait_quiet();
    if (!rx && expect_q.size() > 0)
      $fatal(1, "scoreboard: %0d predicted LLR beats never came out, first of group %0d beat %0d",
             expect_q.size(), expect_q[0].group.serial, expect_q[0].index);
    read_counters(values);
    sat_bounds(low, high);
    $display("accounting: %0d beats in, %0d groups demapped, %0d discarded, %0d resyncs, %0d cut",
             beats_in, groups, discarded, resyncs, cut_groups);
    $display("accounting: counters GROUPS %0d RESYNCS %0d DISCARDED %0d SAT_LLRS %0d (model %0d to %0d)",
             values[0], values[1], values[2], values[3], sat_count(low), sat_count(high));
    if (!rx) begin
      $display("accounting: %0d LLR beats and %0d frames out, %0d timed, %0d unit holds predicted",
               beats_out, frames_out, beats_timed, holds_predicted);
      if (dec_commit_seen != dec_commit_expected)
        $fatal(1, "dec_commit: %0d pulses, %0d system commits applied", dec_commit_seen,
               dec_commit_expected);
    end
    for (int i = 0; i < 3; i++)
      if (values[i] != counters[i])
        $fatal(1, "accounting: counter %0d reads %0d, expected %0d", i, values[i], counters[i]);
    if (values[CNT_SAT_LLRS] < sat_count(low) || values[CNT_SAT_LLRS] > sat_count(high))
      $fatal(1, "accounting: SAT_LLRS reads %0d, expected %0d to %0d", values[CNT_SAT_LLRS],
             sat_count(low), sat_count(high));
  endtask

  // Place values in the counters in the cycle after presetn is sampled low, where the register
  // checker does not compare a counter with its previous value, and release presetn
  task place_counters(longint unsigned values[4]);
    int served = place_served;
    @(posedge vif.clk);
    vif.presetn <= 1'b0;
    @(posedge vif.clk);
    vif.presetn   <= 1'b1;
    place_values  = values;
    place_request = 1;
    @(negedge vif.clk);
    #10;
    if (place_served != served + 1 || place_request)
      $fatal(1, "counters: no placement module answered");
    for (int i = 0; i < 3; i++) counters[i] = values[i];
    sat_base        = values[CNT_SAT_LLRS];
    counters_before = counters;
    snapshot_known  = '{default: 0};
  endtask

  function void report_latency();
    if (span_growth_max > -1000)
      $display("latency: a frame takes %0d to %0d cycles more from first to last beat out than in",
               span_growth_min, span_growth_max);
    for (int f = 0; f < 3; f++)
      if (lat_max[f] >= 0)
        $display("latency: frame %0d of a group, %0d to %0d cycles", f, lat_min[f], lat_max[f]);
  endfunction
endclass
