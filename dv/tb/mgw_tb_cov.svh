// Test plan cover points

class mgw_coverage;
  int iters;
  int window;
  int early;
  int halves;
  bit stopped;
  bit uncorrectable;
  bit exact;
  int idle_inside;
  int phase;
  int framing_kind;
  int write_kind;
  bit write_later;

  covergroup frame_cg;
    cp_iters: coverpoint iters {bins n[] = {[1 : 4]};}
    cp_window: coverpoint window {bins l[] = {[0 : 4]};}
    cp_early: coverpoint early {bins on_off[] = {0, 1};}
    cp_halves: coverpoint halves {bins h[] = {[2 : 8]};}
    cp_stopped: coverpoint stopped;
    cp_uncorrectable: coverpoint uncorrectable;
    cp_exact: coverpoint exact;
    cfg_cross: cross cp_iters, cp_window, cp_early;
  endgroup

  covergroup frame6_cg;
    cp_iters: coverpoint iters {bins n[] = {[1 : 6]};}
    cp_window: coverpoint window {bins l[] = {[0 : 6]};}
    cp_early: coverpoint early {bins on_off[] = {0, 1};}
    cp_halves: coverpoint halves {bins h[] = {[2 : 12]};}
    cp_stopped: coverpoint stopped;
    cp_exact: coverpoint exact;
    cfg_cross: cross cp_iters, cp_window;
  endgroup

  covergroup ingress_cg;
    cp_idle: coverpoint idle_inside {bins idle[] = {[0 : `MGW_IDLE_MAX]};}
    cp_phase: coverpoint phase {bins p[] = {[0 : 15]};}
  endgroup

  covergroup framing_cg;
    cp_kind: coverpoint framing_kind {
      bins sof_inside_frame = {0};
      bins one_beat_frame = {1};
      bins early_tlast = {2};
      bins missing_tlast = {3};
      bins idle_exceeded = {4};
    }
  endgroup

  covergroup write6_cg;
    cp_register: coverpoint write_kind {
      bins ctrl = {0};
      bins scale = {1};
      bins weights = {2};
      bins thresh = {3};
      bins iter56 = {4};
    }
    cp_later: coverpoint write_later;
  endgroup

  function new();
    frame_cg   = new();
    frame6_cg  = new();
    ingress_cg = new();
    framing_cg = new();
    write6_cg  = new();
  endfunction

  function void sample_frame(mgw_cfg cfg, bit [31:0] status, bit latency_exact);
    iters         = cfg.iters;
    window        = cfg.window;
    early         = cfg.early;
    halves        = status[`MGW_STS_HALVES];
    stopped       = status[`MGW_STS_EARLY];
    uncorrectable = status[`MGW_STS_UNCORR];
    exact         = latency_exact;
    if (cfg.mode) frame6_cg.sample();
    else frame_cg.sample();
  endfunction

  function void sample_ingress(int idle, int slot_phase);
    idle_inside = idle;
    phase       = slot_phase;
    ingress_cg.sample();
  endfunction

  function void sample_framing(int kind);
    framing_kind = kind;
    framing_cg.sample();
  endfunction

  function void sample_write(int kind, bit later);
    write_kind  = kind;
    write_later = later;
    write6_cg.sample();
  endfunction

  function void report();
`ifndef VERILATOR
    $display("coverage: frames %0.1f%%, six-iteration frames %0.1f%%, ingress %0.1f%%, framing %0.1f%%, writes in flight %0.1f%%",
             frame_cg.get_inst_coverage(), frame6_cg.get_inst_coverage(),
             ingress_cg.get_inst_coverage(), framing_cg.get_inst_coverage(),
             write6_cg.get_inst_coverage());
`endif
  endfunction
endclass
