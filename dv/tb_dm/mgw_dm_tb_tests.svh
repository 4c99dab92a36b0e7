// Demapper top-level tests

class mgw_dm_tests;
  virtual mgw_dm_tb_if vif;
  bit                  hard;
  bit                  rx;
  mgw_dm_env           env;
  string               name;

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
    end
    if (rx) $fatal(1, "%s: runs on mgw_demap alone (RX=0)", name);
    case (name)
      "dm_smoke": test_smoke();
      default: $fatal(1, "tb_dm: unknown test %s", name);
    endcase
    pass();
  endtask

  // Demap three groups of the ring-switched format, the first from the channel
  task test_smoke();
    mgw_dm_table table_used = new();
    env.watchdog = 4000;
    table_used.from_format(1, $urandom);
    $display("dm_smoke: ring-switched format, %s", table_used.text());
    env.write_table(table_used);
    for (int k = 0; k < GROUP_BEATS; k++)
      env.push_beat(env.channel_beat(3, 1600, 7, 128 * k), k == 0);
    env.push_group(0);
    env.push_group(1);
    env.wait_sent();
    env.check_all();
    if (env.groups != 3 || env.frames_out != 9)
      $fatal(1, "dm_smoke: %0d groups and %0d frames, expected 3 and 9", env.groups,
             env.frames_out);
  endtask
endclass
