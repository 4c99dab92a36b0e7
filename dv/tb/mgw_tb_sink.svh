// Information stream sink

typedef enum {
  SINK_READY,
  SINK_RANDOM,
  SINK_BURSTS
} mgw_sink_mode_e;

class mgw_sink;
  virtual mgw_tb_if vif;
  mgw_sink_mode_e   mode = SINK_READY;
  int               ready_percent = 70;
  int               burst_max = 40;
  bit               hold = 0;
  int               stall_left = 0;

  // Take at most this many more beats, or any number while negative
  int               budget = -1;

  function new(virtual mgw_tb_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      bit ready;
      @(posedge vif.clk);
      case (mode)
        SINK_READY:  ready = 1'b1;
        SINK_RANDOM: ready = $urandom_range(99, 0) < ready_percent;
        default: begin
          if (stall_left > 0) stall_left--;
          else if ($urandom_range(99, 0) < 3) stall_left = $urandom_range(burst_max, 1);
          ready = stall_left == 0;
        end
      endcase
      if (budget > 0 && vif.info_tvalid && vif.info_tready) budget--;
      vif.info_tready <= ready && !hold && budget != 0;
    end
  endtask
endclass
