// Staircase-mode testbench

localparam int SC_COUNTERS = 24;
localparam int CNT_CHAIN_BREAKS = 22;
localparam int CNT_DROP_EGRESS = 23;
localparam int SC_BITS = 128 * 128;
localparam int SC_INFO_BITS = 128 * 111;

// Model result fields of a block
localparam int SC_RES_STATUS = 0;
localparam int SC_RES_SEQ = 1;
localparam int SC_RES_DECODES = 2;
localparam int SC_RES_FORCED = 7;
localparam int SC_RES_ONES = 8;
localparam int SC_RES_ZEROS = 9;
localparam int SC_RES_FAIL = 10;
localparam int SC_RES_VETO = 14;
localparam int SC_RES_ROW_CHECK = 18;
localparam int SC_RES_POSITION = 19;

typedef enum {
  MODE_FOUR,
  MODE_SIX,
  MODE_STAIR
} mgw_run_mode_e;

typedef enum {
  SC_FILL,
  SC_KEPT,
  SC_OUT,
  SC_ABORT,
  SC_DROP_FLUSH,
  SC_DROP_MODE,
  SC_DROP_EGRESS,
  SC_RESET
} mgw_sc_fate_e;

// Configuration with the staircase bit
class mgw_sc_cfg extends mgw_cfg;
  int stair = 0;

  function mgw_sc_cfg dup();
    dup        = new();
    dup.mode   = mode;
    dup.iters  = iters;
    dup.window = window;
    dup.early  = early;
    dup.scale  = scale;
    dup.w      = w;
    dup.t      = t;
    dup.stair  = stair;
  endfunction

  function mgw_run_mode_e run_mode();
    if (stair) return MODE_STAIR;
    return mode ? MODE_SIX : MODE_FOUR;
  endfunction

  function bit [31:0] ctrl_image();
    bit [31:0] word = ctrl_word();
    word[3] = stair[0];
    return word;
  endfunction

  // Apply a CTRL write with the clamps of its mode
  function void write_ctrl_word(bit [31:0] word);
    stair = word[3];
    if (stair) word[7] = 1'b0;
    write_ctrl(word);
  endfunction

  function string label();
    if (stair) return $sformatf("staircase %s", text());
    return text();
  endfunction
endclass

// One accepted start of frame and what became of it
class mgw_sc_item;
  int                   seq;
  int                   sof_index;
  longint               t0;
  mgw_run_mode_e        mode;
  mgw_sc_cfg            cfg;
  mgw_sc_fate_e         fate = SC_FILL;
  int                   number = -1;
  int                   beat = 0;
  int                   chain = -1;
  int                   position = -1;
  longint               t_last = -1;
  longint               t_step = -1;
  longint               t_copy = -1;
  longint               t_leave = -1;
  longint               t_beat28 = -1;
  longint               t_first = -1;
  byte                  llr[];
  byte                  info[];
  int                   res[24];
  bit                   finished = 0;
  bit            [31:0] status;

  function bit holds(longint t);
    case (fate)
      SC_FILL, SC_KEPT: return 1;
      SC_OUT, SC_ABORT, SC_DROP_EGRESS: return t_leave >= t;
      default: return 0;
    endcase
  endfunction

  function bit stair();
    return mode == MODE_STAIR;
  endfunction

  function string text();
    return $sformatf(
        "seq %0d (%s, block %0d, chain %0d:%0d, start of frame %0d) %s",
        seq,
        mode.name(),
        number,
        chain,
        position,
        t0,
        fate.name()
    );
  endfunction
endclass

// Scoreboard and timing model of the staircase mode, with product frames around it
class mgw_sc_env;
  virtual mgw_tb_if       vif;
  bit                     hard;
  mgw_source              src;
  mgw_sink                sink;
  mgw_apb                 apb;
  longint                 cyc = 0;
  longint                 watchdog = 100000;
  bit                     verbose = 0;

  // Track the register file
  mgw_sc_cfg              shadow = new();
  mgw_sc_cfg              active = new();
  bit                     pending = 0;
  bit               [5:0] irq_enable = 0;

  // Track the datapath
  mgw_sc_item             items[$];
  mgw_sc_item             filling;
  mgw_sc_item             out_q[$];
  mgw_sc_item             model_q[$];
  mgw_sc_item             by_slot[int];
  mgw_run_mode_e          running = MODE_FOUR;
  int                     seq_next = 0;
  int                     sof_count = 0;
  int                     number_next = 0;
  bit                     rst_prev = 0;
  longint                 reset_release = 0;
  longint                 last_in_beat = 0;
  longint                 last_out_beat = 0;
  bit                     ready_fell = 0;

  // Track the open chain and the flush
  mgw_sc_item             chain[$];
  longint                 steps[$];
  int                     chain_id = -1;
  bit                     chain_open = 0;
  longint                 last_start = 0;
  longint                 flush_x = -1;
  longint                 flush_end = -1;

  // Assemble output frames
  bit                     out_started = 0;
  int                     out_beat = 0;
  longint                 out_first = 0;
  longint                 prev_leave = -100000;
  byte                    out_info[];

  // Tally events since the baseline
  int                     completed = 0;
  int                     framing_errors = 0;
  int                     breaks = 0;
  int                     drops_flush = 0;
  int                     drops_mode = 0;
  int                     drops_egress = 0;
  int                     uncorrectable_out = 0;
  int drops_behind_drop = 0;
  longint                 sum[SC_COUNTERS];
  mgw_sc_item             results[$];
  int                     latency_min = 1 << 30;
  int                     latency_max = 0;
  int                     exact_count = 0;
  int                     behind_count = 0;
  longint unsigned        base[SC_COUNTERS];

  function new(virtual mgw_tb_if vif, bit hard);
    this.vif  = vif;
    this.hard = hard;
    src       = new(vif, hard);
    sink      = new(vif);
    apb       = new(vif);
    sum       = '{default: 0};
  endfunction

  function void fail(string text);
    $fatal(1, "[%0d] %s", cyc, text);
  endfunction

  function void note(string text);
    if (verbose) $display("[%0d] %s", cyc, text);
  endfunction

  // Follow the register file
  function void regs_reset();
    shadow     = new();
    active     = new();
    pending    = 0;
    irq_enable = 0;
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function void apb_step();
    bit [11:0] address = vif.paddr;
    bit [31:0] data = vif.pwdata;
    bit [ 3:0] strobe = vif.pstrb;
    if (!(vif.psel && vif.penable && vif.pready)) return;
    if (vif.pslverr) fail($sformatf("apb: pslverr at 0x%03h", address));

    // Check the registers whose value is fixed by the writes alone
    if (!vif.pwrite) begin
      bit [31:0] build = {16'h0003, 3'd0, 5'd16, 7'd0, hard};
      if (address == 12'h004 && vif.prdata !== build)
        fail($sformatf("apb: BUILD reads 0x%08h, expected 0x%08h", vif.prdata, build));
      if (address == 12'h008 && vif.prdata !== shadow.ctrl_image())
        fail($sformatf("apb: CTRL reads 0x%08h, expected 0x%08h", vif.prdata, shadow.ctrl_image()));
      return;
    end

    case (address)
      12'h008: shadow.write_ctrl_word(merge(shadow.ctrl_image(), data, strobe));
      12'h00C: shadow.write_scale(merge(shadow.scale_word(), data, strobe));
      12'h010: shadow.write_weights(merge(shadow.weights_word(), data, strobe));
      12'h014: shadow.write_thresh(merge(shadow.thresh_word(), data, strobe));
      12'h018: if (strobe[0] && data[0]) pending = 1;
      12'h01C: shadow.write_iter56(merge(shadow.iter56_word(), data, strobe));
      12'h034: irq_enable = 6'(merge({26'd0, irq_enable}, data, strobe));
      default: ;
    endcase
  endfunction

  function bit holds_any(longint t, mgw_sc_item except);
    foreach (items[i]) if (items[i] != except && items[i].holds(t)) return 1;
    return 0;
  endfunction

  function bit in_flush(longint t);
    return flush_x >= 0 && t >= flush_x && t < flush_end;
  endfunction

  // Take the model's finished blocks in chain order
  function void collect();
    byte info[SC_INFO_BITS];
    int res[24];
    while (mgw_sc_pop(
        info, res
    )) begin
      mgw_sc_item item;
      if (model_q.size() == 0) fail("model: finished a block that was never pushed");
      item = model_q.pop_front();
      if (res[SC_RES_SEQ] != item.seq)
        fail($sformatf("model: finished seq %0d, expected %s", res[SC_RES_SEQ], item.text()));
      item.info = new[SC_INFO_BITS];
      foreach (info[i]) item.info[i] = info[i];
      item.res      = res;
      item.finished = 1;
      sum[CNT_CORR_ONES] += res[SC_RES_ONES];
      sum[CNT_CORR_ZEROS] += res[SC_RES_ZEROS];
      for (int d = 0; d < 4; d++) begin
        sum[CNT_FAIL_ITER+d] += res[SC_RES_FAIL+d];
        sum[CNT_VETO_ITER+d] += res[SC_RES_VETO+d];
      end
      note($sformatf("model: %s status 0x%08h", item.text(), res[SC_RES_STATUS]));
    end
  endfunction

  // Break the open chain at X and lay out its flush
  function void break_chain(longint x, string reason);
    int     e = chain.size() - 1;
    longint first = steps[e] + `MGW_SC_STEP;
    if (x + `MGW_SC_FLUSH_LEAD > first) first = x + `MGW_SC_FLUSH_LEAD;
    for (int m = 0; m < `MGW_SC_FLUSH_STEPS; m++) steps.push_back(first + `MGW_SC_STEP * m);
    for (int p = e - 5 < 0 ? 0 : e - 5; p <= e; p++)
    chain[p].t_copy = steps[p+`MGW_SC_COPY_STEP] + `MGW_SC_COPY_OFS;
    flush_x    = x;
    flush_end  = steps[e+`MGW_SC_FLUSH_STEPS];
    chain_open = 0;
    breaks++;
    void'(mgw_sc_end_chain());
    collect();
    note($sformatf(
         "chain %0d breaks at %0d (%s) after %0d blocks, flush ends at %0d",
         chain_id,
         x,
         reason,
         e + 1,
         flush_end
         ));
  endfunction

  function void abort(mgw_sc_item item, string reason);
    item.fate    = SC_ABORT;
    item.t_leave = cyc;
    framing_errors++;
    if (item == filling) filling = null;
    note($sformatf("ingress: %s aborted (%s)", item.text(), reason));
    if (item.stair() && chain_open) break_chain(cyc, reason);
  endfunction

  function void store_beat(mgw_sc_item item);
    for (int i = 0; i < 512; i++) begin
      int index = item.beat * 512 + i;
      if (hard) item.llr[index] = vif.llr_tdata[i];
      else item.llr[index] = byte'($signed(vif.llr_tdata[6*i+:6]));
    end
  endfunction

  // Add a completed block to its chain and run its step in the model
  function void join_chain(mgw_sc_item item);
    int model_cfg[24];
    byte llr[SC_BITS];
    bit start = !chain_open;
    if (start) begin
      chain_open = 1;
      chain_id++;
      chain.delete();
      steps.delete();
    end
    item.chain    = chain_id;
    item.position = chain.size();
    item.t_step   = cyc + `MGW_SC_STEP_LEAD;
    chain.push_back(item);
    steps.push_back(item.t_step);
    if (item.position >= `MGW_SC_COPY_STEP)
      chain[item.position-`MGW_SC_COPY_STEP].t_copy = item.t_step + `MGW_SC_COPY_OFS;
    item.cfg.to_model(hard, model_cfg);
    foreach (llr[i]) llr[i] = item.llr[i];
    if (mgw_sc_push(llr, model_cfg, item.seq, start) < 0)
      fail($sformatf("model: refused %s", item.text()));
    model_q.push_back(item);
    collect();
  endfunction

  function void complete(mgw_sc_item item);
    item.fate   = SC_KEPT;
    item.t_last = cyc;
    filling     = null;
    completed++;
    out_q.push_back(item);
    if (item.stair()) join_chain(item);
    else begin
      int model_cfg[24];
      byte llr[FRAME_BITS];
      byte info[INFO_BITS];
      item.cfg.to_model(hard, model_cfg);
      foreach (llr[i]) llr[i] = item.llr[i];
      mgw_model_decode(model_cfg, llr, info, item.res);
      item.info = new[INFO_BITS];
      foreach (info[i]) item.info[i] = info[i];
      item.status   = mgw_model_status(item.res, item.seq);
      item.finished = 1;
    end
    note($sformatf("ingress: %s complete, %s", item.text(), item.cfg.label()));
  endfunction

  // Follow one accepted start of frame
  function void start_frame();
    mgw_sc_item item = new();
    if (pending) begin
      active  = shadow.dup();
      pending = 0;
    end
    item.seq       = seq_next;
    item.sof_index = sof_count;
    item.t0        = cyc;
    item.cfg       = active.dup();
    item.mode      = item.cfg.run_mode();
    seq_next       = (seq_next + 1) & 16'hFFFF;
    sof_count++;
    items.push_back(item);
    if (filling != null) abort(filling, "start of frame inside a frame");

    if (in_flush(cyc)) begin
      item.fate = SC_DROP_FLUSH;
      drops_flush++;
      note($sformatf("ingress: %s dropped in the flush", item.text()));
      return;
    end
    if (item.mode != running && holds_any(cyc, item)) begin
      item.fate = SC_DROP_MODE;
      drops_mode++;
      note($sformatf("ingress: %s dropped for its mode", item.text()));
      return;
    end

    running  = item.mode;
    filling  = item;
    item.llr = new[item.stair() ? SC_BITS : FRAME_BITS];
    store_beat(item);
    item.beat = 1;
    if (item.stair()) begin
      item.number = number_next++;
      last_start  = cyc;
    end
    if (vif.llr_tlast) abort(item, "one-beat frame");
  endfunction

  function void ingress_step();
    int last;
    if (!(vif.llr_tvalid && vif.llr_tready)) return;
    last_in_beat = cyc;
    if (vif.llr_tuser[0]) begin
      start_frame();
      return;
    end
    if (filling == null) return;
    last = filling.stair() ? `MGW_SC_BEATS - 1 : 127;
    store_beat(filling);
    if (filling.beat < last && vif.llr_tlast) abort(filling, "early tlast");
    else if (filling.beat == last && !vif.llr_tlast) abort(filling, "no tlast on the last beat");
    else if (filling.beat == last) complete(filling);
    else filling.beat++;
  endfunction

  // Apply the overrun and the chain timeout at the end of the cycle
  function void chain_step();
    if (filling != null) begin
      longint limit = filling.stair() ? filling.t0 + `MGW_SC_BEATS - 1 + `MGW_SC_GAP :
          filling.t0 + 127 + idle_max(
          filling.mode == MODE_SIX
      );
      if (cyc >= limit) abort(filling, "idle allowance exceeded");
    end
    if (chain_open && filling == null && cyc >= last_start + `MGW_SC_PERIOD)
      break_chain(last_start + `MGW_SC_PERIOD, "timeout");
  endfunction

  // Decide the egress copies due in this cycle
  // A slot is busy while the last block copied into it has not shown beat 28. That block is
  // j - 8 unless j - 8 was itself dropped, after a stall of about eight block periods.
  function void copy_step();
    for (int i = 0; i < out_q.size(); i++) begin
      mgw_sc_item item = out_q[i];
      mgw_sc_item holder;
      int         slot;
      if (!item.stair() || item.t_copy != cyc) continue;
      slot = item.number % `MGW_SC_STORE_SLOTS;
      if (by_slot.exists(slot)) holder = by_slot[slot];
      if (holder != null && holder.fate inside {SC_KEPT, SC_OUT} &&
          (holder.t_beat28 < 0 || holder.t_beat28 > cyc - 1)) begin
        item.fate    = SC_DROP_EGRESS;
        item.t_leave = cyc;
        drops_egress++;
        if (holder.number != item.number - `MGW_SC_STORE_SLOTS) drops_behind_drop++;
        out_q.delete(i);
        i--;
        note($sformatf(
             "egress: %s dropped at its copy, slot still holds seq %0d", item.text(), holder.seq));
      end else by_slot[slot] = item;
    end
  endfunction

  // Check the launch of the frame at the head of the output queue
  function void check_launch(mgw_sc_item head);
    int target;
    int latency;
    bit free;
    if (head == null) fail("egress: output with no frame expected");
    if (!head.finished)
      fail($sformatf("egress: %s sent before the model finished it", head.text()));
    latency = int'(cyc - head.t0);
    if (head.stair()) begin
      target = `MGW_LATENCY_S;
      free   = prev_leave < head.t0 + target;
    end else begin
      target = latency_of(head.mode == MODE_SIX);
      free   = prev_leave <= head.t0 + launch_time(head.mode == MODE_SIX) - 1;
    end
    head.t_first = cyc;
    if (latency < target)
      fail($sformatf(
           "latency: %s first beat after %0d cycles, before %0d", head.text(), latency, target));
    if (free && latency != target)
      fail(
          $sformatf(
          "latency: %s took %0d cycles with egress free, expected %0d", head.text(), latency, target
          ));
    if (!free && head.stair() && cyc != prev_leave + 1)
      fail($sformatf(
           "latency: %s first beat %0d cycles after the previous last beat, expected 1",
           head.text(),
           cyc - prev_leave
           ));
    if (!free && !head.stair() && cyc > prev_leave + `MGW_EG_OUT_LAT + 2)
      fail($sformatf(
           "latency: %s first beat %0d cycles after the previous last beat",
           head.text(),
           cyc - prev_leave
           ));
    if (free) exact_count++;
    else behind_count++;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endfunction

  // Check one output beat in the format of the head's mode
  function void check_beat(mgw_sc_item head);
    bit [33:0] user = vif.info_tuser;
    int        last = head.stair() ? `MGW_SC_BEATS - 1 : 119;
    if ($isunknown(vif.info_tdata) || $isunknown(user) || $isunknown(vif.info_tlast))
      fail($sformatf("egress: unknown bits on beat %0d", out_beat));
    if (user[`MGW_TUSER_SOF] !== (out_beat == 0))
      fail($sformatf("egress: tuser[0]=%b on beat %0d", user[0], out_beat));
    if (user[`MGW_TUSER_UPPER] !== (head.stair() || out_beat < 119))
      fail($sformatf("egress: tuser[1]=%b on beat %0d", user[1], out_beat));
    if (out_beat != last && user[`MGW_TUSER_STATUS] !== 0)
      fail($sformatf("egress: status field set on beat %0d", out_beat));
    if (vif.info_tlast !== (out_beat == last))
      fail($sformatf("egress: tlast=%b on beat %0d", vif.info_tlast, out_beat));
    if (head.stair()) begin
      if (vif.info_tdata[477:`MGW_SC_INFO_W] !== 0)
        fail($sformatf("egress: tdata[477:444] not zero on beat %0d", out_beat));
      for (int i = 0; i < 4; i++)
      for (int c = 0; c < 111; c++) out_info[(4*out_beat+i)*111+c] = vif.info_tdata[111*i+c];
    end else begin
      if (out_beat == 119 && vif.info_tdata[477:239] !== 0)
        fail("egress: upper row field not zero on beat 119");
      for (int c = 0; c < 239; c++) begin
        out_info[(2*out_beat)*239+c] = vif.info_tdata[c];
        if (out_beat < 119) out_info[(2*out_beat+1)*239+c] = vif.info_tdata[239+c];
      end
    end
  endfunction

  // Compare a whole output frame with the model
  function void finish_output(mgw_sc_item head);
    bit       [31:0] status = vif.info_tuser[`MGW_TUSER_STATUS];
    bit       [31:0] expected = head.stair() ? head.res[SC_RES_STATUS] : head.status;
    int              width = head.stair() ? 111 : 239;
    int              mismatches = 0;
    mgw_frame        stimulus;

    if (status[15:0] != head.seq)
      fail($sformatf("scoreboard: output seq %0d, expected %s", status[15:0], head.text()));
    if (status !== expected)
      fail($sformatf(
           "scoreboard: %s status 0x%08h, model 0x%08h (%s)",
           head.text(),
           status,
           expected,
           head.cfg.label()
           ));
    foreach (out_info[i]) begin
      if (out_info[i] != head.info[i]) begin
        if (mismatches < 4)
          $display(
              "scoreboard: seq %0d row %0d column %0d is %0d, model %0d",
              head.seq,
              i / width,
              i % width,
              out_info[i],
              head.info[i]
          );
        mismatches++;
      end
    end
    if (mismatches > 0)
      fail($sformatf(
           "scoreboard: %s has %0d information bits unlike the model", head.text(), mismatches));

    // Compare a block sent as a clean codeword with its own information
    if (head.sof_index < src.sent.size()) stimulus = src.sent[head.sof_index];
    if (stimulus != null && stimulus.expect_clean && head.stair()) begin
      for (int i = 0; i < SC_INFO_BITS; i++)
      if (out_info[i] != stimulus.code[(i/111)*128+i%111])
        fail($sformatf(
             "scoreboard: %s (%s) differs from the sent information at row %0d column %0d",
             head.text(),
             stimulus.label,
             i / 111,
             i % 111
             ));
    end

    if (!head.stair()) begin
      sum[CNT_CORR_ONES] += head.res[RES_ONES];
      sum[CNT_CORR_ZEROS] += head.res[RES_ZEROS];
      for (int k = 1; k <= `MGW_ITERS_MAX_6; k++) begin
        sum[cnt_fail(k)] += head.res[res_fail(k)];
        sum[cnt_veto(k)] += head.res[res_veto(k)];
      end
    end
    head.status  = status;
    head.fate    = SC_OUT;
    head.t_leave = cyc;
    uncorrectable_out += status[`MGW_STS_UNCORR];
    results.push_back(head);
    note($sformatf(
         "scoreboard: %s matched, status 0x%08h, latency %0d",
         head.text(),
         status,
         head.t_first - head.t0
         ));
  endfunction

  function void egress_step();
    mgw_sc_item head;
    if (!vif.info_tvalid) return;
    head = out_q.size() > 0 ? out_q[0] : null;
    if (!out_started) begin
      out_started = 1;
      out_first   = cyc;
      check_launch(head);
      out_info = new[head.stair() ? SC_INFO_BITS : INFO_BITS];
    end
    if (head.stair() && out_beat == `MGW_SC_SLOT_FREE_BEAT && head.t_beat28 < 0)
      head.t_beat28 = cyc;
    if (!vif.info_tready) return;
    last_out_beat = cyc;
    check_beat(head);
    if (vif.info_tlast) begin
      finish_output(head);
      void'(out_q.pop_front());
      out_started = 0;
      out_beat    = 0;
      prev_leave  = cyc;
    end else out_beat++;
  endfunction

  // Discard everything in flight on a datapath reset
  // A block or frame counts in FRAMES_IN only if its last write, 4 cycles after its last beat,
  // comes no later than the edge that first samples rst_n low.
  function void datapath_reset();
    foreach (items[i]) begin
      if (items[i].fate == SC_KEPT && rst_prev && items[i].t_last + 4 > cyc) completed--;
      if (items[i].fate inside {SC_FILL, SC_KEPT}) items[i].fate = SC_RESET;
    end
    filling = null;
    out_q.delete();
    model_q.delete();
    by_slot.delete();
    chain.delete();
    steps.delete();
    chain_open  = 0;
    flush_x     = -1;
    flush_end   = -1;
    number_next = 0;
    seq_next    = 0;
    out_started = 0;
    out_beat    = 0;
    prev_leave  = -100000;
    mgw_sc_reset();
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (cyc > watchdog)
        fail($sformatf("watchdog: test still running after %0d cycles", watchdog));
      if (!vif.presetn) regs_reset();

      // Take an output beat on the edge that samples the reset, then drop the rest
      if (!vif.rst_n) begin
        if (rst_prev) egress_step();
        datapath_reset();
      end else begin
        if (!rst_prev) reset_release = cyc;
        if (rst_prev && !vif.llr_tready) ready_fell = 1;
        copy_step();
        ingress_step();
        chain_step();
        egress_step();
      end
      rst_prev = vif.rst_n;

      if (vif.presetn) apb_step();
    end
  endtask

  // Start the monitor and the sink, after the caller has stopped the product scoreboard
  task start();
    verbose = $test$plusargs("VERBOSE");
    fork
      monitor();
      sink.run();
    join_none
    repeat (2) @(posedge vif.clk);
  endtask

  // Send one block of LLRs (llr[r*128 + c]), or of input bits in the hard build
  task send_block(byte llr[], int gap = 0, string label = "block");
    mgw_frame block = new();
    block.beats      = `MGW_SC_BEATS;
    block.tlast_beat = `MGW_SC_BEATS - 1;
    block.gap_before = gap;
    block.label      = label;
    for (int i = 0; i < SC_BITS; i++) block.llr[i] = hard ? (llr[i][0] ? -1 : 1) : llr[i];
    src.send(block);
  endtask

  // Read every counter through a snapshot
  task read_counters(output longint unsigned counters[SC_COUNTERS]);
    bit [31:0] low;
    bit [31:0] high;
    apb.write(12'h038, 32'd1);
    for (int i = 0; i < SC_COUNTERS; i++) begin
      apb.read(12'h040 + 12'(8 * i), low);
      apb.read(12'h044 + 12'(8 * i), high);
      counters[i] = {high[15:0], low};
    end
  endtask

  task baseline();
    read_counters(base);
    apb.write(12'h030, 32'h3F);
    results.delete();
    sum               = '{default: 0};
    completed         = 0;
    framing_errors    = 0;
    breaks            = 0;
    drops_flush       = 0;
    drops_mode        = 0;
    drops_egress      = 0;
    drops_behind_drop = 0;
    uncorrectable_out = 0;
    latency_min       = 1 << 30;
    latency_max       = 0;
    exact_count       = 0;
    behind_count      = 0;
  endtask

  // Wait until both streams are quiet, every flush has ended and nothing is left to send
  task drain(int quiet = 600);
    while (cyc - last_in_beat < quiet || cyc - last_out_beat < quiet || out_started ||
           cyc < flush_end + quiet)
      @(posedge vif.clk);
    foreach (items[i])
      if (items[i].fate inside {SC_FILL, SC_KEPT})
        fail($sformatf("drain: %s never left", items[i].text()));
  endtask

  // Compare the counters and interrupt flags with the tallies since the baseline
  // Across a datapath reset only the frame counters are predicted, so frames_only skips the rest
  task check_accounting(bit frames_only = 0);
    longint unsigned        counters   [SC_COUNTERS];
    longint                 delta      [SC_COUNTERS];
    longint                 want       [SC_COUNTERS];
    bit              [31:0] irq_status;
    bit              [ 5:0] irq_want;
    read_counters(counters);
    foreach (delta[i]) delta[i] = counters[i] - base[i];
    want                   = sum;
    want[CNT_FRAMES_IN]    = completed;
    want[CNT_DROP_SOF]     = drops_flush + drops_mode;
    want[CNT_DROP_DECODE]  = 0;
    want[CNT_FRAMING_ERR]  = framing_errors;
    want[CNT_FRAMES_OUT]   = results.size();
    want[CNT_UNCORR]       = uncorrectable_out;
    want[CNT_CHAIN_BREAKS] = breaks;
    want[CNT_DROP_EGRESS]  = drops_egress;
    $display(
        "accounting: %0d complete, %0d out, %0d framing errors, %0d breaks, drops %0d flush, %0d mode, %0d egress",
        completed, results.size(), framing_errors, breaks, drops_flush, drops_mode, drops_egress);
    for (int i = 0; i < SC_COUNTERS; i++) begin
      if (frames_only && !(i inside {CNT_FRAMES_IN, CNT_DROP_SOF, CNT_DROP_DECODE, CNT_FRAMING_ERR,
                                     CNT_FRAMES_OUT, CNT_UNCORR, CNT_CHAIN_BREAKS, CNT_DROP_EGRESS}))
        continue;
      if (i != CNT_ENC_FRAMES && i != CNT_ENC_FRAMING_ERR && delta[i] != want[i])
        fail($sformatf("accounting: counter %0d rose by %0d, expected %0d", i, delta[i], want[i]));
    end

    // Check the interrupt bits that the tallies decide
    apb.read(12'h030, irq_status);
    irq_want[0] = drops_flush + drops_mode + drops_egress > 0;
    irq_want[1] = framing_errors > 0;
    irq_want[5] = breaks > 0;
    if (irq_status[0] !== irq_want[0] || irq_status[1] !== irq_want[1] ||
        irq_status[5] !== irq_want[5])
      fail($sformatf(
           "accounting: IRQ_STATUS 0x%02h, expected bits 0, 1 and 5 as %b%b%b",
           irq_status,
           irq_want[5],
           irq_want[1],
           irq_want[0]
           ));
    if (uncorrectable_out > 0 && !irq_status[2])
      fail("accounting: IRQ_STATUS bit 2 low after an uncorrectable block");
  endtask

  function void report();
    $display("latency: %0d out, min %0d, max %0d cycles, %0d with egress free, %0d behind a frame",
             results.size(), latency_min, latency_max, exact_count, behind_count);
  endfunction
endclass
