// Symbol source and LLR sink

typedef enum {
  GAP_NONE,
  GAP_LINE,
  GAP_RANDOM
} mgw_dm_gap_e;

typedef enum {
  SINK_READY,
  SINK_RANDOM,
  SINK_BURSTS
} mgw_dm_sink_e;

class mgw_dm_sym_beat;
  bit [4095:0] data;
  bit          mark;
endclass

class mgw_dm_source;
  virtual mgw_dm_tb_if vif;
  mgw_dm_sym_beat      queue[$];
  mgw_dm_gap_e         gap = GAP_NONE;
  int                  offer_percent = 100;
  bit                  hold = 0;
  bit                  drive = 1;
  longint              t = 0;
  bit                  busy = 0;
  int                  beats_taken = 0;

  function new(virtual mgw_dm_tb_if vif);
    this.vif = vif;
  endfunction

  function void push(bit [4095:0] data, bit mark);
    mgw_dm_sym_beat beat = new();
    beat.data = data;
    beat.mark = mark;
    queue.push_back(beat);
  endfunction

  // Set the pattern, counting its cycles from the next one, which is pattern cycle phase
  function void pattern(mgw_dm_gap_e gap, int offer_percent = 100, int phase = 0);
    this.gap           = gap;
    this.offer_percent = offer_percent;
    t                  = phase;
  endfunction

  // Offer a beat in pattern cycle t, line rate being 49 beats in 80 cycles
  function bit slot(longint cycle);
    bit offer = 1;
    if (gap == GAP_LINE) offer = (49 * (cycle + 1)) / 80 > (49 * cycle) / 80;
    if (offer && offer_percent < 100) offer = $urandom_range(99, 0) < offer_percent;
    return offer;
  endfunction

  task run();
    forever begin
      if (!busy && drive) begin
        if (slot(t) && !hold && queue.size() > 0) begin
          mgw_dm_sym_beat beat = queue.pop_front();
          vif.sym_tvalid <= 1'b1;
          vif.sym_tdata  <= beat.data;
          vif.sym_tuser  <= beat.mark;
          busy = 1;
        end else begin
          vif.sym_tvalid <= 1'b0;
          vif.sym_tuser  <= 1'b0;
        end
      end
      @(posedge vif.clk);
      t++;
      if (busy && vif.sym_tvalid && vif.sym_tready) begin
        busy = 0;
        beats_taken++;
      end
    end
  endtask

  function bit empty();
    return queue.size() == 0 && !busy;
  endfunction

  task wait_empty();
    while (!empty()) @(posedge vif.clk);
  endtask
endclass

class mgw_dm_sink;
  virtual mgw_dm_tb_if vif;
  mgw_dm_sink_e        mode = SINK_READY;
  int                  ready_percent = 70;
  int                  burst_max = 40;
  bit                  hold = 0;
  int                  stall_left = 0;

  function new(virtual mgw_dm_tb_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      bit ready;
      case (mode)
        SINK_READY:  ready = 1'b1;
        SINK_RANDOM: ready = $urandom_range(99, 0) < ready_percent;
        default: begin
          if (stall_left > 0) stall_left--;
          else if ($urandom_range(99, 0) < 3) stall_left = $urandom_range(burst_max, 1);
          ready = stall_left == 0;
        end
      endcase
      vif.llr_tready <= ready && !hold;
      @(posedge vif.clk);
    end
  endtask
endclass
