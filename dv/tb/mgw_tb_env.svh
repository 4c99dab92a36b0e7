// Reference monitor and scoreboard

// Counter indices
localparam int CNT_FRAMES_IN = 0;
localparam int CNT_DROP_SOF = 1;
localparam int CNT_DROP_DECODE = 2;
localparam int CNT_FRAMING_ERR = 3;
localparam int CNT_FRAMES_OUT = 4;
localparam int CNT_UNCORR = 5;
localparam int CNT_CORR_ONES = 6;
localparam int CNT_CORR_ZEROS = 7;
localparam int CNT_FAIL_ITER = 8;
localparam int CNT_VETO_ITER = 12;
localparam int CNT_ENC_FRAMES = 16;
localparam int CNT_ENC_FRAMING_ERR = 17;
localparam int CNT_FAIL_ITER56 = 18;
localparam int CNT_VETO_ITER56 = 20;

// Model result fields
localparam int RES_HALVES = 0;
localparam int RES_EARLY = 1;
localparam int RES_FAILS = 2;
localparam int RES_UNCORR = 3;
localparam int RES_ONES = 4;
localparam int RES_ZEROS = 5;
localparam int RES_FAIL_ITER = 6;
localparam int RES_VETO_ITER = 10;
localparam int RES_FAIL_ITER56 = 14;
localparam int RES_VETO_ITER56 = 16;

// Map iteration k (1 to 6) to its counter and model result
function automatic int cnt_fail(int k);
  return k <= 4 ? CNT_FAIL_ITER + k - 1 : CNT_FAIL_ITER56 + k - 5;
endfunction

function automatic int cnt_veto(int k);
  return k <= 4 ? CNT_VETO_ITER + k - 1 : CNT_VETO_ITER56 + k - 5;
endfunction

function automatic int res_fail(int k);
  return k <= 4 ? RES_FAIL_ITER + k - 1 : RES_FAIL_ITER56 + k - 5;
endfunction

function automatic int res_veto(int k);
  return k <= 4 ? RES_VETO_ITER + k - 1 : RES_VETO_ITER56 + k - 5;
endfunction

// Timing figures of a frame's mode
function automatic int idle_max(int mode);
  return mode ? `MGW_IDLE_MAX_6 : `MGW_IDLE_MAX;
endfunction

function automatic int launch_time(int mode);
  return mode ? `MGW_LAUNCH_6 : `MGW_LAUNCH;
endfunction

function automatic int latency_of(int mode);
  return mode ? `MGW_LATENCY_6 : `MGW_LATENCY;
endfunction

// Start-of-frame outcomes as the env predicts them
typedef enum {
  FATE_KEPT,
  FATE_MODE_DROP,
  FATE_SET_DROP
} mgw_fate_e;

localparam int FRAME_BITS = `MGW_N * `MGW_N;
localparam int INFO_BITS = `MGW_K * `MGW_K;

class mgw_record;
  int        seq;
  int        sof_index;
  longint    t_sof;
  mgw_cfg    cfg;
  byte       info[INFO_BITS];
  int        res[24];
  bit [31:0] status;
endclass

class mgw_result;
  mgw_record expected;
  mgw_frame  stimulus;
  longint    t_first;
  longint    t_last;
  int        latency;
  bit        latency_exact;
  bit [31:0] status;
  byte       info[INFO_BITS];
endclass

class mgw_env;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_source        src;
  mgw_sink          sink;
  mgw_apb           apb;
  longint           cyc = 0;
  longint           watchdog = 200000;
  bit               verbose = 0;
  mgw_coverage      coverage = new();
  longint           reset_release = 0;

  // Track the register file
  mgw_cfg           shadow = new();
  mgw_cfg           active = new();
  bit               pending = 0;
  bit [5:0]         irq_enable = 0;
  bit               shadow_stair = 0;
  bit               active_stair = 0;
  bit               enc_stair = 0;
  longint           last_cfg_change = -10;

  // Track ingress framing
  bit               in_frame = 0;
  int               in_beat = 0;
  longint           in_t_sof = 0;
  int               seq_next = 0;
  int               sof_count = 0;
  mgw_cfg           in_cfg;
  int               in_seq;
  int               in_sof_index;
  byte              in_llr[FRAME_BITS];
  longint           last_in_beat = 0;
  bit               ingress_ready_low = 0;
  bit               rst_n_prev = 0;

  // Assemble output frames
  int               out_beat = 0;
  bit               out_started = 0;
  longint           out_t_first = 0;
  longint           prev_out_last = -100000;
  byte              out_info[INFO_BITS];
  longint           last_out_beat = 0;
  int               frames_cut = 0;

  // Hold expectations and results
  mgw_record        expect_q[$];
  mgw_result        results[$];
  int               framing_errors = 0;
  int               frames_complete = 0;
  int               frames_missing = 0;
  int               frames_flushed = 0;
  int               latency_min = 1 << 30;
  int               latency_max = 0;
  int               latency_exact_count = 0;
  int               latency_delayed_count = 0;
  longint unsigned  base_counters[`MGW_COUNTERS];

  // Predict every start of frame and decode start
  mgw_sched_model   sched;
  mgw_fate_e        sof_fate[int];
  int               frames_mode_dropped = 0;
  int               frames_set_dropped = 0;

  function new(virtual mgw_tb_if vif, bit hard);
    this.vif  = vif;
    this.hard = hard;
    src       = new(vif, hard);
    sink      = new(vif);
    apb       = new(vif);
    sched     = new(vif);
    in_cfg    = active.copy();
  endfunction

  // Reset and commit the register reference
  function void regs_reset();
    shadow          = new();
    active          = new();
    pending         = 0;
    irq_enable      = 0;
    shadow_stair    = 0;
    active_stair    = 0;
    enc_stair       = 0;
    last_cfg_change = cyc;
  endfunction

  function mgw_cfg take_cfg();
    if (pending) begin
      active          = shadow.copy();
      active_stair    = shadow_stair;
      pending         = 0;
      last_cfg_change = cyc;
    end
    return active.copy();
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function bit mapped(bit [11:0] address);
    if (address[1:0] != 0) return 0;
    if (address <= 12'h018) return 1;
    if (address == 12'h01C) return 1;
    if (address >= 12'h020 && address <= 12'h03C) return 1;
    if (address == 12'h100) return 1;
    return address >= 12'h040 && address <= 12'h040 + 12'(8 * `MGW_COUNTERS - 4);
  endfunction

  // Predict a read, clearing known where the value is not predicted
  function bit [31:0] predict_read(bit [11:0] address, output bit known);
    known = 1;
    if (!mapped(address)) return 0;
    case (address)
      12'h000: return 32'h4D475746;
      12'h004: return {16'h0003, 3'd0, 5'd16, 7'd0, hard};
      12'h008: return shadow.ctrl_word() | {28'd0, shadow_stair, 3'd0};
      12'h00C: return shadow.scale_word();
      12'h010: return shadow.weights_word();
      12'h014: return shadow.thresh_word();
      12'h01C: return shadow.iter56_word();
      12'h034: return {26'd0, irq_enable};
      12'h038: return 0;
      12'h100: return {31'd0, enc_stair};
      default: ;
    endcase
    if (cyc - last_cfg_change > 2 && cyc - last_in_beat > 2) begin
      case (address)
        12'h018: return {31'd0, pending};
        12'h020: return active.ctrl_word() | {28'd0, active_stair, 3'd0};
        12'h024: return active.scale_word();
        12'h028: return active.weights_word();
        12'h02C: return active.thresh_word();
        12'h03C: return active.iter56_word();
        default: ;
      endcase
    end
    known = 0;
    return 0;
  endfunction

  // Take the staircase bit of a CTRL write, which clears the six-iteration bit and clamps to 4
  function void write_ctrl(bit [31:0] word);
    shadow_stair = word[3];
    if (word[3]) word[7] = 1'b0;
    shadow.write_ctrl(word);
  endfunction

  function void apb_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
    case (address)
      12'h008: write_ctrl(merge(shadow.ctrl_word() | {28'd0, shadow_stair, 3'd0}, data, strobe));
      12'h00C: shadow.write_scale(merge(shadow.scale_word(), data, strobe));
      12'h010: shadow.write_weights(merge(shadow.weights_word(), data, strobe));
      12'h014: shadow.write_thresh(merge(shadow.thresh_word(), data, strobe));
      12'h018: if (strobe[0] && data[0]) pending = 1;
      12'h01C: shadow.write_iter56(merge(shadow.iter56_word(), data, strobe));
      12'h034: irq_enable = 6'(merge({26'd0, irq_enable}, data, strobe));
      12'h100: enc_stair = merge({31'd0, enc_stair}, data, strobe) & 32'h1;
      default: ;
    endcase
    last_cfg_change = cyc;
  endfunction

  function void apb_step();
    bit        known;
    bit [31:0] expected;
    if (!(vif.psel && vif.penable && vif.pready)) return;
    expected = predict_read(vif.paddr, known);
    if (vif.pslverr !== !mapped(vif.paddr))
      $fatal(1, "apb: pslverr %b at 0x%03h", vif.pslverr, vif.paddr);
    if (!vif.pwrite && known && vif.prdata !== expected)
      $fatal(1, "apb: read 0x%03h gave 0x%08h, expected 0x%08h", vif.paddr, vif.prdata, expected);
    if (vif.pwrite && mapped(vif.paddr)) apb_write(vif.paddr, vif.pwdata, vif.pstrb);
  endfunction

  // Take the fate of this cycle's start of frame from the schedule predictor
  function mgw_fate_e predict_sof();
    mgw_sched_frame frame = sched.frames.size() > 0 ? sched.frames[sched.frames.size()-1] : null;
    mgw_fate_e      fate;
    if (frame == null || frame.t_sof != cyc || frame.seq != seq_next)
      $fatal(1, "schedule: start of frame seq %0d in cycle %0d not followed by the predictor", seq_next,
             cyc);
    case (frame.fate)
      SCHED_DROP_MODE: fate = FATE_MODE_DROP;
      SCHED_DROP_SET: fate = FATE_SET_DROP;
      default: fate = FATE_KEPT;
    endcase
    sof_fate[sof_count] = fate;
    return fate;
  endfunction

  // Apply the framing rules
  function void framing_error(int kind, string reason);
    framing_errors++;
    coverage.sample_framing(kind);
    in_frame = 0;
    if (verbose) $display("[%0d] ingress: seq %0d aborted (%s)", cyc, in_seq, reason);
  endfunction

  // Open a frame unless it is dropped, whose beats go unchecked
  function void start_frame();
    mgw_fate_e fate;
    in_seq       = seq_next;
    in_sof_index = sof_count;
    in_t_sof     = cyc;
    in_cfg       = take_cfg();
    fate         = predict_sof();
    seq_next     = (seq_next + 1) & 16'hFFFF;
    sof_count++;
    in_frame = fate == FATE_KEPT;
    in_beat  = 0;
    if (in_cfg.mode != sched.frames[sched.frames.size()-1].mode)
      $fatal(1, "schedule: seq %0d takes mode %0d, the predictor mode %0d", in_seq, in_cfg.mode,
             sched.frames[sched.frames.size()-1].mode);
    if (fate == FATE_MODE_DROP) frames_mode_dropped++;
    if (fate == FATE_SET_DROP) begin
      frames_set_dropped++;
      frames_missing++;
    end
    if (verbose && fate != FATE_KEPT)
      $display("[%0d] ingress: seq %0d dropped at start of frame (%s)", cyc, in_seq, fate.name());
  endfunction

  function void store_beat();
    for (int i = 0; i < 512; i++) begin
      int index = in_beat * 512 + i;
      if (hard) in_llr[index] = vif.llr_tdata[i];
      else in_llr[index] = byte'($signed(vif.llr_tdata[6*i+:6]));
    end
  endfunction

  function void complete_frame();
    mgw_record record = new();
    int        model_cfg[24];
    record.seq       = in_seq;
    record.sof_index = in_sof_index;
    record.t_sof     = in_t_sof;
    record.cfg       = in_cfg;
    in_cfg.to_model(hard, model_cfg);
    mgw_model_decode(model_cfg, in_llr, record.info, record.res);
    record.status = mgw_model_status(record.res, in_seq);
    expect_q.push_back(record);
    coverage.sample_ingress(int'(cyc - in_t_sof) - 127, int'(in_t_sof - reset_release) % 16);
    frames_complete++;
    in_frame = 0;
    if (verbose)
      $display("[%0d] ingress: seq %0d complete, %s, status 0x%08h", cyc, in_seq, in_cfg.text(),
               record.status);
  endfunction

  function void ingress_step();
    if (vif.llr_tvalid && vif.llr_tready) begin
      last_in_beat = cyc;
      if (vif.llr_tuser[0]) begin
        if (in_frame) framing_error(0, "start of frame inside a frame");
        start_frame();
        if (in_frame && vif.llr_tlast) framing_error(1, "one-beat frame");
        else if (in_frame) begin
          store_beat();
          in_beat = 1;
        end
      end else if (in_frame) begin
        store_beat();
        if (in_beat < 127 && vif.llr_tlast) framing_error(2, "early tlast");
        else if (in_beat == 127 && !vif.llr_tlast) framing_error(3, "no tlast on beat 127");
        else if (in_beat == 127) complete_frame();
        else in_beat++;
      end
    end
    if (in_frame && cyc >= in_t_sof + 127 + idle_max(in_cfg.mode))
      framing_error(4, "idle allowance exceeded");
  endfunction

  // Check output beats
  function void check_beat();
    bit [33:0] user = vif.info_tuser;
    if (user[`MGW_TUSER_SOF] !== (out_beat == 0))
      $fatal(1, "egress: tuser[0]=%b on beat %0d", user[0], out_beat);
    if (user[`MGW_TUSER_UPPER] !== (out_beat < 119))
      $fatal(1, "egress: tuser[1]=%b on beat %0d", user[1], out_beat);
    if (out_beat != 119 && user[`MGW_TUSER_STATUS] !== 0)
      $fatal(1, "egress: status field set on beat %0d", out_beat);
    if (vif.info_tlast !== (out_beat == 119))
      $fatal(1, "egress: tlast=%b on beat %0d", vif.info_tlast, out_beat);
    if (out_beat == 119 && vif.info_tdata[477:239] !== 0)
      $fatal(1, "egress: upper row field not zero on beat 119");
    if ($isunknown(vif.info_tdata) || $isunknown(user))
      $fatal(1, "egress: unknown bits on beat %0d", out_beat);
    for (int c = 0; c < 239; c++) begin
      out_info[(2*out_beat)*239+c] = vif.info_tdata[c];
      if (out_beat < 119) out_info[(2*out_beat+1)*239+c] = vif.info_tdata[239+c];
    end
  endfunction

  function void finish_output();
    mgw_result result = new();
    int        seq = vif.info_tuser[17:2];
    int        mismatches = 0;
    int        mode;
    result.status  = vif.info_tuser[`MGW_TUSER_STATUS];
    result.t_first = out_t_first;
    result.t_last  = cyc;
    result.info    = out_info;

    // Match the oldest frame with this sequence number
    while (expect_q.size() > 0 && expect_q[0].seq != seq) begin
      if (verbose) $display("[%0d] scoreboard: seq %0d missing", cyc, expect_q[0].seq);
      void'(expect_q.pop_front());
      frames_missing++;
    end
    if (expect_q.size() == 0)
      $fatal(1, "scoreboard: frame seq %0d was not expected (out of order, repeated or aborted)",
             seq);
    result.expected = expect_q.pop_front();
    if (result.expected.sof_index < src.sent.size())
      result.stimulus = src.sent[result.expected.sof_index];

    // Compare status and information bits
    if (result.status !== result.expected.status)
      $fatal(1, "scoreboard: seq %0d status 0x%08h, model 0x%08h (%s)", seq, result.status,
             result.expected.status, result.expected.cfg.text());
    for (int i = 0; i < INFO_BITS; i++) begin
      if (out_info[i] != result.expected.info[i]) begin
        if (mismatches < 4)
          $display("scoreboard: seq %0d row %0d column %0d is %0d, model %0d", seq, i / 239,
                   i % 239, out_info[i], result.expected.info[i]);
        mismatches++;
      end
    end
    if (mismatches > 0)
      $fatal(1, "scoreboard: seq %0d has %0d information bits unlike the model", seq, mismatches);
    if (result.stimulus != null && result.stimulus.expect_clean) begin
      for (int i = 0; i < INFO_BITS; i++)
        if (out_info[i] != result.stimulus.code[(i/239)*256+i%239])
          $fatal(1, "scoreboard: seq %0d (%s) differs from the sent information at row %0d column %0d",
                 seq, result.stimulus.label, i / 239, i % 239);
    end

    // Check latency, exact whenever egress was free when the frame fell due
    mode = result.expected.cfg.mode;
    result.latency = int'(out_t_first - result.expected.t_sof);
    result.latency_exact = prev_out_last <= result.expected.t_sof + launch_time(mode) - 1;
    if (result.latency < latency_of(mode))
      $fatal(1, "latency: seq %0d left after %0d cycles, before %0d", seq, result.latency,
             latency_of(mode));
    if (result.latency_exact && result.latency != latency_of(mode))
      $fatal(1, "latency: seq %0d took %0d cycles, expected %0d", seq, result.latency,
             latency_of(mode));
    if (!result.latency_exact && out_t_first > prev_out_last + `MGW_EG_OUT_LAT + 2)
      $fatal(1, "latency: seq %0d started %0d cycles after the previous frame", seq,
             out_t_first - prev_out_last);
    coverage.sample_frame(result.expected.cfg, result.status, result.latency_exact);
    if (result.latency_exact) latency_exact_count++;
    else latency_delayed_count++;
    if (result.latency < latency_min) latency_min = result.latency;
    if (result.latency > latency_max) latency_max = result.latency;

    prev_out_last = cyc;
    results.push_back(result);
    if (verbose)
      $display("[%0d] scoreboard: seq %0d matched, status 0x%08h, latency %0d", cyc, seq,
               result.status, result.latency);
  endfunction

  function void egress_step();
    if (!vif.info_tvalid) return;
    if (!out_started) begin
      out_started = 1;
      out_t_first = cyc;
    end
    if (!vif.info_tready) return;
    last_out_beat = cyc;
    check_beat();
    if (out_beat == 119) begin
      finish_output();
      out_beat    = 0;
      out_started = 0;
    end else out_beat++;
  endfunction

  // Drop every frame in flight on a datapath reset
  function void datapath_reset();
    if (in_frame || out_beat != 0 || out_started || expect_q.size() != 0) begin
      if (out_beat != 0) frames_cut++;
      frames_flushed += expect_q.size();
      expect_q.delete();
    end
    in_frame      = 0;
    out_beat      = 0;
    out_started   = 0;
    seq_next      = 0;
    prev_out_last = -100000;
    reset_release = cyc;
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (cyc > watchdog) $fatal(1, "watchdog: test still running after %0d cycles", watchdog);
      if (!vif.presetn) regs_reset();
      sched.verbose = verbose;
      sched.step(cyc);
      if (sched.errors.size() != 0) $fatal(1, "schedule: %s", sched.errors[0]);

      // Take the configuration before this edge's register write lands
      // Take an output beat on the edge that samples the reset, then drop the rest
      if (!vif.rst_n) begin
        if (rst_n_prev) egress_step();
        datapath_reset();
      end else begin
        if (rst_n_prev && !vif.llr_tready) ingress_ready_low = 1;
        ingress_step();
        egress_step();
      end
      rst_n_prev = vif.rst_n;

      if (vif.presetn) apb_step();
    end
  endtask

  // Wait for both streams to go quiet and count leftovers as missing
  task drain(int quiet = 700);
    while (cyc - last_in_beat < quiet || cyc - last_out_beat < quiet || out_started)
      @(posedge vif.clk);
    frames_missing += expect_q.size();
    expect_q.delete();
    foreach (sched.frames[i])
      if (sched.frames[i].fate inside {SCHED_FILL, SCHED_WAIT, SCHED_DECODE})
        $fatal(1, "schedule: %s never left", sched.frames[i].text());
  endtask

  task baseline();
    apb.read_counters(base_counters);
    results.delete();
    framing_errors        = 0;
    frames_complete       = 0;
    frames_missing        = 0;
    latency_exact_count   = 0;
    latency_delayed_count = 0;
    latency_min           = 1 << 30;
    latency_max           = 0;
    frames_mode_dropped   = 0;
    frames_set_dropped    = 0;
  endtask

  // Compare counter changes with the scoreboard since the baseline
  task check_accounting(output longint unsigned delta[`MGW_COUNTERS]);
    longint unsigned counters[`MGW_COUNTERS];
    longint unsigned sum[`MGW_COUNTERS];
    int              uncorrectable = 0;
    apb.read_counters(counters);
    for (int i = 0; i < `MGW_COUNTERS; i++) delta[i] = counters[i] - base_counters[i];
    sum = '{default: 0};
    foreach (results[i]) begin
      uncorrectable += results[i].status[`MGW_STS_UNCORR];
      sum[CNT_CORR_ONES]  += results[i].expected.res[RES_ONES];
      sum[CNT_CORR_ZEROS] += results[i].expected.res[RES_ZEROS];
      for (int k = 1; k <= `MGW_ITERS_MAX_6; k++) begin
        sum[cnt_fail(k)] += results[i].expected.res[res_fail(k)];
        sum[cnt_veto(k)] += results[i].expected.res[res_veto(k)];
      end
    end
    $display("accounting: %0d complete, %0d out, %0d missing, %0d dropped for mode, %0d for no set, %0d framing errors",
             frames_complete, results.size(), frames_missing, frames_mode_dropped,
             frames_set_dropped, framing_errors);
    $display("accounting: counters in %0d, drop_sof %0d, drop_decode %0d, framing %0d, out %0d",
             delta[CNT_FRAMES_IN], delta[CNT_DROP_SOF], delta[CNT_DROP_DECODE],
             delta[CNT_FRAMING_ERR], delta[CNT_FRAMES_OUT]);
    if (delta[CNT_FRAMING_ERR] != framing_errors)
      $fatal(1, "accounting: FRAMING_ERR rose by %0d, expected %0d", delta[CNT_FRAMING_ERR],
             framing_errors);
    if (delta[CNT_FRAMES_OUT] != results.size())
      $fatal(1, "accounting: FRAMES_OUT rose by %0d, %0d frames seen", delta[CNT_FRAMES_OUT],
             results.size());
    if (delta[CNT_DROP_SOF] + delta[CNT_DROP_DECODE] != frames_missing + frames_mode_dropped)
      $fatal(1, "accounting: %0d frames missing and %0d dropped for mode, drop counters rose by %0d and %0d",
             frames_missing, frames_mode_dropped, delta[CNT_DROP_SOF], delta[CNT_DROP_DECODE]);
    if (delta[CNT_DROP_SOF] != frames_mode_dropped + frames_set_dropped)
      $fatal(1, "accounting: DROP_SOF rose by %0d, predicted %0d for the mode and %0d for no set",
             delta[CNT_DROP_SOF], frames_mode_dropped, frames_set_dropped);
    if (delta[CNT_FRAMES_IN] != frames_complete)
      $fatal(1, "accounting: FRAMES_IN rose by %0d, expected %0d", delta[CNT_FRAMES_IN],
             frames_complete);
    if (delta[CNT_UNCORR] != uncorrectable)
      $fatal(1, "accounting: UNCORRECTABLE rose by %0d, expected %0d", delta[CNT_UNCORR],
             uncorrectable);
    for (int i = CNT_CORR_ONES; i < `MGW_COUNTERS; i++)
      if (i != CNT_ENC_FRAMES && i != CNT_ENC_FRAMING_ERR && delta[i] != sum[i])
        $fatal(1, "accounting: counter %0d rose by %0d, model sum %0d", i, delta[i], sum[i]);
  endtask

  // Require every frame since the baseline to come out
  task expect_all_out(int expected);
    longint unsigned delta[`MGW_COUNTERS];
    drain();
    check_accounting(delta);
    if (results.size() != expected || frames_missing != 0)
      $fatal(1, "scoreboard: %0d of %0d frames out, %0d missing", results.size(), expected,
             frames_missing);
  endtask
endclass
