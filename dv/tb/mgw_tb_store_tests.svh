// Frame store and egress top-level tests

class mgw_store_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
  endfunction

  // Tests of this class
  function bit holds(string name);
    return 0;
  endfunction

  task run(string name);
    case (name)
      default: $fatal(1, "tb: unknown test %s", name);
    endcase
  endtask
endclass
