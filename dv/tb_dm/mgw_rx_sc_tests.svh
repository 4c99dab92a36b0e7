// System tests of mgw_rx in the staircase mode

class mgw_rx_sc_tests extends mgw_rx_tests;

  function new(virtual mgw_dm_tb_if vif, bit hard, string name);
    super.new(vif, hard, name);
  endfunction

  // Run one rx_sc_ test on the started environment, taken is low for a name that is not ours
  static task run_sc(mgw_dm_env env, string name, output bit taken);
    mgw_rx_sc_tests tests;
    taken = 1'b1;
    case (name)
      "rx_sc_line_rate", "rx_sc_commits": ;
      default: begin
        taken = 1'b0;
        return;
      end
    endcase
    tests = new(env.vif, env.hard, name);
    tests.env = env;
    tests.start();
    case (name)
      "rx_sc_line_rate": tests.test_line_rate_sc();
      default:           tests.test_commits_sc();
    endcase
    $display("%s: %s", name, tests.chk.summary());
    $display("%s: %s", name, tests.chk.block_summary());
  endtask

  // Write a table with the demapper's framing bit in the same DM_CTRL write
  // A pending commit may land between any two writes, so DM_CTRL never holds the shift without
  // the framing bit.
  task write_table_framing(int format, int seed, bit blocks);
    mgw_dm_dpi_format(RX_SLOT_WRITE, format, seed);
    apb.write_ok(13'h1008, mgw_dm_dpi_get_shift(RX_SLOT_WRITE) | (blocks << RX_DM_STAIR_BIT));
    for (int d = 0; d < 4; d++)
      for (int h = 0; h < 2; h++) begin
        bit [31:0] word = 0;
        for (int k = 0; k < 4; k++) word[8*k+:6] = mgw_dm_dpi_get_mag(RX_SLOT_WRITE, d, 4 * h + k);
        apb.write_ok(13'h1040 + 13'(8 * d + 4 * h), word);
      end
    for (int i = 0; i < 64; i++)
      apb.write_ok(13'h1100 + 13'(4 * i), mgw_dm_dpi_get_point(RX_SLOT_WRITE, i));
  endtask

  function mgw_rx_dec_cfg stair_cfg(bit random_fields);
    mgw_rx_dec_cfg cfg = new();
    if (random_fields) begin
      cfg.randomize_fields(0);
      if (cfg.iters > 4) cfg.iters = $urandom_range(4, 1);
      if (cfg.window > 4) cfg.window = $urandom_range(4, 0);
    end else begin
      cfg.iters = 4;
      cfg.early = 0;
    end
    cfg.stair = 1;
    return cfg;
  endfunction

  function mgw_rx_tx_plan block_plan(int format, int seed, int snr);
    mgw_rx_tx_plan result = plan(format, seed, snr);
    result.blocks = 1;
    return result;
  endfunction

  // Compare the decoder's counters over a run with the checker
  task check_counters_sc(longint unsigned start_counts[`MGW_COUNTERS]);
    longint unsigned after[`MGW_COUNTERS];
    longint unsigned expected[5];
    apb.read_counters(0, after);
    expected[0] = chk.blocks_pushed + chk.frames_checked - chk.blocks_checked + chk.decode_drops;
    expected[1] = chk.mode_drops + chk.set_drops + chk.blocks_flush_dropped;
    expected[2] = chk.decode_drops;
    expected[3] = chk.blocks_aborted + chk.frames_aborted;
    expected[4] = chk.frames_checked;
    $display("%s: decoder counters %s, chain breaks %0d, egress drops %0d", name,
             dec_counter_text(after), after[22] - start_counts[22], after[23] - start_counts[23]);
    for (int i = 0; i < 5; i++)
      if (after[i] - start_counts[i] != expected[i])
        $fatal(1, "%s: counter %0d rose by %0d, the checker expects %0d", name, i,
               after[i] - start_counts[i], expected[i]);
    if (after[22] - start_counts[22] != chk.chain_breaks || after[23] != start_counts[23])
      $fatal(1, "%s: CHAIN_BREAKS rose by %0d and DROP_EGRESS by %0d, the checker has %0d breaks",
             name, after[22] - start_counts[22], after[23] - start_counts[23], chk.chain_breaks);
  endtask

  // Blocks at the symbol line rate through the demapper, one chain from start to end
  task test_line_rate_sc();
    int              groups = 16;
    int              snr = snr_cdb[RX_FORMAT_8QAM][hard] + 150;
    mgw_rx_dec_cfg   cfg = stair_cfg(0);
    longint unsigned start_counts[`MGW_COUNTERS];
    longint unsigned dm[`MGW_COUNTERS];
    longint          start;
    set_watchdog(60000);
    chk.check_sent = 1;
    apb.write_ok(13'h0100, 32'd1);
    write_table_framing(RX_FORMAT_8QAM, 0, 1);
    write_dec(cfg);
    commit(2'b10);
    src.default_plan = block_plan(RX_FORMAT_8QAM, 0, snr);

    // Leave every third group unmarked, to start at the flywheel position
    for (int g = 2; g < groups; g += 3) begin
      src.plans[g] = block_plan(RX_FORMAT_8QAM, 0, snr);
      src.plans[g].mark = 0;
    end
    apb.read_counters(0, start_counts);
    fork
      src.encode_blocks(RX_SC_BLOCKS * groups);
    join_none
    while (src.coded_blocks.size() < 2 * RX_SC_BLOCKS) @(posedge vif.clk);
    src.pace = RX_PACE_LINE;
    start = chk.cyc;
    src.send(groups);
    $display("[%0d] %s: %0d groups in %0d cycles, ready low in %0d cycles, %0d beats left out",
             chk.cyc, name, groups, chk.cyc - start, src.sym_ready_low_count, src.pattern_misses);
    wait_out();
    apb.read_counters(1, dm);
    $display("%s: demapper counters groups %0d, resyncs %0d, discarded %0d", name, dm[0], dm[1],
             dm[2]);
    if (src.sym_ready_low_count != 0)
      $fatal(1, "%s: s_axis_sym_tready low in %0d cycles", name, src.sym_ready_low_count);
    if (src.pattern_misses != 0)
      $fatal(1, "%s: the source left out %0d beats of the pattern", name, src.pattern_misses);
    if (dm[0] != groups || dm[1] != 0 || dm[2] != 0)
      $fatal(1, "%s: demapper counted %0d groups, %0d resyncs, %0d discarded", name, dm[0], dm[1],
             dm[2]);
    if (chk.blocks_checked != RX_SC_BLOCKS * groups || chk.frames_clean != chk.blocks_checked)
      $fatal(1, "%s: %0d blocks checked, %0d equal to the source, expected %0d", name,
             chk.blocks_checked, chk.frames_clean, RX_SC_BLOCKS * groups);
    if (chk.chain_starts != 1 || chk.chain_breaks != 1 || chk.blocks_flush_dropped != 0)
      $fatal(1, "%s: %0d chain starts and %0d breaks, expected one chain", name, chk.chain_starts,
             chk.chain_breaks);
    if (chk.block_latency_exact != chk.blocks_checked)
      $fatal(1, "%s: %0d of %0d blocks left at LAT_S exactly", name, chk.block_latency_exact,
             chk.blocks_checked);
    check_counters_sc(start_counts);
  endtask

  // Commit tables and decoder settings at random times while blocks flow, then change the
  // decoder's mode and the demapper's framing each way with a system commit
  task test_commits_sc();
    int              groups = 12;
    bit              done = 0;
    int              requests = 0;
    mgw_rx_dec_cfg   cfg = stair_cfg(0);
    mgw_rx_dec_cfg   product = new();
    longint unsigned start_counts[`MGW_COUNTERS];
    set_watchdog(160000);
    apb.write_ok(13'h0100, 32'd1);
    write_table_framing(RX_FORMAT_8QAM, 0, 1);
    write_dec(cfg);
    commit(2'b10);
    src.default_plan = block_plan(RX_FORMAT_8QAM, 0, 1500);
    src.pace = RX_PACE_LINE;
    apb.read_counters(0, start_counts);

    // Encode the block groups, three product groups and three block groups
    for (int g = groups + 1; g < groups + 4; g++) src.plans[g] = plan(RX_FORMAT_8QAM, 0, 1500);
    fork
      begin
        src.encode_blocks(RX_SC_BLOCKS * (groups + 1));
        apb.write_ok(13'h0100, 32'd0);
        src.encode(9);
        apb.write_ok(13'h0100, 32'd1);
        src.encode_blocks(RX_SC_BLOCKS * 3);
      end
    join_none

    fork
      begin
        src.send(groups);
        done = 1;
      end
      while (!done) begin
        bit [1:0] request;
        bit       applied;
        int       format = $urandom_range(2, 0);
        int       iters = cfg.iters;
        repeat ($urandom_range(500, 0)) @(posedge vif.clk);
        if (done) break;

        // Change the iteration count so that the status word shows the commit
        cfg = stair_cfg(1);
        while (cfg.iters == iters) cfg.iters = $urandom_range(4, 1);
        request = $urandom_range(3, 0) == 0 ? 2'b01 : ($urandom_range(1, 0) ? 2'b10 : 2'b11);
        write_table_framing(format, $urandom, 1);
        write_dec(cfg);
        commit(request);
        requests++;
        $display("[%0d] %s: commit %0d (%s) with format %0d, %s", chk.cyc, name, requests,
                 request[1] ? "system" : "demapper only", format, cfg.text());
        wait_applied(4000, applied);
        if (!applied) begin
          if (!done) $fatal(1, "%s: commit %0d not applied while blocks flow", name, requests);
          break;
        end
      end
    join
    wait_out();
    $display("%s: %0d commits while blocks flowed, %0d blocks checked", name, requests,
             chk.blocks_checked);
    if (chk.blocks_checked != RX_SC_BLOCKS * groups)
      $fatal(1, "%s: %0d blocks checked from %0d groups", name, chk.blocks_checked, groups);
    if (chk.sys_commits_applied < 2)
      $fatal(1, "%s: only %0d system commits applied", name, chk.sys_commits_applied);

    // Change to the four-iteration mode and product framing from the next group on
    $display("[%0d] %s: system commit to product frames during the last block group", chk.cyc,
             name);
    fork
      src.send(1);
      begin
        while (src.started.size() < groups + 1) @(posedge vif.clk);
        write_table_framing(RX_FORMAT_8QAM, 0, 0);
        product.iters = 4;
        write_dec(product);
        commit(2'b10);
      end
    join

    // And back to blocks during the last product group
    fork
      src.send(3);
      begin
        while (src.started.size() < groups + 4) @(posedge vif.clk);
        $display("[%0d] %s: system commit back to blocks during the last product group", chk.cyc,
                 name);
        write_table_framing(RX_FORMAT_8QAM, 0, 1);
        write_dec(stair_cfg(0));
        commit(2'b10);
      end
    join
    src.send(3);
    wait_out();
    $display("%s: %0d mode drops predicted, %0d mode changes", name, chk.mode_drops,
             chk.mode_starts);
    if (chk.mode_starts < 2) $fatal(1, "%s: %0d mode changes", name, chk.mode_starts);
    check_counters_sc(start_counts);
  endtask
endclass
