// System tests of mgw_rx

typedef class mgw_dm_env;

class mgw_rx_tests;

  // Run one rx_ test, taken is low for a name that is not ours
  static task run(mgw_dm_env env, string name, output bit taken);
    taken = 1'b1;
    case (name)
      "rx_loop":               not_ready(name);
      "rx_sys_commit":         not_ready(name);
      "rx_commit_every_group": not_ready(name);
      "rx_regs":               not_ready(name);
      "rx_resets":             not_ready(name);
      "rx_line_rate":          not_ready(name);
      default:                 taken = 1'b0;
    endcase
  endtask

  static task not_ready(string name);
    $fatal(1, "%s: test body not written yet", name);
  endtask

endclass
