// Demapper top-level tests

typedef enum {
  SYMS_RANDOM,
  SYMS_CHANNEL,
  SYMS_POINTS,
  SYMS_ZERO,
  SYMS_FULL_SCALE,
  SYMS_SMALL
} mgw_dm_syms_e;

// Group accounting expected from the synchronisation and commit rules, entered beat by beat as
// a test queues its stimulus
class mgw_dm_sync_plan;
  bit       synced = 0;
  int       position = 0;
  bit       demapped = 0;
  bit       valid = 0;
  bit       pending = 0;
  int       lag = 0;
  bit [4:0] irq = 0;

  // Counters since the last presetn
  int       groups = 0;
  int       resyncs = 0;
  int       discarded = 0;

  // Totals since the start
  int       groups_total = 0;
  int       resyncs_total = 0;
  int       discarded_total = 0;
  int       resyncs_discarded = 0;
  int       cuts_demapped = 0;
  int       frames_min = 0;
  int       frames_max = 0;

  // Frames 0 and 1 end inside group beats 85 and 170, so a cut group lets out at most these
  static function int frames_in(int beats);
    return int'(beats >= 86) + int'(beats >= 171);
  endfunction

  function void start(bit resync);
    if (resync) begin
      resyncs++;
      resyncs_total++;
      irq[IRQ_RESYNC] = 1;

      // Up to lag beats before the cut may still be inside the demapper and are lost with it
      if (demapped) begin
        cuts_demapped++;
        frames_max += frames_in(position);
        frames_min += frames_in(position - lag);
      end
    end
    if (pending) begin
      valid   = 1;
      pending = 0;
      irq[IRQ_COMMIT] = 1;
    end
    demapped = valid;
    if (demapped) begin
      groups++;
      groups_total++;
    end else begin
      discarded++;
      discarded_total++;
      irq[IRQ_DISCARD] = 1;
      if (resync) resyncs_discarded++;
    end
    position = 0;
  endfunction

  function void take(bit mark);
    if (!synced && !mark) return;
    if (!synced) begin
      synced = 1;
      start(0);
    end else if (position == GROUP_BEATS) start(0);
    else if (mark) start(1);
    position++;
    if (position == GROUP_BEATS && demapped) begin
      frames_min += 3;
      frames_max += 3;
    end
  endfunction

  function void commit();
    pending = 1;
  endfunction

  function void regs_reset();
    valid     = 0;
    pending   = 0;
    irq       = 0;
    groups    = 0;
    resyncs   = 0;
    discarded = 0;
  endfunction
endclass

class mgw_dm_tests;
  virtual mgw_dm_tb_if vif;
  bit                  hard;
  bit                  rx;
  mgw_dm_env           env;
  string               name;
  int                  channel_seed = 1;
  int                  channel_index = 0;

  function new(virtual mgw_dm_tb_if vif, bit hard, bit rx);
    this.vif  = vif;
    this.hard = hard;
    this.rx   = rx;
    env       = new(vif, hard, rx);
  endfunction

  task pass();
    env.report_latency();
    $display("PASS %s", name);
    $finish;
  endtask

  task run(string test_name);
    bit taken;
    name = test_name;
    env.start();
    env.reset_all();
    if (name.substr(0, 2) == "rx_") begin
      if (!rx) $fatal(1, "%s: needs the system top (RX=1)", name);
      mgw_rx_tests::run(env, name, taken);
      if (!taken) $fatal(1, "tb_dm: unknown test %s", name);
      pass();
      return;
    end
    if (rx) $fatal(1, "%s: runs on mgw_demap alone (RX=0)", name);
    case (name)
      "dm_smoke": test_smoke();
      "dm_random_tables": test_random_tables();
      "dm_ties": test_ties();
      "dm_zero_symbols": test_zero_symbols();
      "dm_full_scale": test_full_scale();
      "dm_saturation": test_saturation();
      "dm_zero_magnitude": test_zero_magnitude();
      "dm_sync": test_sync(0);
      "dm_sync_backpressure": test_sync(1);
      "dm_no_table": test_no_table();
      "dm_presetn": test_presetn();
      "dm_rst_n": test_rst_n();
      "dm_rst_n_backpressure": test_rst_n_backpressure();
      "dm_commit_every_group": test_commit_every_group();
      "dm_commit_resync": test_commit_resync();
      "dm_shadow_pending": test_shadow_pending();
      "dm_commit_stopped": test_commit_stopped();
      "dm_collisions": test_collisions();
      "dm_system_commit": test_system_commit();
      "dm_backpressure": test_backpressure();
      "dm_line_rate": test_line_rate(0);
      "dm_line_rate_gaps": test_line_rate(1);
      "dm_full_rate": test_full_rate();
      "dm_regs": test_regs();
      "dm_irq": test_irq();
      "dm_counter_saturation": test_counter_saturation();
      "dm_point_strobes": test_point_strobes();
      "dm_stalled_starts": test_stalled_starts();
      "dm_resync_cut_frame": test_resync_cut_frame();
      "dm_presetn_group_edge": test_presetn_group_edge();
      "dm_resync_no_table": test_resync_no_table();
      default: $fatal(1, "tb_dm: unknown test %s", name);
    endcase
    pass();
  endtask

  // Tables

  function mgw_dm_table format_table(int format);
    mgw_dm_table table_out = new();
    table_out.from_format(format, $urandom);
    return table_out;
  endfunction

  // Draw a table as software might write it, magnitudes untrimmed
  function mgw_dm_table raw_table(output bit [5:0] raw[4][8]);
    mgw_dm_table table_out = new();
    table_out.randomize_raw(raw);
    return table_out;
  endfunction

  // Write a table with its magnitudes as drawn, leaving the trimming to the register file
  task write_raw(mgw_dm_table table_in, bit [5:0] raw[4][8], bit commit = 1, bit system = 0);
    mgw_dm_table written = table_in.copy();
    written.mag = raw;
    env.write_table(written, commit_kind(commit, system));
  endtask

  function mgw_dm_env::commit_e commit_kind(bit commit, bit system);
    if (!commit) return mgw_dm_env::COMMIT_NONE;
    return system ? mgw_dm_env::COMMIT_SYSTEM : mgw_dm_env::COMMIT_PLAIN;
  endfunction

  // Write a random table and leave its kept values in model slot 3 for the stimulus
  task write_random_table(bit commit = 1, bit system = 0);
    bit [5:0]    raw[4][8];
    mgw_dm_table table_in;
    if ($urandom_range(1, 0)) begin
      table_in = format_table(2);
      env.write_table(table_in, commit_kind(commit, system));
    end else begin
      table_in = raw_table(raw);
      table_in.to_model(3);
      write_raw(table_in, raw, commit, system);
    end
  endtask

  // Symbols

  function bit [31:0] symbol(mgw_dm_syms_e kind, int slot);
    bit [31:0] value;
    case (kind)
      SYMS_CHANNEL: value = mgw_dm_dpi_channel(slot, $urandom_range(63, 0), $urandom_range(2000, 600),
                                               channel_seed, channel_index++);
      SYMS_POINTS: value = mgw_dm_dpi_map(slot, $urandom_range(63, 0));
      SYMS_ZERO: value = 0;
      SYMS_FULL_SCALE:
      for (int d = 0; d < 4; d++) value[8*d+:8] = $urandom_range(1, 0) ? 8'h80 : 8'h7F;
      SYMS_SMALL:
      for (int d = 0; d < 4; d++) value[8*d+:8] = 8'($signed($urandom_range(6, 0)) - 3);
      default: value = $urandom;
    endcase
    return value;
  endfunction

  function bit [4095:0] beat(mgw_dm_syms_e kind, int slot = 3);
    bit [4095:0] data;
    for (int i = 0; i < 128; i++) data[32*i+:32] = symbol(kind, slot);
    return data;
  endfunction

  // Queue beats of a group from a given beat on, the first marked if asked
  function void push_beats(int count, mgw_dm_syms_e kind, bit mark, int slot = 3);
    for (int k = 0; k < count; k++) env.push_beat(beat(kind, slot), mark && k == 0);
  endfunction

  function void push_groups(int count, mgw_dm_syms_e kind, bit mark = 1, int slot = 3);
    for (int g = 0; g < count; g++) push_beats(GROUP_BEATS, kind, mark, slot);
  endfunction

  task finish(int groups_expected);
    env.wait_sent();
    env.check_all();
    if (env.groups != groups_expected || env.frames_out != 3 * groups_expected)
      $fatal(1, "%s: %0d groups and %0d frames out, expected %0d and %0d", name, env.groups,
             env.frames_out, groups_expected, 3 * groups_expected);
  endtask

  // Checks

  task expect_counter(int index, longint unsigned expected, string what);
    longint unsigned values[4];
    env.read_counters(values);
    if (values[index] != expected)
      $fatal(1, "%s: %s reads %0d, expected %0d", name, what, values[index], expected);
  endtask

  task expect_irq_bit(int index, bit expected);
    bit [31:0] data;
    env.reg_read(REG_IRQ_STATUS, data);
    if (data[index] !== expected)
      $fatal(1, "%s: DM_IRQ_STATUS bit %0d is %b, expected %b", name, index, data[index], expected);
  endtask

  // Tests

  // Three groups of the ring-switched format, the first from the channel
  task test_smoke();
    mgw_dm_table table_in = format_table(1);
    env.watchdog = 4000;
    $display("%s: ring-switched format, %s", name, table_in.text());
    env.write_table(table_in);
    push_groups(1, SYMS_CHANNEL, 1);
    push_groups(1, SYMS_RANDOM, 0);
    push_groups(1, SYMS_RANDOM, 1);
    finish(3);
  endtask

  // A new random table before every group, random symbols and gaps
  task test_random_tables();
    env.watchdog = 20000;
    env.src.pattern(GAP_RANDOM, 80);
    for (int g = 0; g < 10; g++) begin
      write_random_table();
      $display("%s: group %0d, %s", name, g, env.shadow.text());
      push_groups(1, g % 3 == 0 ? SYMS_RANDOM : (g % 3 == 1 ? SYMS_SMALL : SYMS_POINTS),
                  g % 2 == 0);
      env.wait_sent();
    end
    finish(10);
  endtask

  // Tables with repeated points, so that minima tie in the whole set and inside each half
  task test_ties();
    env.watchdog = 12000;
    for (int g = 0; g < 6; g++) begin
      mgw_dm_table table_in = new();
      bit [15:0]   pool[$];
      int          distinct = g < 2 ? 1 : (g < 4 ? 4 : 12);
      for (int d = 0; d < 4; d++)
        for (int j = 0; j < 8; j++) table_in.mag[d][j] = 6'(mgw_dm_dpi_keep_ones($urandom_range(40, 0)));
      for (int p = 0; p < distinct; p++) pool.push_back(16'($urandom) & 16'hBBBB);
      foreach (table_in.point[i]) table_in.point[i] = pool[$urandom_range(distinct - 1, 0)];
      table_in.shift = 4'($urandom_range(4, 0));
      $display("%s: group %0d with %0d distinct points, %s", name, g, distinct, table_in.text());
      env.write_table(table_in);
      table_in.to_model(3);
      for (int k = 0; k < GROUP_BEATS; k++)
        env.push_beat(beat(k % 3 == 0 ? SYMS_POINTS : (k % 3 == 1 ? SYMS_SMALL : SYMS_ZERO)), k == 0);
      env.wait_sent();
    end
    finish(6);
  endtask

  // All-zero symbols with every format, where the metrics are the energies alone
  task test_zero_symbols();
    env.watchdog = 8000;
    for (int g = 0; g < 4; g++) begin
      mgw_dm_table table_in = format_table(g < 3 ? g : 1);
      $display("%s: format %0d, %s", name, g < 3 ? g : 1, table_in.text());
      env.write_table(table_in);
      push_groups(1, SYMS_ZERO, 1);
      env.wait_sent();
    end
    finish(4);
  endtask

  // Full-scale components against the largest magnitudes
  task test_full_scale();
    env.watchdog = 12000;
    for (int g = 0; g < 6; g++) begin
      bit [5:0]    raw[4][8];
      mgw_dm_table table_in = raw_table(raw);
      if (g < 3)
        for (int d = 0; d < 4; d++)
          for (int j = 0; j < 8; j++) begin
            raw[d][j]          = 6'h3F - 6'($urandom_range(8, 0));
            table_in.mag[d][j] = 6'(mgw_dm_dpi_keep_ones(raw[d][j]));
          end
      if (g == 0) table_in.shift = 0;
      if (g == 1) table_in.shift = 15;
      $display("%s: group %0d, %s", name, g, table_in.text());
      write_raw(table_in, raw);
      push_groups(1, g % 2 ? SYMS_FULL_SCALE : SYMS_RANDOM, 1);
      env.wait_sent();
    end
    finish(6);
  endtask

  // Saturation to +31 and -31, its counter and interrupt, then a group that cannot saturate
  task test_saturation();
    longint unsigned values[4];
    longint          low, high;
    mgw_dm_table     table_in = new();
    env.watchdog = 12000;
    for (int d = 0; d < 4; d++)
      for (int j = 0; j < 8; j++) table_in.mag[d][j] = 6'(mgw_dm_dpi_keep_ones($urandom_range(63, 8)));
    foreach (table_in.point[i]) table_in.point[i] = 16'($urandom);
    table_in.shift = 0;
    env.reg_write(REG_IRQ_ENABLE, 32'h04);
    env.write_table(table_in);
    push_groups(2, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    env.sat_bounds(low, high);
    $display("%s: %0d saturated LLRs at shift 0, %0d at +31 and %0d at -31", name, low,
             env.sat_positive, env.sat_negative);
    if (!hard && (env.sat_positive == 0 || env.sat_negative == 0))
      $fatal(1, "%s: the stimulus did not saturate LLRs of both signs", name);
    expect_irq_bit(IRQ_SAT, !hard);
    if (vif.irq !== !hard) $fatal(1, "%s: irq is %b with the saturation bit enabled", name, vif.irq);

    // Clear the bit and demap with the largest shift, where no LLR reaches 31
    env.reg_write(REG_IRQ_STATUS, 32'h1F);
    table_in.shift = 15;
    env.write_table(table_in);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    expect_irq_bit(IRQ_SAT, 0);
    env.read_counters(values);
    if (values[CNT_SAT_LLRS] != low)
      $fatal(1, "%s: SAT_LLRS moved from %0d to %0d with no saturation", name, low,
             values[CNT_SAT_LLRS]);
    finish(3);
  endtask

  // Magnitudes of zero in use, alone and beside others
  task test_zero_magnitude();
    env.watchdog = 8000;
    for (int g = 0; g < 4; g++) begin
      mgw_dm_table table_in = format_table(2);
      for (int d = 0; d < 4; d++)
        for (int j = 0; j < 8; j++) if (g == 0 || $urandom_range(2, 0) == 0) table_in.mag[d][j] = 0;
      $display("%s: group %0d, %s", name, g, table_in.text());
      env.write_table(table_in);
      push_groups(1, g % 2 ? SYMS_SMALL : SYMS_RANDOM, 1);
      env.wait_sent();
    end
    finish(4);
  endtask

  // Flywheel starts marked and unmarked, early and late marks, and a missing mark
  task test_sync(bit backpressure);
    env.watchdog = 30000;
    if (backpressure) begin
      env.sink.mode = SINK_RANDOM;
      env.sink.ready_percent = 60;
      env.src.pattern(GAP_RANDOM, 70);
    end
    env.write_table(format_table(2));

    // Beats before the first mark are discarded
    push_beats(5, SYMS_RANDOM, 0);
    push_groups(1, SYMS_RANDOM, 1);
    push_groups(1, SYMS_RANDOM, 0);
    push_beats(100, SYMS_RANDOM, 1);
    push_groups(1, SYMS_RANDOM, 1);
    push_beats(20, SYMS_RANDOM, 0);
    push_groups(1, SYMS_RANDOM, 1);
    push_beats(GROUP_BEATS - 1, SYMS_RANDOM, 1);
    push_beats(GROUP_BEATS, SYMS_RANDOM, 1);
    push_beats(1, SYMS_RANDOM, 1);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    $display("%s: %0d groups, %0d resyncs, %0d cut, %0d beats before the first mark", name,
             env.groups, env.resyncs, env.cut_groups, env.unsynced_beats);
    if (env.resyncs != 4 || env.unsynced_beats != 5 || env.groups != 10)
      $fatal(1, "%s: %0d resyncs, %0d beats unsynchronised, %0d groups; expected 4, 5 and 10",
             name, env.resyncs, env.unsynced_beats, env.groups);
    expect_counter(CNT_RESYNCS, 4, "RESYNCS");
    expect_irq_bit(IRQ_RESYNC, 1);
  endtask

  // Groups with no table, before the first commit and after presetn
  task test_no_table();
    env.watchdog = 12000;
    push_groups(2, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    expect_counter(CNT_DISCARDED, 2, "DISCARDED");
    expect_irq_bit(IRQ_DISCARD, 1);
    env.expect_reg(REG_COMMIT, 32'd0, name);
    env.write_table(format_table(1));
    push_groups(2, SYMS_RANDOM, 0);
    env.wait_sent();
    env.expect_reg(REG_COMMIT, 32'd4, name);
    env.pulse_presetn(3);
    repeat (2) @(posedge vif.clk);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    expect_counter(CNT_DISCARDED, 1, "DISCARDED after presetn");
    if (env.discarded != 3) $fatal(1, "%s: %0d groups discarded, expected 3", name, env.discarded);
    finish(2);
  endtask

  // presetn in mid-group: the group in flight keeps its table, the next is discarded
  task test_presetn();
    bit [31:0] data;
    env.watchdog = 15000;
    env.write_table(format_table(2));
    push_groups(3, SYMS_RANDOM, 1);
    while (env.beats_in < GROUP_BEATS + 100) @(posedge vif.clk);

    // Start a read while presetn is low; it completes in the first cycle after release
    fork
      env.pulse_presetn(6);
      begin
        repeat (3) @(posedge vif.clk);
        env.apb.read_now(env.address(REG_ID), data);
      end
    join
    if (data !== 32'h4D47444D) $fatal(1, "%s: DM_ID read across presetn gave 0x%08h", name, data);
    if (env.last_apb_done != env.presetn_release + 1)
      $fatal(1, "%s: read completed at cycle %0d, presetn released at %0d", name, env.last_apb_done,
             env.presetn_release);
    env.wait_sent();
    env.check_all();
    if (env.groups != 2 || env.discarded != 1)
      $fatal(1, "%s: %0d groups demapped and %0d discarded, expected 2 and 1", name, env.groups,
             env.discarded);

    // A commit brings the stream back
    env.write_table(format_table(1));
    push_groups(1, SYMS_RANDOM, 1);
    finish(3);
  endtask

  // rst_n in mid-group, then recovery at the next mark and a mark in the first cycle after release
  task test_rst_n();
    env.watchdog = 20000;
    env.write_table(format_table(2));
    push_groups(2, SYMS_RANDOM, 1);
    while (env.beats_in < 150) @(posedge vif.clk);
    env.pulse_rst_n(5);
    while (env.beats_in < GROUP_BEATS + 10) @(posedge vif.clk);
    env.wait_sent();
    env.check_all();
    $display("%s: %0d groups demapped, %0d beats discarded before the next mark", name,
             env.groups, env.unsynced_beats);
    if (env.groups != 2) $fatal(1, "%s: %0d groups after the first reset, expected 2", name, env.groups);

    // Reset with the stream idle and offer a marked beat from the first cycle after release
    fork
      env.pulse_rst_n(4);
      begin
        repeat (2) @(posedge vif.clk);
        push_groups(1, SYMS_RANDOM, 1);
      end
    join
    env.wait_sent();
    if (env.first_beat_after_release != env.rst_n_release + 1)
      $fatal(1, "%s: first beat accepted at cycle %0d, rst_n released at %0d", name,
             env.first_beat_after_release, env.rst_n_release);
    env.check_all();
    if (env.groups != 3) $fatal(1, "%s: %0d groups, expected 3", name, env.groups);
    expect_counter(CNT_GROUPS, 3, "GROUPS");
  endtask

  // rst_n at random times with LLR beats held under backpressure
  task test_rst_n_backpressure();
    env.watchdog = 40000;
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_percent = 50;
    env.src.pattern(GAP_RANDOM, 80);
    env.write_table(format_table(2));
    for (int r = 0; r < 6; r++) begin
      int wait_cycles = $urandom_range(600, 20);
      push_groups(1, SYMS_RANDOM, 1);
      repeat (wait_cycles) @(posedge vif.clk);
      $display("%s: rst_n after %0d cycles, %0d LLR beats out so far", name, wait_cycles,
               env.beats_out);
      env.pulse_rst_n($urandom_range(6, 1));
    end
    push_groups(2, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    if (env.frames_out < 6) $fatal(1, "%s: %0d frames out after the last reset", name, env.frames_out);
  endtask

  // A new table committed for every group start, each written during the group before
  task test_commit_every_group();
    env.watchdog = 20000;
    env.src.pattern(GAP_LINE, 100, $urandom_range(79, 0));
    write_random_table();
    for (int g = 0; g < 12; g++) begin
      push_groups(1, SYMS_RANDOM, g % 3 != 1);
      while (env.beats_in < GROUP_BEATS * g + 8) @(posedge vif.clk);
      write_random_table(1, $urandom_range(1, 0));
    end
    env.wait_sent();
    env.check_all();
    $display("%s: %0d system commits applied, dec_commit %0d cycles after the group start", name,
             env.dec_commit_seen, env.dec_commit_delay);
    if (env.groups != 12) $fatal(1, "%s: %0d groups, expected 12", name, env.groups);
    expect_irq_bit(IRQ_COMMIT, 1);
  endtask

  // New tables applied at resynchronisations, at every position of the word cut
  task test_commit_resync();
    int cuts = 12;
    env.watchdog = 40000;
    env.src.pattern(GAP_LINE, 100, $urandom_range(79, 0));
    write_random_table();
    push_groups(1, SYMS_RANDOM, 1);
    for (int r = 0; r < cuts; r++) begin
      int position = r < cuts / 2 ? $urandom_range(255, 1) : $urandom_range(255, 170);
      int sent = env.beats_in + env.src.queue.size() + env.src.busy;
      $display("%s: resync %0d at group beat %0d", name, r, position);
      push_beats(position, SYMS_RANDOM, 0);

      // Stop the stream for the table, or write it while the cut group streams in
      if (r < cuts / 2) env.wait_sent();
      else while (env.beats_in <= sent) @(posedge vif.clk);
      write_random_table();
      push_groups(1, SYMS_RANDOM, 1);
    end
    env.wait_sent();
    env.check_all();
    $display("%s: %0d resyncs, %0d of them applied a commit", name, env.resyncs,
             env.resync_commits);
    if (env.resyncs != cuts || env.resync_commits != cuts)
      $fatal(1, "%s: %0d resyncs and %0d commits applied at them, expected %0d", name, env.resyncs,
             env.resync_commits, cuts);
    expect_counter(CNT_RESYNCS, cuts, "RESYNCS");
  endtask

  // Shadow writes after the commit request land in the table that the group start applies
  task test_shadow_pending();
    mgw_dm_table second;
    env.watchdog = 12000;
    env.write_table(format_table(0));
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.commit();
    second = format_table(2);
    env.write_table(second, mgw_dm_env::COMMIT_NONE);
    env.expect_reg(REG_COMMIT, 32'd5, name);
    push_groups(1, SYMS_RANDOM, 0);
    env.wait_sent();
    env.check_all();
    env.expect_reg(REG_COMMIT, 32'd4, name);
    finish(2);
  endtask

  // A commit made while the stream stops applies at the first group start after it resumes
  task test_commit_stopped();
    env.watchdog = 12000;
    env.write_table(format_table(1));
    push_beats(200, SYMS_RANDOM, 1);
    env.wait_sent();
    repeat (100) @(posedge vif.clk);
    env.write_table(format_table(2));
    repeat (300) @(posedge vif.clk);
    env.expect_reg(REG_COMMIT, 32'd5, name);
    push_beats(56, SYMS_RANDOM, 0);
    push_groups(2, SYMS_RANDOM, 0);
    env.wait_sent();
    env.check_all();
    env.expect_reg(REG_COMMIT, 32'd4, name);
    finish(3);
  endtask

  // Drive an APB write and a marked beat so that the write completes at the edge where the
  // group starts, one cycle after its marked beat is accepted
  task collide(bit [11:0] offset, bit [31:0] data, mgw_dm_syms_e kind = SYMS_RANDOM);
    env.wait_sent();
    env.src.drive = 0;
    repeat (30) @(posedge vif.clk);
    fork
      env.apb.write_now(env.address(offset), data);
      begin
        vif.sym_tvalid <= 1'b1;
        vif.sym_tuser  <= 1'b1;
        vif.sym_tdata  <= beat(kind);
        @(posedge vif.clk);
        vif.sym_tvalid <= 1'b0;
        vif.sym_tuser  <= 1'b0;
      end
    join
    env.src.drive = 1;
    @(posedge vif.clk);
    if (env.last_group_start != env.last_apb_done)
      $fatal(1, "%s: write at cycle %0d and group start at %0d did not collide", name,
             env.last_apb_done, env.last_group_start);
    push_beats(GROUP_BEATS - 1, kind, 0);
  endtask

  task test_collisions();
    mgw_dm_table first = format_table(1);
    mgw_dm_table second = format_table(2);
    env.watchdog = 20000;
    env.reg_write(REG_IRQ_ENABLE, 32'h1F);
    env.write_table(first);
    push_groups(1, SYMS_RANDOM, 1);

    // A commit request with a group start keeps the old table and stays pending
    env.write_table(second, mgw_dm_env::COMMIT_NONE);
    collide(REG_COMMIT, 32'd1);
    env.wait_sent();
    env.expect_reg(REG_COMMIT, 32'd5, "commit with a group start");

    // A shadow write with the group start that applies the commit misses that group
    env.wait_sent();
    collide(REG_CTRL, 32'(first.shift ^ 4'h5));
    env.wait_sent();
    env.expect_reg(REG_COMMIT, 32'd4, "shadow write with a group start");
    env.commit();

    // A snapshot with a counted group start holds the count before it
    collide(REG_SNAPSHOT, 32'd1);
    env.expect_reg(REG_CNT, 32'd3, "DM_CNT_LO(0) after a snapshot with a group start");
    env.wait_sent();
    env.check_all();

    // An interrupt clear with a new commit-applied event leaves the bit set
    env.commit();
    collide(REG_IRQ_STATUS, 32'h10);
    env.wait_sent();
    expect_irq_bit(IRQ_COMMIT, 1);
    finish(5);
  endtask

  // System commits pulse dec_commit once when applied, merged with a plain commit
  task test_system_commit();
    env.watchdog = 12000;
    env.write_table(format_table(1), mgw_dm_env::COMMIT_SYSTEM);
    env.expect_reg(REG_COMMIT, 32'd3, name);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.write_table(format_table(2), mgw_dm_env::COMMIT_SYSTEM);
    env.commit(0);
    env.expect_reg(REG_COMMIT, 32'd7, name);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.commit(0);
    env.expect_reg(REG_COMMIT, 32'd5, name);
    push_groups(1, SYMS_RANDOM, 1);
    finish(3);
    if (env.dec_commit_seen != 2) $fatal(1, "%s: %0d dec_commit pulses, expected 2", name, env.dec_commit_seen);
  endtask

  // Random backpressure on the LLR stream with gaps on the input
  task test_backpressure();
    env.watchdog = 40000;
    env.write_table(format_table(2));
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_percent = 50;
    push_groups(3, SYMS_RANDOM, 1);
    env.wait_sent();
    env.sink.mode = SINK_BURSTS;
    env.src.pattern(GAP_RANDOM, 60);
    push_groups(3, SYMS_CHANNEL, 0);
    finish(6);
  endtask

  // 64 frames back to back at the line rate, or with beats of that pattern left out
  task test_line_rate(bit gaps);
    int groups_sent = 22;
    int phase;
    env.watchdog = 16000;
    env.write_table(format_table(gaps ? 0 : 1));
    repeat (20) @(posedge vif.clk);
    env.check_latency = 1;
    env.check_framing = !gaps;
    env.ready_low = 0;
    phase = $urandom_range(79, 0);
    $display("%s: line-rate pattern from cycle %0d of 80", name, phase);
    env.src.pattern(GAP_LINE, gaps ? 85 : 100, phase);
    push_groups(1, SYMS_RANDOM, 1);
    for (int g = 1; g < groups_sent; g++) push_groups(1, SYMS_RANDOM, g % 2);
    env.wait_sent();
    env.check_all();
    $display("%s: %0d beats in %0d cycles, s_axis_sym_tready low in %0d cycles, LAT_DM %0d", name,
             env.beats_in, env.in_last - env.in_first + 1, env.ready_low, env.lat_dm);
    $display("%s: frames take up to %0d cycles from beat 0 to beat 127", name,
             env.frame_cycles_max);
    if (env.ready_low != 0)
      $fatal(1, "%s: s_axis_sym_tready fell in %0d cycles at the line rate", name, env.ready_low);
    if (env.frames_out < 64) $fatal(1, "%s: %0d frames out, expected 66", name, env.frames_out);
    finish(groups_sent);
  endtask

  // A beat offered in every cycle is taken at two in three cycles on average, and none lost
  task test_full_rate();
    int     groups_sent = 12;
    longint span;
    env.watchdog = 12000;
    env.write_table(format_table(2));
    repeat (20) @(posedge vif.clk);
    push_groups(groups_sent, SYMS_RANDOM, 1);
    env.wait_sent();
    span = env.in_last - env.in_first;
    $display("%s: %0d beats taken in %0d cycles, %0d per 384", name, env.beats_in, span + 1,
             (384 * (env.beats_in - 1)) / span);
    if (256 * span > 384 * (env.beats_in - 1) + 384)
      $fatal(1, "%s: %0d beats in %0d cycles, below 256 in 384", name, env.beats_in, span + 1);
    finish(groups_sent);
  endtask

  // Every register: reset values, fields, strobes, trimming, read-only writes, unmapped offsets
  task test_regs();
    bit [31:0]   data;
    bit [11:0]   offsets[$];
    mgw_dm_table table_in;
    env.watchdog = 20000;

    // Reset values
    env.expect_reg(REG_ID, 32'h4D47444D, "DM_ID");
    env.expect_reg(REG_BUILD, {16'h0002, 15'd0, hard}, "DM_BUILD");
    for (int offset = 'h008; offset <= 'h1FC; offset += 4)
      if (env.mapped(12'(offset))) env.expect_reg(12'(offset), 32'd0, "reset value");

    // Read-only registers ignore writes
    env.reg_write(REG_ID, 32'hFFFFFFFF);
    env.reg_write(REG_BUILD, 32'hFFFFFFFF);
    env.reg_write(REG_CNT + 12'h8, 32'hFFFFFFFF);
    env.expect_reg(REG_ID, 32'h4D47444D, "DM_ID after a write");
    env.expect_reg(REG_BUILD, {16'h0002, 15'd0, hard}, "DM_BUILD after a write");
    env.expect_reg(REG_SNAPSHOT, 0, "DM_SNAPSHOT");

    // Every magnitude value trimmed to its three leading ones
    env.reg_write(REG_MAG, 32'h3F3F3F3F);
    env.expect_reg(REG_MAG, 32'h38383838, "DM_MAG after a write of 0x3F");
    for (int value = 0; value < 64; value++) begin
      bit [11:0] offset = REG_MAG + 12'(4 * (value % 8));
      bit [7:0]  kept = 8'(mgw_dm_dpi_keep_ones(value));
      env.reg_write(offset, {4{2'b11, 6'(value)}});
      env.expect_reg(offset, {4{kept}}, $sformatf("DM_MAG after a write of %0d", value));
    end

    // Fields, every byte strobe and the upper bits of the point and control words
    for (int i = 0; i < 64; i++) env.reg_write(REG_POINT + 12'(4 * i), $urandom);
    for (int i = 0; i < 64; i++) env.reg_write(REG_POINT + 12'(4 * i), $urandom, 4'($urandom));
    env.reg_write(REG_CTRL, 32'hFFFFFFF7);
    env.reg_write(REG_CTRL, 32'h00000009, 4'b1110);
    env.reg_write(REG_IRQ_ENABLE, 32'hFFFFFFFF);
    env.reg_write(REG_IRQ_ENABLE, 32'h00000000, 4'b1110);
    for (int offset = 'h000; offset <= 'h1FC; offset += 4) env.reg_read(12'(offset), data);

    // Commit bits need byte lane 0
    env.reg_write(REG_COMMIT, 32'h3, 4'b1110);
    env.reg_write(REG_SNAPSHOT, 32'h1, 4'b1110);
    env.expect_reg(REG_COMMIT, 32'd0, "DM_COMMIT after a write without lane 0");
    env.reg_write(REG_COMMIT, 32'h2);
    env.expect_reg(REG_COMMIT, 32'd3, "DM_COMMIT after a system commit request");

    // Unmapped and misaligned offsets
    offsets = '{12'h001, 12'h002, 12'h003, 12'h01C, 12'h060, 12'h064, 12'h0FC, 12'h101,
                12'h200, 12'h7FC, 12'hFFC, 12'h800};
    foreach (offsets[i]) begin
      env.reg_write(offsets[i], 32'hFFFFFFFF);
      if (!env.apb.last_error) $fatal(1, "%s: write to 0x%03h without pslverr", name, offsets[i]);
      env.reg_read(offsets[i], data);
      if (!env.apb.last_error || data !== 0)
        $fatal(1, "%s: read of 0x%03h gave 0x%08h, pslverr %b", name, offsets[i], data,
               env.apb.last_error);
    end
    for (int offset = 'h000; offset <= 'h1FC; offset += 4) begin
      if (!env.mapped(12'(offset))) continue;
      env.reg_read(12'(offset), data);
      if (env.apb.last_error) $fatal(1, "%s: pslverr on mapped offset 0x%03h", name, offset);
    end

    // A random table read back whole
    table_in = format_table(2);
    env.write_table(table_in, mgw_dm_env::COMMIT_NONE);
    for (int d = 0; d < 4; d++)
      for (int h = 0; h < 2; h++)
        env.expect_reg(REG_MAG + 12'(8 * d + 4 * h), table_in.mag_word(d, h), "DM_MAG");
    for (int i = 0; i < 64; i++) env.expect_reg(REG_POINT + 12'(4 * i), table_in.point_word(i), "DM_POINT");
    env.expect_reg(REG_CTRL, table_in.ctrl_word(), "DM_CTRL");
  endtask

  // Interrupt sources, enables and clearing
  task test_irq();
    env.watchdog = 20000;
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.wait_quiet();
    expect_irq_bit(IRQ_DISCARD, 1);
    if (vif.irq !== 1'b0) $fatal(1, "%s: irq high with every source disabled", name);
    env.reg_write(REG_IRQ_ENABLE, 32'h02);
    repeat (3) @(posedge vif.clk);
    if (vif.irq !== 1'b1) $fatal(1, "%s: irq low with the discard bit set and enabled", name);
    env.reg_write(REG_IRQ_STATUS, 32'h02);
    repeat (3) @(posedge vif.clk);
    if (vif.irq !== 1'b0) $fatal(1, "%s: irq high after the discard bit was cleared", name);
    expect_irq_bit(IRQ_DISCARD, 0);
    env.reg_write(REG_IRQ_ENABLE, 32'h1F);
    env.write_table(format_table(2));
    push_beats(40, SYMS_RANDOM, 1);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    expect_irq_bit(IRQ_COMMIT, 1);
    expect_irq_bit(IRQ_RESYNC, 1);
    env.reg_write(REG_IRQ_STATUS, 32'h11);
    env.wait_quiet();
    expect_irq_bit(IRQ_COMMIT, 0);
    expect_irq_bit(IRQ_RESYNC, 0);
    expect_irq_bit(IRQ_CNT_SAT, 0);
  endtask
  // Counters placed near 2^48-1 saturate, hold, and raise interrupt bit 3 once each
  task test_counter_saturation();
    longint unsigned placed[4];
    longint unsigned values[4];
    mgw_dm_table     table_in = new();
    env.watchdog = 30000;
    placed = '{COUNT_MAX - 2, COUNT_MAX - 1, COUNT_MAX - 1, COUNT_MAX - 700};
    env.place_counters(placed);
    env.wait_quiet();
    env.read_counters(values);
    for (int i = 0; i < 4; i++)
      if (values[i] != placed[i])
        $fatal(1, "%s: counter %0d reads 0x%012h after placing 0x%012h", name, i, values[i],
               placed[i]);
    env.reg_write(REG_IRQ_ENABLE, 32'h08);
    expect_irq_bit(IRQ_CNT_SAT, 0);
    $display("%s: counters placed 2, 1, 1 and 700 below 2^48-1", name);

    // Discard a group before any table, which saturates DISCARDED
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    expect_counter(CNT_DISCARDED, COUNT_MAX, "DISCARDED at its limit");
    expect_irq_bit(IRQ_CNT_SAT, 1);
    if (vif.irq !== 1'b1) $fatal(1, "%s: irq low with bit 3 set and enabled", name);
    env.reg_write(REG_IRQ_STATUS, 32'h08);
    env.wait_quiet();
    expect_irq_bit(IRQ_CNT_SAT, 0);

    // Discard another, which leaves DISCARDED and bit 3 as they are
    push_groups(1, SYMS_RANDOM, 0);
    env.wait_sent();
    env.check_all();
    expect_counter(CNT_DISCARDED, COUNT_MAX, "DISCARDED held at its limit");
    expect_irq_bit(IRQ_CNT_SAT, 0);
    if (vif.irq !== 1'b0) $fatal(1, "%s: irq high after a held counter counted again", name);
    $display("%s: DISCARDED saturated and held, bit 3 set once", name);

    // Demap three groups at shift 0, which saturate GROUPS and SAT_LLRS
    for (int d = 0; d < 4; d++)
      for (int j = 0; j < 8; j++) table_in.mag[d][j] = 6'(mgw_dm_dpi_keep_ones($urandom_range(63, 8)));
    foreach (table_in.point[i]) table_in.point[i] = 16'($urandom);
    table_in.shift = 0;
    env.write_table(table_in);
    push_groups(3, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    expect_counter(CNT_GROUPS, COUNT_MAX, "GROUPS at its limit");
    expect_counter(CNT_SAT_LLRS, hard ? placed[CNT_SAT_LLRS] : COUNT_MAX, "SAT_LLRS");
    expect_irq_bit(IRQ_CNT_SAT, 1);
    env.reg_write(REG_IRQ_STATUS, 32'h08);
    env.wait_quiet();
    expect_irq_bit(IRQ_CNT_SAT, 0);
    $display("%s: GROUPS%s saturated", name, hard ? "" : " and SAT_LLRS");

    // Resynchronise twice, which saturates RESYNCS at the first
    push_beats(60, SYMS_RANDOM, 1);
    push_beats(30, SYMS_RANDOM, 1);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    expect_counter(CNT_RESYNCS, COUNT_MAX, "RESYNCS at its limit");
    expect_irq_bit(IRQ_CNT_SAT, 1);
    env.reg_write(REG_IRQ_STATUS, 32'h08);

    // Count on every saturated counter, which must not raise bit 3 again
    push_beats(40, SYMS_RANDOM, 1);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    env.read_counters(values);
    for (int i = 0; i < 4; i++)
      if (values[i] != (hard && i == CNT_SAT_LLRS ? placed[i] : COUNT_MAX))
        $fatal(1, "%s: counter %0d reads 0x%012h at the end", name, i, values[i]);
    expect_irq_bit(IRQ_CNT_SAT, 0);
    if (env.counters_saturated != (hard ? 3 : 4))
      $fatal(1, "%s: the model saw %0d counters saturate", name, env.counters_saturated);
    $display("%s: every counter held at 2^48-1, bit 3 raised %0d times", name,
             env.counters_saturated);
  endtask

  // DM_POINT writes without byte lane 1 keep bits 15:8, read back and demap as merged
  task test_point_strobes();
    bit [3:0] strobes[7] = '{4'b0001, 4'b1101, 4'b0101, 4'b1001, 4'b1100, 4'b0100, 4'b1000};
    int       written = 0;
    env.watchdog = 15000;
    for (int g = 0; g < 3; g++) begin
      mgw_dm_table table_in = format_table(2);
      env.write_table(table_in, mgw_dm_env::COMMIT_NONE);
      for (int i = 0; i < 64; i++) begin
        bit [3:0]  strobe = strobes[$urandom_range(6, 0)];
        bit [31:0] data = $urandom;
        env.reg_write(REG_POINT + 12'(4 * i), data, strobe);
        written++;
        if (env.shadow.point[i][15:8] !== table_in.point[i][15:8])
          $fatal(1, "%s: the model changed bits 15:8 of entry %0d", name, i);
        env.expect_reg(REG_POINT + 12'(4 * i), {16'd0, table_in.point[i][15:8],
                       strobe[0] ? data[7:0] : table_in.point[i][7:0]},
                       $sformatf("DM_POINT(%0d) after a write with pstrb %b", i, strobe));
      end
      env.commit();
      push_groups(1, g == 1 ? SYMS_SMALL : SYMS_RANDOM, 1);
      env.wait_sent();
    end
    $display("%s: %0d entries written without byte lane 1", name, written);
    finish(3);
  endtask

  // Group starts and resyncs taken while the LLR output is held, so the symbol units stand still
  task test_stalled_starts();
    int lengths[$];
    int rounds = 32;
    env.watchdog = 100000;
    env.write_table(format_table(2));
    for (int r = 0; r < rounds; r++) lengths.push_back(r % 2 ? $urandom_range(250, 20) : GROUP_BEATS);

    // Stop the source two beats before each start and let the input buffer drain, then hold
    // the output and let the last beats and the start into the buffer
    fork
      begin
        int served = -1;
        forever begin
          @(posedge vif.clk);
          if (env.group == null || env.group.serial == served || env.group.serial >= rounds) continue;
          if (env.next_beat == lengths[env.group.serial] - 2) begin
            served = env.group.serial;
            env.src.hold = 1;
            repeat (6) @(posedge vif.clk);
            env.sink.hold = 1;
            for (int wait_cycles = 0; wait_cycles < 40 && !vif.llr_tvalid; wait_cycles++)
              @(posedge vif.clk);

            // Let the start in from the first cycle of the stall on, and end the stall at
            // random, sometimes in the cycle the start is taken
            repeat ($urandom_range(4, 0)) @(posedge vif.clk);
            env.src.hold = 0;
            if (served % 3 == 2) begin
              while (env.group.serial == served) @(posedge vif.clk);
              repeat ($urandom_range(1, 0)) @(posedge vif.clk);
            end else repeat ($urandom_range(30, 1)) @(posedge vif.clk);
            env.sink.hold = 0;
          end
        end
      end
    join_none
    for (int r = 0; r < rounds; r++) push_beats(lengths[r], SYMS_RANDOM, r % 4 != 1);
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    $display("%s: %0d group starts and %0d resyncs taken with the output held", name,
             env.stalled_starts, env.stalled_resyncs);
    if (env.stalled_starts < rounds / 4 || env.stalled_resyncs < rounds / 4)
      $fatal(1, "%s: only %0d group starts and %0d resyncs met a held output", name,
             env.stalled_starts, env.stalled_resyncs);
    if (env.resyncs != rounds / 2) $fatal(1, "%s: %0d resyncs, sent %0d", name, env.resyncs, rounds / 2);
    expect_counter(CNT_RESYNCS, rounds / 2, "RESYNCS");
  endtask

  // Resyncs in quick succession, so that a new one comes while the output is in a cut frame
  task test_resync_cut_frame();
    int rounds = 40;
    int segments = 0;
    env.watchdog = 80000;
    env.write_table(format_table(2));
    push_groups(1, SYMS_RANDOM, 1);
    for (int r = 0; r < rounds; r++) begin
      if (r == rounds / 2) begin
        env.wait_sent();
        env.sink.mode = SINK_RANDOM;
        env.sink.ready_percent = 60;
      end
      push_beats($urandom_range(250, 2), SYMS_RANDOM, 1);
      segments++;
      for (int k = $urandom_range(3, 1); k > 0; k--) begin
        push_beats($urandom_range(4, 1), SYMS_RANDOM, 1);
        segments++;
      end
    end
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_sent();
    env.check_all();
    $display("%s: %0d resyncs, %0d of them while the output was inside a cut frame", name,
             env.resyncs, env.resyncs_in_cut_frame);
    if (env.resyncs_in_cut_frame < 4)
      $fatal(1, "%s: only %0d resyncs came inside a cut frame", name, env.resyncs_in_cut_frame);
    if (env.resyncs != segments)
      $fatal(1, "%s: %0d resyncs seen, %0d marked beats sent inside groups", name, env.resyncs,
             segments);
    expect_counter(CNT_RESYNCS, segments, "RESYNCS");
  endtask
  // A group start at the edge that first samples presetn low sees the table as it stood, so its
  // group is demapped whole, and the next group is discarded
  task test_presetn_group_edge();
    env.watchdog = 15000;
    env.write_table(format_table(2));
    push_groups(1, SYMS_RANDOM, 1);
    env.wait_quiet();

    // Accept a marked beat one edge before the edge that first samples presetn low, so that its
    // group starts at that edge
    env.src.drive = 0;
    repeat (4) @(posedge vif.clk);
    vif.sym_tvalid <= 1'b1;
    vif.sym_tuser  <= 1'b1;
    vif.sym_tdata  <= beat(SYMS_RANDOM);
    @(posedge vif.clk);
    vif.presetn    <= 1'b0;
    vif.sym_tvalid <= 1'b0;
    vif.sym_tuser  <= 1'b0;
    repeat (3) @(posedge vif.clk);
    vif.presetn <= 1'b1;
    env.src.drive = 1;
    @(posedge vif.clk);
    if (env.last_group_start != env.presetn_first_low || env.presetn_edge_starts != 1)
      $fatal(1, "%s: group start at cycle %0d, presetn first low at %0d", name,
             env.last_group_start, env.presetn_first_low);
    push_beats(GROUP_BEATS - 1, SYMS_RANDOM, 0);
    push_groups(1, SYMS_RANDOM, 0);
    env.wait_sent();
    env.check_all();
    if (env.groups != 2 || env.discarded != 1 || env.frames_out != 6)
      $fatal(1, "%s: %0d groups demapped, %0d discarded, %0d frames out, expected 2, 1 and 6",
             name, env.groups, env.discarded, env.frames_out);
  endtask
  // Queue beats of random symbols and enter them in the plan, the first marked if asked
  function void plan_beats(mgw_dm_sync_plan plan, int count, bit mark);
    for (int k = 0; k < count; k++) begin
      env.push_beat(beat(SYMS_RANDOM), mark && k == 0);
      plan.take(mark && k == 0);
    end
  endfunction

  function string list_text(int values[$]);
    string text = "";
    foreach (values[i]) text = {text, i > 0 ? ", " : "", $sformatf("%0d", values[i])};
    return text;
  endfunction

  // Compare counters, frames, DM_COMMIT and interrupt bits with the plan, then clear the bits
  task plan_check(mgw_dm_sync_plan plan, string step);
    longint unsigned values[4];
    bit [31:0]       status;
    env.wait_sent();
    env.check_all();
    env.read_counters(values);
    $display("%s: %s, GROUPS %0d RESYNCS %0d DISCARDED %0d, %0d frames out (%0d to %0d planned)",
             name, step, values[CNT_GROUPS], values[CNT_RESYNCS], values[CNT_DISCARDED],
             env.frames_out, plan.frames_min, plan.frames_max);
    if (values[CNT_GROUPS] != plan.groups || values[CNT_RESYNCS] != plan.resyncs ||
        values[CNT_DISCARDED] != plan.discarded)
      $fatal(1, "%s: %s, GROUPS, RESYNCS and DISCARDED read %0d, %0d and %0d, planned %0d, %0d, %0d",
             name, step, values[CNT_GROUPS], values[CNT_RESYNCS], values[CNT_DISCARDED],
             plan.groups, plan.resyncs, plan.discarded);
    if (env.groups != plan.groups_total || env.discarded != plan.discarded_total ||
        env.resyncs != plan.resyncs_total)
      $fatal(1, "%s: %s, monitor saw %0d demapped, %0d discarded, %0d resyncs, planned %0d, %0d, %0d",
             name, step, env.groups, env.discarded, env.resyncs, plan.groups_total,
             plan.discarded_total, plan.resyncs_total);
    if (env.frames_out < plan.frames_min || env.frames_out > plan.frames_max)
      $fatal(1, "%s: %s, %0d frames out, planned %0d to %0d", name, step, env.frames_out,
             plan.frames_min, plan.frames_max);
    env.expect_reg(REG_COMMIT, {29'd0, plan.valid, 1'b0, plan.pending}, step);
    env.reg_read(REG_IRQ_STATUS, status);
    if ((status[4:0] & 5'h13) != (plan.irq & 5'h13))
      $fatal(1, "%s: %s, DM_IRQ_STATUS reads 0x%02h, planned 0x%02h in bits 4, 1 and 0", name, step,
             status[4:0], plan.irq);
    env.reg_write(REG_IRQ_STATUS, 32'h13);
    plan.irq = 0;
  endtask

  // Resyncs while no table is valid, before the first commit and after presetn, and resyncs
  // around the commits that end each stretch
  task test_resync_no_table();
    mgw_dm_sync_plan plan = new();
    int              cuts[$] = '{1, 2, 3, 85, 86, 87, 127, 128, 170, 171, 172, 254, 255};
    int              next_to_key[4] = '{87, 172, 88, 173};
    int              sent;
    int              serial;
    env.watchdog = 120000;
    env.src.pattern(GAP_LINE, 100, $urandom_range(79, 0));
    plan.lag = 30;

    // Send five beats ahead of the first mark, cut groups at several beats before any commit,
    // then mark the flywheel position and leave the next start unmarked
    cuts.shuffle();
    $display("%s: no table, cuts after %s beats", name, list_text(cuts));
    plan_beats(plan, 5, 0);
    foreach (cuts[i]) plan_beats(plan, cuts[i], 1);
    plan_beats(plan, GROUP_BEATS, 1);
    plan_beats(plan, GROUP_BEATS, 1);
    plan_beats(plan, GROUP_BEATS, 0);
    plan_beats(plan, 100, 0);
    plan_check(plan, "before the first commit");
    if (env.unsynced_beats != 5)
      $fatal(1, "%s: %0d beats before the first mark, sent 5", name, env.unsynced_beats);

    // Commit with the stream stopped in a discarded group, apply it at a resync and cut the new
    // group at its second beat
    env.write_table(format_table(2));
    plan.commit();
    env.expect_reg(REG_COMMIT, 32'd1, "commit pending with no table");
    plan_beats(plan, 1, 1);
    plan_beats(plan, GROUP_BEATS, 1);
    plan_beats(plan, GROUP_BEATS, 0);

    // Apply the next commit at a flywheel start, then resync at beats 1 and 2
    env.wait_sent();
    write_random_table();
    plan.commit();
    plan_beats(plan, 1, 0);
    plan_beats(plan, 2, 1);
    plan_beats(plan, 3, 1);

    // Cut demapped groups at the same beats, every other one with the output drained first
    cuts.shuffle();
    $display("%s: table valid, cuts after %s beats", name, list_text(cuts));
    foreach (cuts[i]) begin
      plan_beats(plan, cuts[i], 1);
      if (i % 2) begin
        env.wait_quiet();
        plan.lag = 0;
      end else plan.lag = 30;
    end
    plan.lag = 30;
    plan_beats(plan, GROUP_BEATS, 1);
    plan_beats(plan, GROUP_BEATS, 0);
    plan_check(plan, "after the first commits");

    // Pulse presetn in a demapped group, which keeps its table until a resync starts a group
    // with none
    plan_beats(plan, 120, 1);
    env.wait_sent();
    env.pulse_presetn(3);
    plan.regs_reset();
    repeat (4) @(posedge vif.clk);
    plan_beats(plan, 30, 0);
    cuts.shuffle();
    $display("%s: presetn, then cuts after 150 and %s beats", name, list_text(cuts));
    foreach (cuts[i]) plan_beats(plan, cuts[i], 1);
    plan_beats(plan, GROUP_BEATS, 1);
    plan_beats(plan, GROUP_BEATS, 0);
    plan_beats(plan, 60, 0);
    plan_check(plan, "after presetn");

    // Commit, pulse presetn, then resync into a group with no table. The cut group either holds
    // an LLR beat on the output, or has words waiting in the input buffer behind a held output,
    // or took the beat that completes the first word of frame 1 or 2 one or two beats before
    for (int r = 0; r < 12; r++) begin
      int kind = r % 3;
      int position = kind == 2 ? next_to_key[(r / 3) % 4] : $urandom_range(240, 20);
      int stalled = env.stalled_resyncs;
      int resyncs_before;
      env.wait_sent();
      env.write_table(format_table(r % 3));
      plan.commit();
      case (kind)
        0: begin
          plan_beats(plan, position - 2, 1);
          env.wait_quiet();
          env.pulse_presetn(2);
          plan.regs_reset();
          env.sink.hold = 1;
          repeat (4) @(posedge vif.clk);
          plan_beats(plan, 2, 0);
          for (int t = 0; t < 80 && vif.llr_tvalid !== 1'b1; t++) @(posedge vif.clk);
          resyncs_before = env.resyncs;
          plan.lag = 2;
          plan_beats(plan, 40, 1);
          for (int t = 0; t < 80 && env.resyncs == resyncs_before; t++) @(posedge vif.clk);
          repeat ($urandom_range(12, 1)) @(posedge vif.clk);
          env.sink.hold = 0;
          if (env.stalled_resyncs == stalled)
            $fatal(1, "%s: the resync after %0d beats was not taken while the output held a beat",
                   name, position);
        end
        1: begin
          plan_beats(plan, position - 12, 1);
          env.wait_sent();
          env.pulse_presetn(2);
          plan.regs_reset();
          env.sink.hold = 1;
          plan.lag = 40;
          plan_beats(plan, 12, 0);
          plan_beats(plan, 40, 1);
          repeat ($urandom_range(60, 10)) @(posedge vif.clk);
          env.sink.hold = 0;
        end
        default: begin
          plan_beats(plan, 30, 1);
          env.wait_sent();
          env.pulse_presetn(2);
          plan.regs_reset();
          env.src.pattern(r % 2 ? GAP_NONE : GAP_LINE, 100, $urandom_range(79, 0));
          plan.lag = 30;
          plan_beats(plan, position - 30, 0);
          plan_beats(plan, 40, 1);
          env.wait_sent();
          env.src.pattern(GAP_LINE, 100, $urandom_range(79, 0));
        end
      endcase
      $display("%s: resync after %0d beats, %s", name, position,
               kind == 0 ? "output holding a beat" :
               (kind == 1 ? "words waiting behind the held output" : "next to a frame's first word"));
    end
    plan.lag = 30;
    plan_check(plan, "after resyncs with the output held");

    // Add random gaps and backpressure, write the commit while a discarded group streams in, and
    // cut the group that applies it at its second beat
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_percent = 60;
    env.src.pattern(GAP_RANDOM, 70);
    plan.lag = GROUP_BEATS;
    cuts.shuffle();
    for (int i = 0; i < 5; i++) plan_beats(plan, cuts[i], 1);
    env.wait_sent();
    sent = env.beats_in;
    plan_beats(plan, 250, 1);
    while (env.beats_in < sent + 4) @(posedge vif.clk);
    serial = env.group.serial;
    env.write_table(format_table(1));
    if (env.group.serial != serial)
      $fatal(1, "%s: the group streamed out before the commit was written", name);
    plan.commit();
    plan_beats(plan, 1, 1);
    plan_beats(plan, 2, 1);
    cuts.shuffle();
    $display("%s: backpressure, cuts after %s beats", name, list_text(cuts));
    foreach (cuts[i]) plan_beats(plan, cuts[i], 1);
    plan_beats(plan, GROUP_BEATS, 1);
    plan_beats(plan, GROUP_BEATS, 0);
    plan_check(plan, "with backpressure");

    $display("%s: %0d resyncs, %0d into a group with no table, %0d cutting a demapped group", name,
             plan.resyncs_total, plan.resyncs_discarded, plan.cuts_demapped);

    // Require cuts with the output ready, where beats leave in the cycles of the resync and
    // beats whose symbols were all accepted are discarded
    $display("%s: %0d cuts timed, %0d LLR beats left in the cycles of their resync, %0d discarded",
             name, env.cut_checks, env.cut_beats_late, env.cut_beats_discarded);
    if (env.cut_checks < 6 || env.cut_beats_late == 0 || env.cut_beats_discarded == 0)
      $fatal(1, "%s: the cuts did not test the beats in flight both ways", name);
    $display("%s: %0d groups demapped and %0d discarded, %0d frames out", name, plan.groups_total,
             plan.discarded_total, env.frames_out);
  endtask
endclass
