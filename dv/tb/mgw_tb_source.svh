// LLR stream source

class mgw_source;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_frame         sent[$];
  int               beats_sent = 0;

  function new(virtual mgw_tb_if vif, bit hard);
    this.vif  = vif;
    this.hard = hard;
  endfunction

  function void idle();
    vif.llr_tvalid <= 1'b0;
    vif.llr_tuser  <= 1'b0;
    vif.llr_tlast  <= 1'b0;
  endfunction

  // Drive one beat and hold it until taken
  task put_beat(mgw_frame frame, int beat);
    bit [3071:0] data = '0;
    for (int i = 0; i < 512; i++) begin
      byte value = frame.llr[beat*512+i];
      if (hard) data[i] = value < 0;
      else data[6*i+:6] = value[5:0];
    end
    vif.llr_tvalid <= 1'b1;
    vif.llr_tdata  <= data;
    vif.llr_tuser  <= (beat == 0 && frame.with_sof);
    vif.llr_tlast  <= (beat == frame.tlast_beat);
    do @(posedge vif.clk); while (!(vif.llr_tready && vif.rst_n));
    beats_sent++;
    if (beat == 0 && frame.with_sof) sent.push_back(frame);
  endtask

  task send(mgw_frame frame);
    if (frame.gap_before > 0) begin
      idle();
      repeat (frame.gap_before) @(posedge vif.clk);
    end
    for (int beat = 0; beat < frame.beats; beat++) begin
      put_beat(frame, beat);
      if (beat < frame.beats - 1 && frame.idle_after[beat] > 0) begin
        idle();
        repeat (frame.idle_after[beat]) @(posedge vif.clk);
      end
    end
    idle();
  endtask
endclass
