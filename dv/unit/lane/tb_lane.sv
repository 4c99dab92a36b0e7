// Lane testbench

`include "mgw_defs.vh"

module tb_lane;

  localparam int N = `MGW_N;
  localparam int LAT = `MGW_LANE_LAT;
  localparam int LR_STAGE = 3;
  localparam int FRAMES = 6;
  localparam int FRAME_BITS = N * N;
  localparam int SOFT_ITEMS = 4000;
  localparam int HARD_ITEMS = 1500;

  import "DPI-C" function void mgw_model_lane(
    input int lcfg[8],
    input byte ch[256],
    input byte st_in[256],
    output byte st_out[256],
    output int flags[8]
  );
  import "DPI-C" mgw_model_channel_dpi = function void mgw_model_channel(
    input int kind,
    input int snr_cdb,
    input int seed,
    output byte code[],
    output byte llr[]);
  import "DPI-C" function int mgw_model_store_llr(
    input int x,
    input int scale
  );

  typedef struct {
    int           cycle;
    logic [N-1:0] h;
    logic         f;
    logic         ok;
    logic         changed;
    logic         vetoed;
    int           ones;
    int           zeros;
    int           ones_lo;
    int           zeros_lo;
    int           lr;
    int           scenario;
  } expect_t;

  // Clock, reset and cycle count
  bit   clk;
  logic rst_n;
  int   cycle;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Early flags of both lanes
  wire                       soft_early_valid;
  wire                       soft_early_ok;
  wire                       soft_early_changed;
  wire                       hard_early_valid;
  wire                       hard_early_ok;
  wire                       hard_early_changed;

  // Soft lane
  logic                      soft_valid;
  logic                      soft_first_lo;
  logic                      soft_first_hi;
  logic                      soft_force;
  logic [ `MGW_WEIGHT_W-1:0] soft_weight;
  logic [ `MGW_THRESH_W-1:0] soft_thresh;
  logic                      soft_veto;
  logic [N*`MGW_CH_W(0)-1:0] soft_ch;
  logic [N*`MGW_ST_W(0)-1:0] soft_st;
  wire                       soft_out_valid;
  wire  [N*`MGW_ST_W(0)-1:0] soft_out_st;
  wire                       soft_out_ok;
  wire                       soft_out_changed;
  wire                       soft_out_vetoed;
  wire  [    `MGW_CNT_W-1:0] soft_out_ones;
  wire  [    `MGW_CNT_W-1:0] soft_out_zeros;
  wire  [    `MGW_CNT_W-2:0] soft_out_ones_lo;
  wire  [    `MGW_CNT_W-2:0] soft_out_zeros_lo;

  mgw_lane #(
      .HARD(0)
  ) u_soft (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (soft_valid),
      .in_first_lo      (soft_first_lo),
      .in_first_hi      (soft_first_hi),
      .in_force         (soft_force),
      .in_weight        (soft_weight),
      .in_thresh        (soft_thresh),
      .in_veto_en       (soft_veto),
      .in_ch            (soft_ch),
      .in_st            (soft_st),
      .out_early_valid  (soft_early_valid),
      .out_early_ok     (soft_early_ok),
      .out_early_changed(soft_early_changed),
      .out_valid        (soft_out_valid),
      .out_st           (soft_out_st),
      .out_ok           (soft_out_ok),
      .out_changed      (soft_out_changed),
      .out_vetoed       (soft_out_vetoed),
      .out_ones         (soft_out_ones),
      .out_zeros        (soft_out_zeros),
      .out_ones_lo      (soft_out_ones_lo),
      .out_zeros_lo     (soft_out_zeros_lo)
  );

  // Hard lane
  logic                     hard_valid;
  logic                     hard_first_lo;
  logic                     hard_first_hi;
  logic                     hard_force;
  logic [`MGW_WEIGHT_W-1:0] hard_weight;
  logic [`MGW_THRESH_W-1:0] hard_thresh;
  logic                     hard_veto;
  logic [            N-1:0] hard_ch;
  logic [            N-1:0] hard_st;
  wire                      hard_out_valid;
  wire  [            N-1:0] hard_out_st;
  wire                      hard_out_ok;
  wire                      hard_out_changed;
  wire                      hard_out_vetoed;
  wire  [   `MGW_CNT_W-1:0] hard_out_ones;
  wire  [   `MGW_CNT_W-1:0] hard_out_zeros;
  wire  [   `MGW_CNT_W-2:0] hard_out_ones_lo;
  wire  [   `MGW_CNT_W-2:0] hard_out_zeros_lo;

  mgw_lane #(
      .HARD(1)
  ) u_hard (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (hard_valid),
      .in_first_lo      (hard_first_lo),
      .in_first_hi      (hard_first_hi),
      .in_force         (hard_force),
      .in_weight        (hard_weight),
      .in_thresh        (hard_thresh),
      .in_veto_en       (hard_veto),
      .in_ch            (hard_ch),
      .in_st            (hard_st),
      .out_early_valid  (hard_early_valid),
      .out_early_ok     (hard_early_ok),
      .out_early_changed(hard_early_changed),
      .out_valid        (hard_out_valid),
      .out_st           (hard_out_st),
      .out_ok           (hard_out_ok),
      .out_changed      (hard_out_changed),
      .out_vetoed       (hard_out_vetoed),
      .out_ones         (hard_out_ones),
      .out_zeros        (hard_out_zeros),
      .out_ones_lo      (hard_out_ones_lo),
      .out_zeros_lo     (hard_out_zeros_lo)
  );

  // Keep the early flags of the last cycle, to compare with the outputs that follow them
  logic [2:0] soft_early_last;
  logic [2:0] hard_early_last;

  always @(posedge clk) begin
    soft_early_last <= {soft_early_valid, soft_early_ok, soft_early_changed};
    hard_early_last <= {hard_early_valid, hard_early_ok, hard_early_changed};
  end

  // Codeword pool from the channel model
  byte pool_code[FRAMES][FRAME_BITS];
  byte pool_llr[FRAMES][FRAME_BITS];
  byte pool_row_st[FRAMES][FRAME_BITS];
  byte pool_col_st[FRAMES][FRAME_BITS];

  expect_t soft_queue[$];
  expect_t hard_queue[$];
  expect_t soft_lr_queue[$];
  int soft_sent, hard_sent, soft_checked, hard_checked, lr_checked;
  int count_ok, count_fail, count_vetoed, count_changed, count_ones, count_lr_high;
  int count_hard_ok, count_hard_fail, count_hard_changed;
  int count_split[2], count_force[2], count_lo_counts[2];
  int scenario_count[10];

  // Keep the three most significant one bits
  function automatic int reduce_msb3(int value);
    int kept = 0;
    int ones = 0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (value[bit_index] && ones < 3) begin
        kept[bit_index] = 1'b1;
        ones++;
      end
    end
    return kept;
  endfunction

  function automatic int pick_weight();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return 28;
      2: return 31;
      default: return reduce_msb3($urandom_range(0, 31));
    endcase
  endfunction

  function automatic int pick_thresh();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return $urandom_range(36, 63);
      2: return 63;
      default: return $urandom_range(1, 14);
    endcase
  endfunction

  // Draw the first-decode flags of the two halves and the forced failure
  // Half the codewords take equal flags, as the product modes give them.
  function automatic void pick_controls(inout int lcfg[8], input int first_odds);
    bit first = $urandom_range(0, first_odds) == 0;
    lcfg[1] = 0;
    case ($urandom_range(
        0, 3
    ))
      0: begin
        lcfg[5] = 1;
        lcfg[6] = 0;
      end
      1: begin
        lcfg[5] = 0;
        lcfg[6] = 1;
      end
      default: begin
        lcfg[5] = first;
        lcfg[6] = first;
      end
    endcase
    lcfg[7] = $urandom_range(0, 7) == 0;
  endfunction

  function automatic int pick_scale();
    case ($urandom_range(
        0, 3
    ))
      0: return 'h10;
      1: return 'h18;
      default: return reduce_msb3($urandom_range(1, 255));
    endcase
  endfunction

  // Build the pool and the states of a row half and a column half
  task automatic build_pool();
    byte code[FRAME_BITS];
    byte llr[FRAME_BITS];
    byte ch[N];
    byte st_in[N];
    byte st_out[N];
    int flags[8];
    int lcfg[8];
    int kinds[FRAMES] = '{0, 0, 0, 1, 1, 1};
    int snrs[FRAMES] = '{400, 450, 500, 800, 850, 900};
    for (int frame = 0; frame < FRAMES; frame++) begin
      mgw_model_channel(kinds[frame], snrs[frame], 11 + frame, code, llr);
      pool_code[frame] = code;
      pool_llr[frame] = llr;
      lcfg = '{0, 1, 0, 6, 1, 0, 0, 0};
      for (int row = 0; row < N; row++) begin
        for (int pos = 0; pos < N; pos++) begin
          ch[pos] = byte'(mgw_model_store_llr(llr[row*N+pos], 'h10));
          st_in[pos] = 0;
        end
        mgw_model_lane(lcfg, ch, st_in, st_out, flags);
        for (int pos = 0; pos < N; pos++) pool_row_st[frame][row*N+pos] = st_out[pos];
      end
      lcfg = '{0, 0, 4, 6, 1, 0, 0, 0};
      for (int col = 0; col < N; col++) begin
        for (int pos = 0; pos < N; pos++) begin
          ch[pos] = byte'(mgw_model_store_llr(llr[pos*N+col], 'h10));
          st_in[pos] = pool_row_st[frame][pos*N+col];
        end
        mgw_model_lane(lcfg, ch, st_in, st_out, flags);
        for (int pos = 0; pos < N; pos++) pool_col_st[frame][pos*N+col] = st_out[pos];
      end
      $display("tb_lane: pool frame %0d (kind %0d, %0d cdB) ready", frame, kinds[frame],
               snrs[frame]);
    end
  endtask

  // Take one codeword of the pool with a plausible stored state
  task automatic pool_codeword(input int scale, output byte ch[N], output byte st[N],
                               output byte code[N], output byte llr[N]);
    int frame = $urandom_range(0, FRAMES - 1);
    int index = $urandom_range(0, N - 1);
    bit column = $urandom_range(0, 1);
    int state_kind = $urandom_range(0, 3);
    for (int pos = 0; pos < N; pos++) begin
      int at = column ? pos * N + index : index * N + pos;
      llr[pos]  = pool_llr[frame][at];
      code[pos] = pool_code[frame][at];
      ch[pos]   = byte'(mgw_model_store_llr(llr[pos], scale));
      case (state_kind)
        0: st[pos] = column ? pool_row_st[frame][at] : pool_col_st[frame][at];
        1: st[pos] = byte'($urandom_range(0, 3));
        2: st[pos] = byte'({1'($urandom_range(0, 1)), code[pos][0] ^ ($urandom_range(0, 49) == 0)});
        default: st[pos] = byte'({1'b1, ch[pos][3]});
      endcase
    end
  endtask

  // Make a soft codeword for one of the scenarios
  task automatic make_soft(output int lcfg[8], output byte ch[N], output byte st[N],
                           output int scenario);
    byte code[N];
    byte llr[N];
    int scale = pick_scale();
    scenario = $urandom_range(0, 9);
    lcfg = '{
        0,
        $urandom_range(0, 3) == 0,
        pick_weight(),
        pick_thresh(),
        $urandom_range(0, 1),
        0,
        0,
        0
    };
    pick_controls(lcfg, 3);
    pool_codeword(scale, ch, st, code, llr);
    case (scenario)
      // Tie every magnitude, with a few lower ones repeated
      6: begin
        int level = $urandom_range(0, 7);
        for (int pos = 0; pos < N; pos++) begin
          ch[pos] = byte'({1'($urandom_range(0, 1)), 3'(level)});
          if (level > 0 && $urandom_range(0, 31) == 0) ch[pos][2:0] = 3'(level - 1);
        end
        if ($urandom_range(0, 1)) for (int pos = 0; pos < N; pos++) st[pos][1] = 1'b0;
      end
      // Zero magnitudes and negative zeros
      7: begin
        for (int pos = 0; pos < N; pos++) begin
          if ($urandom_range(0, 4) == 0) ch[pos] = byte'({1'($urandom_range(0, 1)), 3'd0});
        end
      end
      // One or two low values near group edges or at the last position
      8: begin
        int spots[6] = '{255, 254, 15, 16, 240, 0};
        for (int pos = 0; pos < N; pos++) begin
          ch[pos] = byte'({1'($urandom_range(0, 1)), 3'd7});
          st[pos][1] = 1'b0;
        end
        ch[spots[$urandom_range(0, 5)]][2:0] = 3'($urandom_range(0, 6));
        ch[spots[$urandom_range(0, 5)]][2:0] = 3'($urandom_range(0, 6));
        ch[$urandom_range(0, N-1)][2:0] = 3'($urandom_range(0, 6));
      end
      // Weights that cancel the channel value
      9: begin
        lcfg[5] = 0;
        lcfg[6] = 0;
        lcfg[2] = $urandom_range(0, 7);
        for (int pos = 0; pos < N; pos++) begin
          if ($urandom_range(0, 2) == 0) begin
            st[pos][1] = 1'b1;
            ch[pos] = byte'({~st[pos][0], 3'(lcfg[2])});
          end
        end
      end
      default: ;
    endcase
  endtask

  // Make a hard codeword
  task automatic make_hard(output int lcfg[8], output byte ch[N], output byte st[N],
                           output int scenario);
    byte code[N];
    byte llr[N];
    byte soft_ch[N];
    scenario = $urandom_range(0, 3);
    lcfg = '{
        1,
        $urandom_range(0, 2) == 0,
        pick_weight(),
        pick_thresh(),
        $urandom_range(0, 1),
        0,
        0,
        0
    };
    pick_controls(lcfg, 2);
    pool_codeword('h10, soft_ch, st, code, llr);
    for (int pos = 0; pos < N; pos++) begin
      ch[pos] = byte'(llr[pos] < 0);
      case (scenario)
        0: st[pos] = byte'(st[pos][0]);
        1: st[pos] = byte'($urandom_range(0, 1));
        2: st[pos] = byte'(code[pos][0] ^ ($urandom_range(0, 79) == 0));
        default: st[pos] = ch[pos];
      endcase
    end
  endtask

  // Ask the model for the lane's result
  function automatic expect_t expected_item(input int lcfg[8], input byte ch[N], input byte st[N],
                                            input int scenario, input bit hard);
    byte st_out[N];
    int flags[8];
    expect_t item;
    mgw_model_lane(lcfg, ch, st, st_out, flags);
    item.cycle = cycle;
    for (int pos = 0; pos < N; pos++) item.h[pos] = st_out[pos][0];
    item.f = hard ? 1'b0 : st_out[0][1];
    item.ok = flags[0][0];
    item.changed = flags[1][0];
    item.vetoed = flags[2][0];
    item.ones = flags[3];
    item.zeros = flags[4];
    item.ones_lo = flags[6];
    item.zeros_lo = flags[7];
    item.lr = hard ? 0 : flags[5];
    item.scenario = scenario;
    return item;
  endfunction

  // Drive one soft input cycle
  task automatic drive_soft(input bit valid);
    int lcfg[8];
    byte ch[N];
    byte st[N];
    int scenario;
    expect_t item;
    make_soft(lcfg, ch, st, scenario);
    soft_valid = valid;
    soft_first_lo = lcfg[5][0];
    soft_first_hi = lcfg[6][0];
    soft_force = lcfg[7][0];
    soft_weight = lcfg[2][`MGW_WEIGHT_W-1:0];
    soft_thresh = lcfg[3][`MGW_THRESH_W-1:0];
    soft_veto = lcfg[4][0];
    for (int pos = 0; pos < N; pos++) begin
      soft_ch[pos*4+:4] = ch[pos][3:0];
      soft_st[pos*2+:2] = st[pos][1:0];
    end
    if (!valid) return;
    item = expected_item(lcfg, ch, st, scenario, 1'b0);
    count_split[0] += lcfg[5] != lcfg[6];
    count_force[0] += lcfg[7];
    soft_queue.push_back(item);
    soft_lr_queue.push_back(item);
    soft_sent++;
    scenario_count[scenario]++;
  endtask

  // Drive one hard input cycle
  task automatic drive_hard(input bit valid);
    int lcfg[8];
    byte ch[N];
    byte st[N];
    int scenario;
    expect_t item;
    make_hard(lcfg, ch, st, scenario);
    hard_valid = valid;
    hard_first_lo = lcfg[5][0];
    hard_first_hi = lcfg[6][0];
    hard_force = lcfg[7][0];
    hard_weight = lcfg[2][`MGW_WEIGHT_W-1:0];
    hard_thresh = lcfg[3][`MGW_THRESH_W-1:0];
    hard_veto = lcfg[4][0];
    for (int pos = 0; pos < N; pos++) begin
      hard_ch[pos] = ch[pos][0];
      hard_st[pos] = st[pos][0];
    end
    if (!valid) return;
    item = expected_item(lcfg, ch, st, scenario, 1'b1);
    count_split[1] += lcfg[5] != lcfg[6];
    count_force[1] += lcfg[7];
    hard_queue.push_back(item);
    hard_sent++;
  endtask

  // Compare the soft lane outputs
  task automatic check_soft();
    expect_t item;
    logic [N-1:0] out_h;
    logic [N-1:0] out_f;
    if (soft_out_valid !== 1'b1) begin
      if (soft_out_valid !== 1'b0) $fatal(1, "tb_lane: soft out_valid is %b", soft_out_valid);
      if (soft_early_last[2] !== 1'b0)
        $fatal(1, "tb_lane: soft early flags in cycle %0d without an output", cycle - 1);
      if (soft_queue.size() > 0 && soft_queue[0].cycle + LAT <= cycle)
        $fatal(1, "tb_lane: soft codeword sent in cycle %0d missing", soft_queue[0].cycle);
      return;
    end
    if (soft_queue.size() == 0) $fatal(1, "tb_lane: soft output in cycle %0d unexpected", cycle);
    item = soft_queue.pop_front();
    for (int pos = 0; pos < N; pos++) begin
      out_h[pos] = soft_out_st[pos*2+`MGW_ST_H];
      out_f[pos] = soft_out_st[pos*2+`MGW_ST_F];
    end
    if (item.cycle + LAT != cycle)
      $fatal(1, "tb_lane: soft codeword of cycle %0d came out in cycle %0d", item.cycle, cycle);
    if (out_h !== item.h)
      $fatal(
          1,
          "tb_lane: soft codeword %0d (scenario %0d) h differs at %h",
          soft_checked,
          item.scenario,
          out_h ^ item.h
      );
    if (out_f !== {N{item.f}})
      $fatal(1, "tb_lane: soft codeword %0d f %h, model %b", soft_checked, out_f, item.f);
    if (soft_early_last !== {1'b1, item.ok, item.changed})
      $fatal(
          1,
          "tb_lane: soft codeword %0d early valid/ok/changed %b, model ok/changed %b%b",
          soft_checked,
          soft_early_last,
          item.ok,
          item.changed
      );
    if ({soft_out_ok, soft_out_changed, soft_out_vetoed} !== {item.ok, item.changed, item.vetoed})
      $fatal(
          1,
          "tb_lane: soft codeword %0d (scenario %0d) ok/changed/vetoed %b%b%b, model %b%b%b",
          soft_checked,
          item.scenario,
          soft_out_ok,
          soft_out_changed,
          soft_out_vetoed,
          item.ok,
          item.changed,
          item.vetoed
      );
    if (soft_out_ones !== item.ones[`MGW_CNT_W-1:0] || soft_out_zeros !== item.zeros[`MGW_CNT_W-1:0])
      $fatal(
          1,
          "tb_lane: soft codeword %0d ones/zeros %0d/%0d, model %0d/%0d",
          soft_checked,
          soft_out_ones,
          soft_out_zeros,
          item.ones,
          item.zeros
      );
    if (soft_out_ones_lo !== item.ones_lo[`MGW_CNT_W-2:0] ||
        soft_out_zeros_lo !== item.zeros_lo[`MGW_CNT_W-2:0])
      $fatal(
          1,
          "tb_lane: soft codeword %0d low-half ones/zeros %0d/%0d, model %0d/%0d",
          soft_checked,
          soft_out_ones_lo,
          soft_out_zeros_lo,
          item.ones_lo,
          item.zeros_lo
      );
    count_lo_counts[0] += (item.ones_lo + item.zeros_lo) > 0 &&
        (item.ones_lo + item.zeros_lo) < (item.ones + item.zeros);
    soft_checked++;
    count_ok += item.ok;
    count_fail += !item.ok;
    count_vetoed += item.vetoed;
    count_changed += item.changed;
    count_ones += (item.ones + item.zeros) > 0;
  endtask

  // Compare the least reliable position
  task automatic check_lr();
    expect_t item;
    if (u_soft.u_sabm.stage_valid_reg[LR_STAGE] !== 1'b1) return;
    if (soft_lr_queue.size() == 0) $fatal(1, "tb_lane: position b in cycle %0d unexpected", cycle);
    item = soft_lr_queue.pop_front();
    if (item.cycle + LR_STAGE != cycle)
      $fatal(1, "tb_lane: position b of cycle %0d came in cycle %0d", item.cycle, cycle);
    if (u_soft.lr_pos !== item.lr[`MGW_POS_W-1:0])
      $fatal(
          1,
          "tb_lane: position b %0d, model %0d (scenario %0d)",
          u_soft.lr_pos,
          item.lr,
          item.scenario
      );
    lr_checked++;
    count_lr_high += item.lr >= 128;
  endtask

  // Compare the hard lane outputs
  task automatic check_hard();
    expect_t item;
    if (hard_out_valid !== 1'b1) begin
      if (hard_out_valid !== 1'b0) $fatal(1, "tb_lane: hard out_valid is %b", hard_out_valid);
      if (hard_early_last[2] !== 1'b0)
        $fatal(1, "tb_lane: hard early flags in cycle %0d without an output", cycle - 1);
      if (hard_queue.size() > 0 && hard_queue[0].cycle + LAT <= cycle)
        $fatal(1, "tb_lane: hard codeword sent in cycle %0d missing", hard_queue[0].cycle);
      return;
    end
    if (hard_queue.size() == 0) $fatal(1, "tb_lane: hard output in cycle %0d unexpected", cycle);
    item = hard_queue.pop_front();
    if (item.cycle + LAT != cycle)
      $fatal(1, "tb_lane: hard codeword of cycle %0d came out in cycle %0d", item.cycle, cycle);
    if (hard_out_st !== item.h)
      $fatal(1, "tb_lane: hard codeword %0d h differs at %h", hard_checked, hard_out_st ^ item.h);
    if (hard_early_last !== {1'b1, item.ok, item.changed})
      $fatal(
          1,
          "tb_lane: hard codeword %0d early valid/ok/changed %b, model ok/changed %b%b",
          hard_checked,
          hard_early_last,
          item.ok,
          item.changed
      );
    if ({hard_out_ok, hard_out_changed, hard_out_vetoed} !== {item.ok, item.changed, item.vetoed})
      $fatal(
          1,
          "tb_lane: hard codeword %0d ok/changed/vetoed %b%b%b, model %b%b%b",
          hard_checked,
          hard_out_ok,
          hard_out_changed,
          hard_out_vetoed,
          item.ok,
          item.changed,
          item.vetoed
      );
    if (hard_out_ones !== item.ones[`MGW_CNT_W-1:0] || hard_out_zeros !== item.zeros[`MGW_CNT_W-1:0])
      $fatal(
          1,
          "tb_lane: hard codeword %0d ones/zeros %0d/%0d, model %0d/%0d",
          hard_checked,
          hard_out_ones,
          hard_out_zeros,
          item.ones,
          item.zeros
      );
    if (hard_out_ones_lo !== item.ones_lo[`MGW_CNT_W-2:0] ||
        hard_out_zeros_lo !== item.zeros_lo[`MGW_CNT_W-2:0])
      $fatal(
          1,
          "tb_lane: hard codeword %0d low-half ones/zeros %0d/%0d, model %0d/%0d",
          hard_checked,
          hard_out_ones_lo,
          hard_out_zeros_lo,
          item.ones_lo,
          item.zeros_lo
      );
    count_lo_counts[1] += (item.ones_lo + item.zeros_lo) > 0 &&
        (item.ones_lo + item.zeros_lo) < (item.ones + item.zeros);
    hard_checked++;
    count_hard_ok += item.ok;
    count_hard_fail += !item.ok;
    count_hard_changed += item.changed;
  endtask

  // Pick the next valid from the current traffic pattern
  function automatic bit traffic(input int pattern);
    case (pattern)
      0: return 1'b1;
      1: return $urandom_range(0, 3) != 0;
      2: return $urandom_range(0, 3) == 0;
      default: return $urandom_range(0, 1);
    endcase
  endfunction

  int pattern;
  int pattern_left;
  bit in_reset;

  initial begin
    rst_n = 1'b0;
    soft_valid = 1'b0;
    hard_valid = 1'b0;
    build_pool();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_lane: reset released, streaming %0d soft and %0d hard codewords", SOFT_ITEMS,
             HARD_ITEMS);

    while (soft_sent < SOFT_ITEMS || hard_sent < HARD_ITEMS || soft_queue.size() > 0
           || hard_queue.size() > 0) begin
      @(negedge clk);
      check_soft();
      check_lr();
      check_hard();

      // Change the traffic pattern now and then
      if (pattern_left == 0) begin
        pattern = $urandom_range(0, 3);
        pattern_left = $urandom_range(1, 40);
      end
      pattern_left--;

      // Reset once in mid-traffic and drop what is in flight
      if (soft_sent == SOFT_ITEMS / 2 && !in_reset && rst_n) begin
        $display("tb_lane: reset in mid-traffic, %0d soft and %0d hard in flight",
                 soft_queue.size(), hard_queue.size());
        rst_n = 1'b0;
        in_reset = 1'b1;
        soft_queue.delete();
        soft_lr_queue.delete();
        hard_queue.delete();
        drive_soft(1'b0);
        drive_hard(1'b0);
        repeat (2) begin
          @(negedge clk);
          if (soft_out_valid !== 1'b0 || hard_out_valid !== 1'b0)
            $fatal(1, "tb_lane: output valid during reset");
        end
        rst_n = 1'b1;
        continue;
      end

      drive_soft(soft_sent < SOFT_ITEMS && traffic(pattern));
      drive_hard(hard_sent < HARD_ITEMS && traffic(pattern));

      if (soft_checked > 0 && soft_checked % 500 == 0 && soft_out_valid)
        $display("tb_lane: %0d soft and %0d hard codewords checked", soft_checked, hard_checked);
    end

    repeat (LAT + 2) begin
      @(negedge clk);
      if (soft_out_valid !== 1'b0 || hard_out_valid !== 1'b0)
        $fatal(1, "tb_lane: output valid after the last codeword");
    end

    $display(
        "tb_lane: soft %0d checked: %0d ok, %0d failed, %0d vetoed, %0d changed, %0d with corrections",
        soft_checked, count_ok, count_fail, count_vetoed, count_changed, count_ones);
    $display("tb_lane: soft scenarios %p, %0d positions b checked (%0d at 128 or above)",
             scenario_count, lr_checked, count_lr_high);
    $display("tb_lane: hard %0d checked: %0d ok, %0d failed, %0d changed", hard_checked,
             count_hard_ok, count_hard_fail, count_hard_changed);

    $display("tb_lane: split first flags %0d soft, %0d hard; forced failures %0d soft, %0d hard",
             count_split[0], count_split[1], count_force[0], count_force[1]);
    $display("tb_lane: corrections in both halves %0d soft, %0d hard", count_lo_counts[0],
             count_lo_counts[1]);

    // Require every outcome to have been seen
    if (count_ok == 0 || count_fail == 0 || count_vetoed == 0 || count_changed == 0
        || count_ones == 0 || count_lr_high == 0)
      $fatal(1, "tb_lane: soft outcomes not all covered");
    if (count_hard_ok == 0 || count_hard_fail == 0 || count_hard_changed == 0)
      $fatal(1, "tb_lane: hard outcomes not all covered");
    if (count_split[0] == 0 || count_split[1] == 0 || count_force[0] == 0 || count_force[1] == 0
        || count_lo_counts[0] == 0 || count_lo_counts[1] == 0)
      $fatal(1, "tb_lane: per-half controls or counts not all covered");

    $display("PASS tb_lane");
    $finish;
  end

endmodule
