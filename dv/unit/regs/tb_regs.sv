// Register file and monitor testbench
`timescale 1ns / 1ps
`include "mgw_defs.vh"

module tb_regs;

  localparam CLK_PERIOD = 10;
  localparam COUNTERS = `MGW_COUNTERS;
  localparam COUNT_W = 48;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam SAT_IRQ_DELAY = 3;
  localparam MAX_CYCLES = 400000;

  // Register map
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_BUILD = 12'h004;
  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_SCALE = 12'h00C;
  localparam [11:0] ADDR_WEIGHTS = 12'h010;
  localparam [11:0] ADDR_THRESH = 12'h014;
  localparam [11:0] ADDR_COMMIT = 12'h018;
  localparam [11:0] ADDR_ITER56 = 12'h01C;
  localparam [11:0] ADDR_ACT_CTRL = 12'h020;
  localparam [11:0] ADDR_ACT_SCALE = 12'h024;
  localparam [11:0] ADDR_ACT_WEIGHTS = 12'h028;
  localparam [11:0] ADDR_ACT_THRESH = 12'h02C;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h030;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam [11:0] ADDR_SNAPSHOT = 12'h038;
  localparam [11:0] ADDR_ACT_ITER56 = 12'h03C;
  localparam [11:0] ADDR_COUNTER_BASE = 12'h040;
  localparam [11:0] ADDR_COUNTER_LAST = 12'h0FC;
  localparam [11:0] ADDR_ENC_CTRL = 12'h100;

  // Values from the register table
  localparam [31:0] ID_VALUE = 32'h4D475746;
  localparam [31:0] BUILD_SOFT = 32'h0003_1000;
  localparam [31:0] BUILD_HARD = 32'h0003_1001;
  localparam [31:0] RESET_CTRL = 32'h0000_0144;
  localparam [31:0] RESET_ITER56 = 32'h0D0C_0808;
  localparam [31:0] RESET_SCALE = 32'h0000_0007;
  localparam [31:0] RESET_WEIGHTS = 32'h0806_0505;
  localparam [31:0] RESET_THRESH = 32'h0D0B_0706;

  // Event codes for hooks
  localparam EV_FRAME_IN = 0;
  localparam EV_DROP_SOF = 1;
  localparam EV_DROP_DECODE = 2;
  localparam EV_FRAMING = 3;
  localparam EV_FRAME_OUT = 4;
  localparam EV_UNCORR = 5;
  localparam EV_HALF = 6;
  localparam EV_CORR = 7;
  localparam EV_ENC_FRAME = 8;
  localparam EV_ENC_FRAMING = 9;
  localparam EV_CHAIN_BREAK = 10;
  localparam EV_DROP_EGRESS = 11;
  localparam EVENT_KINDS = 12;

  // Counters of iterations 5 and 6
  localparam CNT_FAIL_ITER5 = 18;
  localparam CNT_FAIL_ITER6 = 19;
  localparam CNT_VETO_ITER5 = 20;
  localparam CNT_VETO_ITER6 = 21;
  localparam CNT_CHAIN_BREAKS = 22;
  localparam CNT_DROP_EGRESS = 23;
  localparam ITERATIONS = 6;

  // Clock and resets
  logic clk = 1'b0;
  logic presetn = 1'b0;
  logic presetn_q = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = 12'd0;
  logic [31:0] pwdata = 32'd0;
  logic [3:0] pstrb = 4'd0;
  logic [2:0] pprot = 3'd0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // Configuration handshake and interrupt
  wire [`MGW_CFG_W-1:0] cfg_next;
  logic cfg_take = 1'b0;
  wire irq;
  wire enc_stair;

  // Events
  logic ev_frame_in = 1'b0;
  logic ev_drop_sof = 1'b0;
  logic ev_drop_decode = 1'b0;
  logic [1:0] ev_framing_err = 2'd0;
  logic ev_frame_out = 1'b0;
  logic ev_uncorrectable = 1'b0;
  logic ev_half_valid = 1'b0;
  logic [2:0] ev_half_iter = 3'd0;
  logic [`MGW_CNT_W-1:0] ev_half_fails = '0;
  logic [`MGW_CNT_W-1:0] ev_half_vetoes = '0;
  logic ev_corr_valid = 1'b0;
  logic [`MGW_CORR_W-1:0] ev_corr_ones = '0;
  logic [`MGW_CORR_W-1:0] ev_corr_zeros = '0;
  logic ev_enc_frame = 1'b0;
  logic [1:0] ev_enc_framing_err = 2'd0;
  logic ev_chain_break = 1'b0;
  logic ev_drop_egress = 1'b0;

  wire snapshot;
  wire [COUNTERS*COUNT_W-1:0] snap_counters;
  wire sat_event;

  mgw_mon u_mon (
      .clk               (clk),
      .presetn           (presetn),
      .ev_frame_in       (ev_frame_in),
      .ev_drop_sof       (ev_drop_sof),
      .ev_drop_decode    (ev_drop_decode),
      .ev_framing_err    (ev_framing_err),
      .ev_frame_out      (ev_frame_out),
      .ev_uncorrectable  (ev_uncorrectable),
      .ev_half_valid     (ev_half_valid),
      .ev_half_iter      (ev_half_iter),
      .ev_half_fails     (ev_half_fails),
      .ev_half_vetoes    (ev_half_vetoes),
      .ev_corr_valid     (ev_corr_valid),
      .ev_corr_ones      (ev_corr_ones),
      .ev_corr_zeros     (ev_corr_zeros),
      .ev_enc_frame      (ev_enc_frame),
      .ev_enc_framing_err(ev_enc_framing_err),
      .ev_chain_break    (ev_chain_break),
      .ev_drop_egress    (ev_drop_egress),
      .snapshot          (snapshot),
      .snap_counters     (snap_counters),
      .sat_event         (sat_event)
  );

  mgw_regs #(
      .HARD(0)
  ) u_regs (
      .clk           (clk),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .cfg_next      (cfg_next),
      .cfg_take      (cfg_take),
      .commit_in     (1'b0),
      .snapshot      (snapshot),
      .snap_counters (snap_counters),
      .ev_drop       (ev_drop_sof | ev_drop_decode | ev_drop_egress),
      .ev_framing    (|ev_framing_err),
      .ev_uncorr     (ev_uncorrectable),
      .ev_sat        (sat_event),
      .ev_enc_framing(|ev_enc_framing_err),
      .ev_chain_break(ev_chain_break),
      .enc_stair     (enc_stair),
      .irq           (irq)
  );

  // Hard build, for its BUILD word
  wire [          31:0] prdata_hard;
  wire                  pready_hard;
  wire                  pslverr_hard;
  wire [`MGW_CFG_W-1:0] cfg_next_hard;
  wire                  snapshot_hard;
  wire                  irq_hard;
  wire                  enc_stair_hard;

  mgw_regs #(
      .HARD(1)
  ) u_regs_hard (
      .clk           (clk),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata_hard),
      .pready        (pready_hard),
      .pslverr       (pslverr_hard),
      .cfg_next      (cfg_next_hard),
      .cfg_take      (cfg_take),
      .commit_in     (1'b0),
      .snapshot      (snapshot_hard),
      .snap_counters (snap_counters),
      .ev_drop       (ev_drop_sof | ev_drop_decode | ev_drop_egress),
      .ev_framing    (|ev_framing_err),
      .ev_uncorr     (ev_uncorrectable),
      .ev_sat        (sat_event),
      .ev_enc_framing(|ev_enc_framing_err),
      .ev_chain_break(ev_chain_break),
      .enc_stair     (enc_stair_hard),
      .irq           (irq_hard)
  );

  // Reference state
  typedef struct packed {
    logic stair;
    logic mode;
    logic [2:0] iters;
    logic [2:0] window;
    logic es;
    logic [7:0] scale;
    logic [4:0] w1;
    logic [4:0] w2;
    logic [4:0] w3;
    logic [4:0] w4;
    logic [5:0] t1;
    logic [5:0] t2;
    logic [5:0] t3;
    logic [5:0] t4;
    logic [4:0] w5;
    logic [4:0] w6;
    logic [5:0] t5;
    logic [5:0] t6;
  } config_t;

  config_t ref_shadow;
  config_t ref_active;
  logic ref_pending;
  logic ref_enc;
  logic [`MGW_IRQ_W-1:0] ref_status;
  logic [`MGW_IRQ_W-1:0] ref_enable;
  logic [COUNT_W-1:0] ref_count[COUNTERS];
  logic [COUNT_W-1:0] ref_snap[COUNTERS];
  logic [COUNTERS-1:0] ref_saturated;
  logic [SAT_IRQ_DELAY-1:0] ref_sat_delay;

  // Test controls
  bit checks_on = 1'b0;
  bit traffic_on = 1'b0;
  int traffic_percent = 25;
  int take_percent = 0;
  bit in_reset_access = 1'b0;
  bit access_hook_armed = 1'b0;
  bit setup_hook_armed = 1'b0;
  bit hook_take = 1'b0;
  logic [EVENT_KINDS-1:0] hook_events = '0;
  int cycle = 0;
  int reads_checked = 0;
  int writes_done = 0;

  // Keep the three most significant ones by dropping low ones
  function automatic logic [7:0] ref_keep_ones(input logic [7:0] value);
    logic [7:0] kept;
    kept = value;
    while ($countones(kept) > 3) kept = kept & (kept - 8'd1);
    return kept;
  endfunction

  // Clamp the iteration count against the written mode
  function automatic logic [2:0] ref_iters(input logic [2:0] value, input logic mode);
    int limit;
    limit = mode ? 6 : 4;
    if (value == 3'd0) return 3'd1;
    if (value > limit) return 3'(limit);
    return value;
  endfunction

  // Clamp the window against the written mode
  function automatic logic [2:0] ref_window(input logic [2:0] value, input logic mode);
    int limit;
    limit = mode ? 6 : 4;
    return (value > limit) ? 3'(limit) : value;
  endfunction

  // Reset configuration from the register table
  function automatic config_t reset_config();
    config_t c;
    c.stair = 1'b0;
    c.mode = 1'b0;
    c.iters = 3'd4;
    c.window = 3'd4;
    c.es = 1'b1;
    c.scale = 8'h07;
    c.w1 = 5'd5;
    c.w2 = 5'd5;
    c.w3 = 5'd6;
    c.w4 = 5'd8;
    c.t1 = 6'd6;
    c.t2 = 6'd7;
    c.t3 = 6'd11;
    c.t4 = 6'd13;
    c.w5 = 5'd8;
    c.w6 = 5'd8;
    c.t5 = 6'd12;
    c.t6 = 6'd13;
    return c;
  endfunction

  // Pack a configuration into the frame record layout
  function automatic logic [`MGW_CFG_W-1:0] pack_config(input config_t c);
    logic [`MGW_CFG_W-1:0] v;
    v = '0;
    v[`MGW_CFG_ITERS] = c.iters;
    v[`MGW_CFG_WINDOW] = c.window;
    v[`MGW_CFG_ES] = c.es;
    v[`MGW_CFG_SCALE] = c.scale;
    v[`MGW_CFG_W1] = c.w1;
    v[`MGW_CFG_W2] = c.w2;
    v[`MGW_CFG_W3] = c.w3;
    v[`MGW_CFG_W4] = c.w4;
    v[`MGW_CFG_T1] = c.t1;
    v[`MGW_CFG_T2] = c.t2;
    v[`MGW_CFG_T3] = c.t3;
    v[`MGW_CFG_T4] = c.t4;
    v[`MGW_CFG_MODE] = c.mode;
    v[`MGW_CFG_W5] = c.w5;
    v[`MGW_CFG_W6] = c.w6;
    v[`MGW_CFG_T5] = c.t5;
    v[`MGW_CFG_T6] = c.t6;
    v[`MGW_CFG_STAIR] = c.stair;
    return v;
  endfunction

  // Register words of a configuration
  function automatic logic [31:0] ctrl_word(input config_t c);
    return {23'd0, c.es, c.mode, c.window, c.stair, c.iters};
  endfunction

  function automatic logic [31:0] weights_word(input config_t c);
    return {3'd0, c.w4, 3'd0, c.w3, 3'd0, c.w2, 3'd0, c.w1};
  endfunction

  function automatic logic [31:0] thresh_word(input config_t c);
    return {2'd0, c.t4, 2'd0, c.t3, 2'd0, c.t2, 2'd0, c.t1};
  endfunction

  function automatic logic [31:0] iter56_word(input config_t c);
    return {2'd0, c.t6, 2'd0, c.t5, 3'd0, c.w6, 3'd0, c.w5};
  endfunction

  // Expected read word and error flag
  function automatic logic [32:0] expected_read(input logic [11:0] addr);
    int index;
    case (addr)
      ADDR_ID: return {1'b0, ID_VALUE};
      ADDR_BUILD: return {1'b0, BUILD_SOFT};
      ADDR_CTRL: return {1'b0, ctrl_word(ref_shadow)};
      ADDR_SCALE: return {1'b0, 24'd0, ref_shadow.scale};
      ADDR_WEIGHTS: return {1'b0, weights_word(ref_shadow)};
      ADDR_THRESH: return {1'b0, thresh_word(ref_shadow)};
      ADDR_COMMIT: return {1'b0, 31'd0, ref_pending};
      ADDR_ITER56: return {1'b0, iter56_word(ref_shadow)};
      ADDR_ACT_CTRL: return {1'b0, ctrl_word(ref_active)};
      ADDR_ACT_SCALE: return {1'b0, 24'd0, ref_active.scale};
      ADDR_ACT_WEIGHTS: return {1'b0, weights_word(ref_active)};
      ADDR_ACT_THRESH: return {1'b0, thresh_word(ref_active)};
      ADDR_IRQ_STATUS: return {1'b0, 26'd0, ref_status};
      ADDR_IRQ_ENABLE: return {1'b0, 26'd0, ref_enable};
      ADDR_ENC_CTRL: return {1'b0, 31'd0, ref_enc};
      ADDR_SNAPSHOT: return 33'd0;
      ADDR_ACT_ITER56: return {1'b0, iter56_word(ref_active)};
      default: begin
        if (addr >= ADDR_COUNTER_BASE && addr <= ADDR_COUNTER_LAST && addr[1:0] == 2'd0) begin
          index = (addr - 12'h040) / 8;
          if (addr[2]) return {1'b0, 16'd0, ref_snap[index][47:32]};
          return {1'b0, ref_snap[index][31:0]};
        end
        return {1'b1, 32'd0};
      end
    endcase
  endfunction

  // Apply a write to the reference shadow state
  function automatic void ref_write(input logic [11:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb, inout config_t c,
                                    inout logic [`MGW_IRQ_W-1:0] enable, inout logic enc);
    case (addr)
      ADDR_CTRL: begin
        if (strb[0]) begin
          c.stair  = data[3];
          c.mode   = data[7] && !data[3];
          c.iters  = ref_iters(data[2:0], data[7] && !data[3]);
          c.window = ref_window(data[6:4], data[7] && !data[3]);
        end
        if (strb[1]) c.es = data[8];
      end
      ADDR_SCALE: if (strb[0]) c.scale = ref_keep_ones(data[7:0]);
      ADDR_WEIGHTS: begin
        if (strb[0]) c.w1 = ref_keep_ones({3'd0, data[4:0]});
        if (strb[1]) c.w2 = ref_keep_ones({3'd0, data[12:8]});
        if (strb[2]) c.w3 = ref_keep_ones({3'd0, data[20:16]});
        if (strb[3]) c.w4 = ref_keep_ones({3'd0, data[28:24]});
      end
      ADDR_THRESH: begin
        if (strb[0]) c.t1 = data[5:0];
        if (strb[1]) c.t2 = data[13:8];
        if (strb[2]) c.t3 = data[21:16];
        if (strb[3]) c.t4 = data[29:24];
      end
      ADDR_ITER56: begin
        if (strb[0]) c.w5 = ref_keep_ones({3'd0, data[4:0]});
        if (strb[1]) c.w6 = ref_keep_ones({3'd0, data[12:8]});
        if (strb[2]) c.t5 = data[21:16];
        if (strb[3]) c.t6 = data[29:24];
      end
      ADDR_IRQ_ENABLE: if (strb[0]) enable = data[`MGW_IRQ_W-1:0];
      ADDR_ENC_CTRL: if (strb[0]) enc = data[0];
      default: ;
    endcase
  endfunction

  // Increment of a counter from this cycle's events
  function automatic logic [COUNT_W-1:0] event_amount(input int index);
    case (index)
      0: return ev_frame_in;
      1: return ev_drop_sof;
      2: return ev_drop_decode;
      3: return ev_framing_err;
      4: return ev_frame_out;
      5: return ev_uncorrectable;
      6: return ev_corr_valid ? ev_corr_ones : 0;
      7: return ev_corr_valid ? ev_corr_zeros : 0;
      16: return ev_enc_frame;
      17: return ev_enc_framing_err;
      CNT_FAIL_ITER5: return (ev_half_valid && ev_half_iter == 3'd4) ? ev_half_fails : 0;
      CNT_FAIL_ITER6: return (ev_half_valid && ev_half_iter == 3'd5) ? ev_half_fails : 0;
      CNT_VETO_ITER5: return (ev_half_valid && ev_half_iter == 3'd4) ? ev_half_vetoes : 0;
      CNT_VETO_ITER6: return (ev_half_valid && ev_half_iter == 3'd5) ? ev_half_vetoes : 0;
      CNT_CHAIN_BREAKS: return ev_chain_break;
      CNT_DROP_EGRESS: return ev_drop_egress;
      default: begin
        if (!ev_half_valid) return 0;
        if (index < 12 && ev_half_iter == index - 8) return ev_half_fails;
        if (index >= 12 && ev_half_iter == index - 12) return ev_half_vetoes;
        return 0;
      end
    endcase
  endfunction

  // Reference model and per-cycle checks
  always @(posedge clk) begin : reference
    config_t next_shadow;
    config_t next_active;
    logic next_pending;
    logic next_enc;
    logic [`MGW_IRQ_W-1:0] next_enable;
    logic [`MGW_IRQ_W-1:0] next_status;
    logic [`MGW_IRQ_W-1:0] irq_events;
    logic [COUNT_W:0] sum;
    logic [COUNTERS-1:0] newly_saturated;
    bit write_access;

    cycle <= cycle + 1;
    presetn_q <= presetn;
    if (cycle > MAX_CYCLES) $fatal(1, "timeout after %0d cycles", cycle);

    // Check outputs that depend on state only
    if (checks_on) begin
      if (pready !== presetn_q) $fatal(1, "pready is %b in cycle %0d", pready, cycle);
      if (cfg_next !== (ref_pending ? pack_config(ref_shadow) : pack_config(ref_active)))
        $fatal(
            1,
            "cfg_next %h, expected %h (pending %b) in cycle %0d",
            cfg_next,
            ref_pending ? pack_config(
                ref_shadow
            ) : pack_config(
                ref_active
            ),
            ref_pending,
            cycle
        );
      if (enc_stair !== ref_enc || enc_stair_hard !== ref_enc)
        $fatal(1, "enc_stair %b, expected %b in cycle %0d", enc_stair, ref_enc, cycle);
      if (irq !== |(ref_status & ref_enable))
        $fatal(
            1,
            "irq %b, expected status %b enable %b in cycle %0d",
            irq,
            ref_status,
            ref_enable,
            cycle
        );
    end

    if (!presetn) begin
      ref_shadow <= reset_config();
      ref_active <= reset_config();
      ref_pending <= 1'b0;
      ref_enc <= 1'b0;
      ref_status <= '0;
      ref_enable <= '0;
      ref_saturated <= '0;
      ref_sat_delay <= '0;
      for (int i = 0; i < COUNTERS; i++) begin
        ref_count[i] <= '0;
        ref_snap[i]  <= '0;
      end
    end else begin
      write_access = psel && penable && pwrite && pready;
      next_shadow  = ref_shadow;
      next_active  = ref_active;
      next_pending = ref_pending;
      next_enable  = ref_enable;
      next_enc     = ref_enc;

      // Configuration writes and commit
      if (write_access) ref_write(paddr, pwdata, pstrb, next_shadow, next_enable, next_enc);
      if (cfg_take && ref_pending) begin
        next_active  = ref_shadow;
        next_pending = 1'b0;
      end
      if (write_access && paddr == ADDR_COMMIT && pstrb[0] && pwdata[0]) next_pending = 1'b1;

      // Snapshot before this cycle's increments
      if (write_access && paddr == ADDR_SNAPSHOT && pstrb[0] && pwdata[0]) begin
        for (int i = 0; i < COUNTERS; i++) ref_snap[i] <= ref_count[i];
      end

      // Count with saturation
      newly_saturated = '0;
      for (int i = 0; i < COUNTERS; i++) begin
        sum = {1'b0, ref_count[i]} + {1'b0, event_amount(i)};
        if (sum > {1'b0, COUNT_MAX}) sum = {1'b0, COUNT_MAX};
        ref_count[i] <= sum[COUNT_W-1:0];
        newly_saturated[i] = (sum[COUNT_W-1:0] == COUNT_MAX) && !ref_saturated[i];
      end
      ref_saturated <= ref_saturated | newly_saturated;
      ref_sat_delay <= {ref_sat_delay[SAT_IRQ_DELAY-2:0], |newly_saturated};

      // Interrupt status, where an event beats a clear
      irq_events = {
        ev_chain_break,
        |ev_enc_framing_err,
        ref_sat_delay[SAT_IRQ_DELAY-1],
        ev_uncorrectable,
        |ev_framing_err,
        ev_drop_sof | ev_drop_decode | ev_drop_egress
      };
      next_status = ref_status;
      if (write_access && paddr == ADDR_IRQ_STATUS && pstrb[0])
        next_status &= ~pwdata[`MGW_IRQ_W-1:0];
      next_status |= irq_events;

      ref_shadow  <= next_shadow;
      ref_active  <= next_active;
      ref_pending <= next_pending;
      ref_enc     <= next_enc;
      ref_enable  <= next_enable;
      ref_status  <= next_status;
    end
  end

  // Drive random events and takes early in each cycle
  always @(posedge clk) begin : traffic
    #2;
    if (traffic_on) begin
      ev_frame_in = ($urandom_range(99) < traffic_percent);
      ev_drop_sof = ($urandom_range(99) < traffic_percent);
      ev_drop_decode = ($urandom_range(99) < traffic_percent);
      ev_framing_err = ($urandom_range(99) < traffic_percent) ? 2'($urandom_range(2, 1)) : 2'd0;
      ev_frame_out = ($urandom_range(99) < traffic_percent);
      ev_uncorrectable = ($urandom_range(99) < traffic_percent);
      ev_half_valid = ($urandom_range(99) < traffic_percent);
      ev_half_iter = $urandom_range(ITERATIONS - 1);
      ev_half_fails = $urandom_range(256);
      ev_half_vetoes = $urandom_range(256);
      ev_corr_valid = ($urandom_range(99) < traffic_percent);
      ev_corr_ones = ($urandom_range(3) == 0) ? $urandom : $urandom_range(65536);
      ev_corr_zeros = ($urandom_range(3) == 0) ? $urandom : $urandom_range(65536);
      ev_enc_frame = ($urandom_range(99) < traffic_percent);
      ev_enc_framing_err = ($urandom_range(99) < traffic_percent) ? 2'($urandom_range(2, 1)) : 2'd0;
      ev_chain_break = ($urandom_range(99) < traffic_percent);
      ev_drop_egress = ($urandom_range(99) < traffic_percent);
    end else begin
      set_events('0);
    end
    cfg_take = ($urandom_range(99) < take_percent);
  end

  // Drive one pulse of each selected event kind
  task automatic set_events(input logic [EVENT_KINDS-1:0] kinds);
    ev_frame_in = kinds[EV_FRAME_IN];
    ev_drop_sof = kinds[EV_DROP_SOF];
    ev_drop_decode = kinds[EV_DROP_DECODE];
    ev_framing_err = kinds[EV_FRAMING];
    ev_frame_out = kinds[EV_FRAME_OUT];
    ev_uncorrectable = kinds[EV_UNCORR];
    ev_half_valid = kinds[EV_HALF];
    ev_half_iter = $urandom_range(ITERATIONS - 1);
    ev_half_fails = kinds[EV_HALF] ? $urandom_range(256) : 0;
    ev_half_vetoes = kinds[EV_HALF] ? $urandom_range(256) : 0;
    ev_corr_valid = kinds[EV_CORR];
    ev_corr_ones = kinds[EV_CORR] ? $urandom_range(65536) : 0;
    ev_corr_zeros = kinds[EV_CORR] ? $urandom_range(65536) : 0;
    ev_enc_frame = kinds[EV_ENC_FRAME];
    ev_enc_framing_err = kinds[EV_ENC_FRAMING];
    ev_chain_break = kinds[EV_CHAIN_BREAK];
    ev_drop_egress = kinds[EV_DROP_EGRESS];
  endtask

  // Run one APB transfer, leaving the bus driven when chained
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input bit chain, output logic [31:0] rdata,
                     output logic error);
    logic [32:0] expected;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = $urandom_range(7);
    if (setup_hook_armed) begin
      set_events(hook_events);
      setup_hook_armed = 1'b0;
    end

    @(negedge clk);
    penable = 1'b1;
    if (access_hook_armed) begin
      set_events(hook_events);
      cfg_take = hook_take;
      access_hook_armed = 1'b0;
    end
    #1;

    // Wait out a reset, during which no transfer completes
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    error = pslverr;
    expected = expected_read(addr);
    if (write) writes_done++;

    // Check the response unless reset cut the access
    if (checks_on && presetn && !in_reset_access) begin
      if (error !== expected[32])
        $fatal(
            1,
            "%s 0x%03h: pslverr %b, expected %b",
            write ? "write" : "read",
            addr,
            error,
            expected[32]
        );
      if (!write && rdata !== expected[31:0])
        $fatal(1, "read 0x%03h: got 0x%08h, expected 0x%08h", addr, rdata, expected[31:0]);
      if (!write) reads_checked++;
    end

    if (!chain) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      paddr = $urandom;
      pwdata = $urandom;
      pstrb = $urandom;
    end
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, strb, 1'b0, rdata, error);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata);
    logic error;
    apb(1'b0, addr, $urandom, $urandom, 1'b0, rdata, error);
  endtask

  task automatic check_reg(input logic [11:0] addr);
    logic [31:0] rdata;
    read_reg(addr, rdata);
  endtask

  // Read every mapped register and both words of every counter
  task automatic check_all();
    logic [11:0] addr;
    for (addr = 12'h000; addr <= ADDR_ACT_ITER56; addr += 4) check_reg(addr);
    for (int i = 0; i < COUNTERS; i++) begin
      check_reg(ADDR_COUNTER_BASE + 12'(8 * i));
      check_reg(ADDR_COUNTER_BASE + 12'(8 * i + 4));
    end
    check_reg(ADDR_ENC_CTRL);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    @(posedge clk);
    #2;
    presetn = 1'b0;
    repeat (cycles) @(posedge clk);
    #2;
    presetn = 1'b1;
  endtask

  // Place a counter value directly into the monitor
  task automatic deposit(input int index, input logic [COUNT_W-1:0] value, input bit carry);
    logic [23:0] high;
    high = carry ? value[47:24] - 24'd1 : value[47:24];
    case (index)
      0: begin
        u_mon.u_counters.g_counter[0].low_reg   = value[23:0];
        u_mon.u_counters.g_counter[0].high_reg  = high;
        u_mon.u_counters.g_counter[0].carry_reg = carry;
      end
      6: begin
        u_mon.u_counters.g_counter[6].low_reg   = value[23:0];
        u_mon.u_counters.g_counter[6].high_reg  = high;
        u_mon.u_counters.g_counter[6].carry_reg = carry;
      end
      9: begin
        u_mon.u_counters.g_counter[9].low_reg   = value[23:0];
        u_mon.u_counters.g_counter[9].high_reg  = high;
        u_mon.u_counters.g_counter[9].carry_reg = carry;
      end
      17: begin
        u_mon.u_counters.g_counter[17].low_reg   = value[23:0];
        u_mon.u_counters.g_counter[17].high_reg  = high;
        u_mon.u_counters.g_counter[17].carry_reg = carry;
      end
      21: begin
        u_mon.u_counters.g_counter[21].low_reg   = value[23:0];
        u_mon.u_counters.g_counter[21].high_reg  = high;
        u_mon.u_counters.g_counter[21].carry_reg = carry;
      end
      default: $fatal(1, "no deposit path for counter %0d", index);
    endcase
    ref_count[index] = value;
  endtask

  task automatic snapshot_now();
    write_reg(ADDR_SNAPSHOT, 32'h1, 4'h1);
    idle(2);
  endtask

  logic [11:0] expected_read_only[] = '{
      12'h000,
      12'h004,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h040,
      12'h044,
      12'h0B8,
      12'h0BC,
      12'h0C0,
      12'h0C4,
      12'h0C8,
      12'h0CC,
      12'h03C,
      12'h0D0,
      12'h0E8,
      12'h0EC,
      12'h0F8,
      12'h0FC
  };

  // Arm a take and events for the access cycle of the next transfer
  task automatic hook_at_access(input bit take, input logic [EVENT_KINDS-1:0] kinds);
    hook_take = take;
    hook_events = kinds;
    access_hook_armed = 1'b1;
  endtask

  // Arm events for the setup cycle of the next transfer
  task automatic hook_at_setup(input logic [EVENT_KINDS-1:0] kinds);
    hook_events = kinds;
    setup_hook_armed = 1'b1;
  endtask

  // Pulse a take with no transfer beside it
  task automatic take_once();
    @(posedge clk);
    #3;
    cfg_take = 1'b1;
    @(posedge clk);
    #3;
    cfg_take = 1'b0;
    idle(1);
  endtask

  // Pulse one half-iteration report of iteration index iter (0 to 5)
  task automatic pulse_half(input int iter, input int fails, input int vetoes);
    @(negedge clk);
    ev_half_valid  = 1'b1;
    ev_half_iter   = 3'(iter);
    ev_half_fails  = `MGW_CNT_W'(fails);
    ev_half_vetoes = `MGW_CNT_W'(vetoes);
    @(posedge clk);
    #3;
    ev_half_valid  = 1'b0;
    ev_half_fails  = '0;
    ev_half_vetoes = '0;
  endtask

  // Read both words of a counter snapshot and compare them with a count
  task automatic expect_count(input int index, input logic [COUNT_W-1:0] count);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(ADDR_COUNTER_BASE + 12'(8 * index), low);
    read_reg(ADDR_COUNTER_BASE + 12'(8 * index + 4), high);
    if ({high[15:0], low} !== count || high[31:16] !== 16'd0)
      $fatal(1, "counter %0d reads 0x%08h_%08h, expected %0d", index, high, low, count);
  endtask

  // Run the whole sequence
  initial begin
    logic [31:0] rdata;
    logic error;
    logic [11:0] addr;
    logic [31:0] value;
    logic [3:0] strb;
    logic [11:0] unmapped[$];

    $display("tb_regs: start");

    // Reset values
    $display("tb_regs: reset values");
    apply_reset(4);
    checks_on = 1'b1;
    idle(2);
    check_all();
    read_reg(ADDR_ID, rdata);
    if (rdata !== ID_VALUE) $fatal(1, "ID reads 0x%08h", rdata);

    // Read BUILD of the hard build beside the soft one
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ADDR_BUILD;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (prdata !== BUILD_SOFT) $fatal(1, "soft BUILD reads 0x%08h", prdata);
    if (prdata_hard !== BUILD_HARD) $fatal(1, "hard BUILD reads 0x%08h", prdata_hard);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== RESET_CTRL) $fatal(1, "CTRL resets to 0x%08h", rdata);
    read_reg(ADDR_SCALE, rdata);
    if (rdata !== RESET_SCALE) $fatal(1, "SCALE resets to 0x%08h", rdata);
    read_reg(ADDR_WEIGHTS, rdata);
    if (rdata !== RESET_WEIGHTS) $fatal(1, "WEIGHTS resets to 0x%08h", rdata);
    read_reg(ADDR_THRESH, rdata);
    if (rdata !== RESET_THRESH) $fatal(1, "THRESH resets to 0x%08h", rdata);
    read_reg(ADDR_ACT_WEIGHTS, rdata);
    if (rdata !== RESET_WEIGHTS) $fatal(1, "ACT_WEIGHTS resets to 0x%08h", rdata);
    read_reg(ADDR_ITER56, rdata);
    if (rdata !== RESET_ITER56) $fatal(1, "ITER56 resets to 0x%08h", rdata);
    read_reg(ADDR_ACT_ITER56, rdata);
    if (rdata !== RESET_ITER56) $fatal(1, "ACT_ITER56 resets to 0x%08h", rdata);
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata !== RESET_CTRL) $fatal(1, "ACT_CTRL resets to 0x%08h", rdata);

    // Three most significant ones
    $display("tb_regs: three-ones rule on scale and weights");
    write_reg(ADDR_SCALE, 32'h13);
    read_reg(ADDR_SCALE, rdata);
    if (rdata !== 32'h13) $fatal(1, "SCALE 0x13 reads 0x%08h", rdata);
    write_reg(ADDR_SCALE, 32'hFF);
    read_reg(ADDR_SCALE, rdata);
    if (rdata !== 32'hE0) $fatal(1, "SCALE 0xFF reads 0x%08h", rdata);
    write_reg(ADDR_SCALE, 32'h00);
    read_reg(ADDR_SCALE, rdata);
    if (rdata !== 32'h00) $fatal(1, "SCALE 0x00 reads 0x%08h", rdata);
    write_reg(ADDR_WEIGHTS, 32'h1F13_0F1B);
    read_reg(ADDR_WEIGHTS, rdata);
    if (rdata !== 32'h1C13_0E1A) $fatal(1, "WEIGHTS 0x1F130F1B reads 0x%08h", rdata);
    for (int v = 0; v < 256; v++) begin
      write_reg(ADDR_SCALE, v);
      check_reg(ADDR_SCALE);
    end
    for (int v = 0; v < 32; v++) begin
      write_reg(ADDR_WEIGHTS, {3'd0, 5'(v), 3'd0, 5'(v + 7), 3'd0, 5'(v + 13), 3'd0, 5'(v + 21)});
      check_reg(ADDR_WEIGHTS);
    end

    // Clamping of iterations and window in both modes
    $display("tb_regs: iteration and window clamping in both modes");
    for (int v = 0; v < 256; v++) begin
      write_reg(ADDR_CTRL, {23'd0, 1'(v), 1'(v >> 7), 3'(v >> 3), 1'b0, 3'(v)});
      check_reg(ADDR_CTRL);
    end
    write_reg(ADDR_CTRL, 32'h0000_0070);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0041) $fatal(1, "CTRL 0x070 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0137);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0134) $fatal(1, "CTRL 0x137 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_00F7);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_00E6) $fatal(1, "CTRL 0x0F7 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_01F0);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_01E1) $fatal(1, "CTRL 0x1F0 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_01D5);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_01D5) $fatal(1, "CTRL 0x1D5 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0155);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0144) $fatal(1, "CTRL 0x155 reads 0x%08h", rdata);

    // Byte writes of CTRL: the mode moves with byte 0 only
    $display("tb_regs: byte writes of CTRL with and without the mode bit");
    write_reg(ADDR_CTRL, 32'h0000_01E6);
    write_reg(ADDR_CTRL, 32'h0000_0000, 4'h2);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_00E6) $fatal(1, "CTRL byte 1 write of 0 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'hFFFF_FE00, 4'hE);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_00E6) $fatal(1, "CTRL upper-byte write reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0166, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0044) $fatal(1, "CTRL byte 0 write of 0x66 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_01FF, 4'h2);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0144) $fatal(1, "CTRL byte 1 write of 0x1FF reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_00E6, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_01E6) $fatal(1, "CTRL byte 0 write of 0xE6 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0080, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0181) $fatal(1, "CTRL byte 0 write of 0x80 reads 0x%08h", rdata);
    for (int n = 0; n < 200; n++) begin
      write_reg(ADDR_CTRL, $urandom, $urandom);
      check_reg(ADDR_CTRL);
    end

    // Staircase bit: bit 7 cleared and the limit of 4 kept
    $display("tb_regs: staircase bit and its clamp");
    write_reg(ADDR_CTRL, 32'h0000_01FF);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_014C) $fatal(1, "CTRL 0x1FF reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_00EE, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_014C) $fatal(1, "CTRL byte 0 write of 0xEE reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0008, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0109) $fatal(1, "CTRL byte 0 write of 0x08 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_002B, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_012B) $fatal(1, "CTRL byte 0 write of 0x2B reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0000, 4'h2);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_002B) $fatal(1, "CTRL byte 1 write keeps 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_00E6, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_00E6) $fatal(1, "CTRL leaving the staircase bit reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0066, 4'h1);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0044) $fatal(1, "CTRL byte 0 write of 0x66 reads 0x%08h", rdata);
    for (int v = 0; v < 512; v++) begin
      write_reg(ADDR_CTRL, 32'(v), 4'(1 + (v >> 8)));
      check_reg(ADDR_CTRL);
    end
    write_reg(ADDR_CTRL, 32'h0000_00BB, 4'h1);
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata[3] !== 1'b0) $fatal(1, "ACT_CTRL took the staircase bit without a commit");
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    take_once();
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata !== 32'h0000_013B)
      $fatal(1, "ACT_CTRL after the staircase commit reads 0x%08h", rdata);
    if (cfg_next[`MGW_CFG_STAIR] !== 1'b1 || cfg_next[`MGW_CFG_MODE] !== 1'b0)
      $fatal(1, "cfg_next does not carry the staircase mode alone");
    write_reg(ADDR_CTRL, 32'h0000_0144);
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    take_once();

    // Encoder control: one bit, no commit
    $display("tb_regs: ENC_CTRL");
    read_reg(ADDR_ENC_CTRL, rdata);
    if (rdata !== 32'h0) $fatal(1, "ENC_CTRL resets to 0x%08h", rdata);
    write_reg(ADDR_ENC_CTRL, 32'hFFFF_FFFF);
    read_reg(ADDR_ENC_CTRL, rdata);
    if (rdata !== 32'h1 || enc_stair !== 1'b1)
      $fatal(1, "ENC_CTRL write of ones reads 0x%08h", rdata);
    write_reg(ADDR_ENC_CTRL, 32'h0, 4'hE);
    read_reg(ADDR_ENC_CTRL, rdata);
    if (rdata !== 32'h1) $fatal(1, "ENC_CTRL took a write without pstrb[0]");
    write_reg(ADDR_ENC_CTRL, 32'hFFFF_FFFE, 4'h1);
    read_reg(ADDR_ENC_CTRL, rdata);
    if (rdata !== 32'h0 || enc_stair !== 1'b0) $fatal(1, "ENC_CTRL write of 0 reads 0x%08h", rdata);
    write_reg(ADDR_ENC_CTRL, 32'h1, 4'h1);
    apply_reset(2);
    idle(1);
    read_reg(ADDR_ENC_CTRL, rdata);
    if (rdata !== 32'h0 || enc_stair !== 1'b0)
      $fatal(1, "presetn leaves ENC_CTRL at 0x%08h", rdata);

    // Chain breaks and egress drops reach counters 22 and 23
    $display("tb_regs: counters 22 and 23");
    for (int n = 0; n < 5; n++) begin
      hook_at_access(1'b0, EVENT_KINDS'(1 << EV_CHAIN_BREAK));
      write_reg(ADDR_THRESH, $urandom);
    end
    for (int n = 0; n < 3; n++) begin
      hook_at_access(1'b0, EVENT_KINDS'((1 << EV_DROP_EGRESS) | (1 << EV_FRAME_OUT)));
      write_reg(ADDR_THRESH, $urandom);
    end
    idle(2);
    snapshot_now();
    expect_count(CNT_CHAIN_BREAKS, 5);
    expect_count(CNT_DROP_EGRESS, 3);
    expect_count(1, 0);
    expect_count(4, 3);
    check_all();

    // Weights and thresholds of iterations 5 and 6
    $display("tb_regs: ITER56 fields and strobes");
    write_reg(ADDR_ITER56, 32'hFFFF_FFFF);
    read_reg(ADDR_ITER56, rdata);
    if (rdata !== 32'h3F3F_1C1C) $fatal(1, "ITER56 0xFFFFFFFF reads 0x%08h", rdata);
    write_reg(ADDR_ITER56, 32'h0102_0F13);
    read_reg(ADDR_ITER56, rdata);
    if (rdata !== 32'h0102_0E13) $fatal(1, "ITER56 0x01020F13 reads 0x%08h", rdata);
    write_reg(ADDR_ITER56, 32'h2A15_1B00, 4'h6);
    read_reg(ADDR_ITER56, rdata);
    if (rdata !== 32'h0115_1A13) $fatal(1, "ITER56 strobe 0x6 write reads 0x%08h", rdata);
    write_reg(ADDR_ITER56, 32'h2A00_0007, 4'h9);
    read_reg(ADDR_ITER56, rdata);
    if (rdata !== 32'h2A15_1A07) $fatal(1, "ITER56 strobe 0x9 write reads 0x%08h", rdata);
    read_reg(ADDR_ACT_ITER56, rdata);
    if (rdata !== RESET_ITER56) $fatal(1, "ACT_ITER56 moved without a commit: 0x%08h", rdata);
    for (int v = 0; v < 32; v++) begin
      write_reg(ADDR_ITER56, {2'(v), 6'(v + 5), 2'(v), 6'(v + 40), 3'(v), 5'(v + 11), 3'(v), 5'(v)
                });
      check_reg(ADDR_ITER56);
    end
    for (int n = 0; n < 200; n++) begin
      write_reg(ADDR_ITER56, $urandom, $urandom);
      check_reg(ADDR_ITER56);
    end

    // Random writes with byte strobes
    $display("tb_regs: random writes with byte strobes");
    for (int n = 0; n < 400; n++) begin
      case ($urandom_range(
          5
      ))
        0: addr = ADDR_CTRL;
        1: addr = ADDR_SCALE;
        2: addr = ADDR_WEIGHTS;
        3: addr = ADDR_THRESH;
        4: addr = ADDR_ITER56;
        default: addr = ADDR_IRQ_ENABLE;
      endcase
      write_reg(addr, $urandom, $urandom);
      check_reg(addr);
      if (n % 50 == 0) check_all();
    end

    // Unmapped addresses and read-only registers
    $display("tb_regs: unmapped addresses and read-only writes");
    unmapped = '{
        12'h104,
        12'h108,
        12'h0FD,
        12'h0FE,
        12'h101,
        12'h102,
        12'h103,
        12'h01D,
        12'h01E,
        12'h03D,
        12'h03F,
        12'h0E9,
        12'h0EE,
        12'h0EF,
        12'h1FC,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h009,
        12'h00E,
        12'h041,
        12'h046,
        12'h0BF,
        12'h0CF,
        12'h0C9,
        12'h800,
        12'h808
    };
    for (int n = 0; n < 40; n++) begin
      addr = $urandom_range(12'h104, 12'hFFF);
      unmapped.push_back(addr);
    end
    foreach (unmapped[k]) begin
      apb(1'b1, unmapped[k], $urandom, 4'hF, 1'b0, rdata, error);
      if (error !== 1'b1) $fatal(1, "write to 0x%03h gave no pslverr", unmapped[k]);
      apb(1'b0, unmapped[k], 32'd0, 4'h0, 1'b0, rdata, error);
      if (error !== 1'b1 || rdata !== 32'd0)
        $fatal(1, "read of 0x%03h: pslverr %b data 0x%08h", unmapped[k], error, rdata);
    end
    check_all();
    foreach (expected_read_only[k]) begin
      apb(1'b1, expected_read_only[k], 32'hFFFF_FFFF, 4'hF, 1'b0, rdata, error);
      if (error !== 1'b0)
        $fatal(1, "write to read-only 0x%03h gave pslverr", expected_read_only[k]);
    end
    check_all();

    // Commit and take
    $display("tb_regs: commit, take and their collisions");
    write_reg(ADDR_WEIGHTS, 32'h0102_0304);
    write_reg(ADDR_THRESH, 32'h0304_0506);
    check_reg(ADDR_COMMIT);
    check_reg(ADDR_ACT_WEIGHTS);
    write_reg(ADDR_COMMIT, 32'h0, 4'hF);
    check_reg(ADDR_COMMIT);
    write_reg(ADDR_COMMIT, 32'h1, 4'hE);
    check_reg(ADDR_COMMIT);
    if (ref_pending) $fatal(1, "commit without strobe set pending");
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    read_reg(ADDR_COMMIT, rdata);
    if (rdata !== 32'h1) $fatal(1, "COMMIT pending reads 0x%08h", rdata);
    idle(3);
    take_once();
    check_all();
    read_reg(ADDR_ACT_WEIGHTS, rdata);
    if (rdata !== 32'h0102_0304) $fatal(1, "ACT_WEIGHTS after take reads 0x%08h", rdata);

    // Take without a pending commit leaves active alone
    write_reg(ADDR_SCALE, 32'h07);
    take_once();
    check_all();

    // Commit in the cycle of a take, with and without a pending commit
    hook_at_access(1'b1, '0);
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    check_all();
    if (!ref_pending) $fatal(1, "reference lost the commit");
    write_reg(ADDR_SCALE, 32'h30);
    hook_at_access(1'b1, '0);
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    check_all();
    read_reg(ADDR_ACT_SCALE, rdata);
    if (rdata !== 32'h30) $fatal(1, "ACT_SCALE after take with commit reads 0x%08h", rdata);
    read_reg(ADDR_COMMIT, rdata);
    if (rdata !== 32'h1) $fatal(1, "COMMIT after take with commit reads 0x%08h", rdata);

    // Shadow write in the cycle of a take gives the old shadow
    write_reg(ADDR_SCALE, 32'h0C);
    hook_at_access(1'b1, '0);
    write_reg(ADDR_SCALE, 32'h05);
    check_all();
    read_reg(ADDR_ACT_SCALE, rdata);
    if (rdata !== 32'h0C) $fatal(1, "ACT_SCALE after take with write reads 0x%08h", rdata);
    read_reg(ADDR_SCALE, rdata);
    if (rdata !== 32'h05) $fatal(1, "SCALE after take with write reads 0x%08h", rdata);

    // Commits that change the mode each way, with ITER56 beside them
    $display("tb_regs: commits that change the mode");
    write_reg(ADDR_CTRL, 32'h0000_0144);
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    take_once();
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata !== 32'h0000_0144) $fatal(1, "ACT_CTRL after a commit of 0x144 reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_00D5);
    write_reg(ADDR_ITER56, 32'h1213_0C09);
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata[7] !== 1'b0) $fatal(1, "ACT_CTRL took the mode before a take: 0x%08h", rdata);
    take_once();
    check_all();
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata !== 32'h0000_00D5) $fatal(1, "ACT_CTRL after a commit to mode 1 reads 0x%08h", rdata);
    read_reg(ADDR_ACT_ITER56, rdata);
    if (rdata !== 32'h1213_0C09) $fatal(1, "ACT_ITER56 after the commit reads 0x%08h", rdata);
    write_reg(ADDR_CTRL, 32'h0000_0077, 4'h1);
    write_reg(ADDR_ITER56, 32'h0000_1000, 4'h2);
    hook_at_access(1'b1, '0);
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata !== 32'h0000_00D5)
      $fatal(1, "a commit beside a take changed ACT_CTRL: 0x%08h", rdata);
    take_once();
    check_all();
    read_reg(ADDR_ACT_CTRL, rdata);
    if (rdata !== 32'h0000_0044) $fatal(1, "ACT_CTRL after a commit to mode 0 reads 0x%08h", rdata);
    read_reg(ADDR_ACT_ITER56, rdata);
    if (rdata !== 32'h1213_1009)
      $fatal(1, "ACT_ITER56 after the second commit reads 0x%08h", rdata);

    // Random takes under random writes and commits
    take_percent = 10;
    for (int n = 0; n < 300; n++) begin
      case ($urandom_range(
          6
      ))
        0: addr = ADDR_CTRL;
        1: addr = ADDR_SCALE;
        2: addr = ADDR_WEIGHTS;
        3: addr = ADDR_THRESH;
        4: addr = ADDR_ITER56;
        default: addr = ADDR_COMMIT;
      endcase
      write_reg(addr, $urandom, $urandom);
      if (n % 30 == 0) check_all();
    end
    take_percent = 0;
    idle(2);
    check_all();

    // Counters under random traffic with snapshots
    $display("tb_regs: counters and snapshots under random traffic");
    traffic_on = 1'b1;
    for (int n = 0; n < 12; n++) begin
      idle($urandom_range(50, 400));
      snapshot_now();
      check_all();
    end
    traffic_percent = 90;
    for (int n = 0; n < 6; n++) begin
      idle($urandom_range(100, 600));
      write_reg(ADDR_SNAPSHOT, 32'h1, 4'h1);
      check_all();
    end
    traffic_percent = 25;
    traffic_on = 1'b0;
    idle(3);

    // Snapshot against increments next to it
    $display("tb_regs: snapshot beside an increment");
    snapshot_now();
    check_all();
    hook_at_access(1'b0, {EVENT_KINDS{1'b1}});
    write_reg(ADDR_SNAPSHOT, 32'h1, 4'h1);
    check_all();
    hook_at_setup({EVENT_KINDS{1'b1}});
    write_reg(ADDR_SNAPSHOT, 32'h1, 4'h1);
    check_all();
    write_reg(ADDR_SNAPSHOT, 32'h0, 4'hF);
    write_reg(ADDR_SNAPSHOT, 32'h1, 4'hE);
    check_all();
    snapshot_now();
    check_all();

    // Snapshot followed at once by a read
    apb(1'b1, ADDR_SNAPSHOT, 32'h1, 4'h1, 1'b1, rdata, error);
    apb(1'b0, ADDR_COUNTER_BASE, 32'h0, 4'h0, 1'b1, rdata, error);
    apb(1'b0, ADDR_COUNTER_BASE + 12'h004, 32'h0, 4'h0, 1'b0, rdata, error);

    // Interrupt set, clear and mask
    $display("tb_regs: interrupt set, clear and mask");
    write_reg(ADDR_IRQ_STATUS, 32'h3F);
    for (int bit_index = 0; bit_index < `MGW_IRQ_W; bit_index++) begin
      if (bit_index == 3) continue;
      write_reg(ADDR_IRQ_ENABLE, 32'h1 << bit_index);
      case (bit_index)
        0: hook_at_access(1'b0, EVENT_KINDS'(1 << EV_DROP_SOF));
        1: hook_at_access(1'b0, EVENT_KINDS'(1 << EV_FRAMING));
        2: hook_at_access(1'b0, EVENT_KINDS'(1 << EV_UNCORR));
        4: hook_at_access(1'b0, EVENT_KINDS'(1 << EV_ENC_FRAMING));
        default: hook_at_access(1'b0, EVENT_KINDS'(1 << EV_CHAIN_BREAK));
      endcase
      write_reg(ADDR_THRESH, $urandom);
      idle(2);
      if (irq !== 1'b1) $fatal(1, "irq not raised by status bit %0d", bit_index);
      write_reg(ADDR_IRQ_ENABLE, 32'h0);
      if (irq !== 1'b0) $fatal(1, "irq not masked for status bit %0d", bit_index);
      write_reg(ADDR_IRQ_ENABLE, 32'h3F);
      write_reg(ADDR_IRQ_STATUS, 32'h1 << bit_index);
      check_reg(ADDR_IRQ_STATUS);
    end
    hook_at_access(1'b0, EVENT_KINDS'(1 << EV_DROP_EGRESS));
    write_reg(ADDR_IRQ_STATUS, 32'h3F);
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata !== 32'h1) $fatal(1, "egress drop beside a clear: IRQ_STATUS reads 0x%08h", rdata);
    hook_at_access(1'b0, EVENT_KINDS'(1 << EV_CHAIN_BREAK));
    write_reg(ADDR_IRQ_STATUS, 32'h3F);
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata !== 32'h20) $fatal(1, "chain break beside a clear: IRQ_STATUS reads 0x%08h", rdata);
    hook_at_access(1'b0, EVENT_KINDS'(1 << EV_DROP_DECODE));
    write_reg(ADDR_IRQ_STATUS, 32'h3F);
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata !== 32'h1) $fatal(1, "event beside a clear: IRQ_STATUS reads 0x%08h", rdata);
    hook_at_access(1'b0, EVENT_KINDS'(1 << EV_FRAMING));
    write_reg(ADDR_IRQ_STATUS, 32'h2);
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata !== 32'h3) $fatal(1, "framing beside its clear: IRQ_STATUS reads 0x%08h", rdata);
    hook_at_access(1'b0, EVENT_KINDS'(1 << EV_ENC_FRAMING));
    write_reg(ADDR_IRQ_STATUS, 32'h10);
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata !== 32'h13)
      $fatal(1, "encoder framing beside its clear: IRQ_STATUS reads 0x%08h", rdata);
    write_reg(ADDR_IRQ_STATUS, 32'h10);
    write_reg(ADDR_IRQ_STATUS, 32'h3, 4'hE);
    check_reg(ADDR_IRQ_STATUS);
    write_reg(ADDR_IRQ_STATUS, 32'h3, 4'h1);
    check_reg(ADDR_IRQ_STATUS);
    traffic_on = 1'b1;
    traffic_percent = 5;
    for (int n = 0; n < 200; n++) begin
      if ($urandom_range(1)) write_reg(ADDR_IRQ_STATUS, $urandom);
      else write_reg(ADDR_IRQ_ENABLE, $urandom);
      check_reg(ADDR_IRQ_STATUS);
    end
    traffic_on = 1'b0;
    traffic_percent = 25;
    idle(3);
    write_reg(ADDR_IRQ_STATUS, 32'h3F);

    // Saturation from deposited counts
    $display("tb_regs: carries and saturation from deposited counts");
    write_reg(ADDR_IRQ_ENABLE, 32'h8);
    deposit(0, 48'h0000_00FF_FFFF, 1'b0);
    deposit(6, 48'h0000_FFFF_FF00, 1'b0);
    deposit(9, 48'h1234_56FF_FFF0, 1'b0);
    for (int n = 0; n < 20; n++) begin
      hook_at_access(1'b0, EVENT_KINDS'((1 << EV_FRAME_IN) | (1 << EV_CORR) | (1 << EV_HALF)));
      write_reg(ADDR_THRESH, $urandom);
    end
    idle(3);
    snapshot_now();
    check_all();
    deposit(6, 48'h0001_FFFF_FFFF, 1'b1);
    idle(1);
    snapshot_now();
    check_all();
    deposit(0, COUNT_MAX - 48'd3, 1'b0);
    deposit(6, COUNT_MAX - 48'd200000, 1'b0);
    deposit(9, 48'hFFFF_FEFF_FFF0, 1'b0);
    deposit(17, COUNT_MAX - 48'd5, 1'b0);
    for (int n = 0; n < 12; n++) begin
      hook_at_access(1'b0,
                     EVENT_KINDS'((1 << EV_FRAME_IN) | (1 << EV_CORR) | (1 << EV_ENC_FRAMING)));
      write_reg(ADDR_SNAPSHOT, 32'h1, 4'h1);
      check_all();
      if (n == 6) write_reg(ADDR_IRQ_STATUS, 32'h8);
    end
    deposit(9, COUNT_MAX - 48'd20, 1'b1);
    deposit(21, COUNT_MAX - 48'd30, 1'b0);
    traffic_on = 1'b1;
    traffic_percent = 60;
    idle(200);
    traffic_on = 1'b0;
    idle(3);
    snapshot_now();
    check_all();
    for (int i = 0; i < COUNTERS; i++) begin
      if (i == 0 || i == 6 || i == 9 || i == 17 || i == 21) begin
        if (ref_snap[i] !== COUNT_MAX)
          $fatal(1, "counter %0d did not saturate in the reference", i);
      end
    end
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata[3] !== 1'b1) $fatal(1, "saturation left IRQ_STATUS at 0x%08h", rdata);
    write_reg(ADDR_IRQ_STATUS, 32'h8);
    traffic_on = 1'b1;
    idle(100);
    traffic_on = 1'b0;
    idle(3);
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata[3] !== 1'b0) $fatal(1, "a saturated counter raised IRQ_STATUS again");

    // Reset in mid-traffic, then an access in the first cycle after it
    $display("tb_regs: presetn in mid-traffic");
    write_reg(ADDR_IRQ_ENABLE, 32'h3F);
    write_reg(ADDR_ENC_CTRL, 32'h1, 4'h1);
    write_reg(ADDR_SCALE, 32'h0B);
    write_reg(ADDR_COMMIT, 32'h1, 4'h1);
    traffic_on   = 1'b1;
    take_percent = 20;
    fork
      begin
        idle(37);
        in_reset_access = 1'b1;
        apply_reset(3);
      end
      begin
        for (int n = 0; n < 30; n++) write_reg(ADDR_WEIGHTS, $urandom, $urandom);
      end
    join
    in_reset_access = 1'b0;
    traffic_on = 1'b0;
    take_percent = 0;
    idle(3);
    check_all();

    // Half-iteration reports of every iteration index from zero counts
    $display("tb_regs: fail and veto counters of iterations 1 to 6");
    apply_reset(2);
    idle(2);
    pulse_half(4, 3, 5);
    pulse_half(5, 7, 11);
    pulse_half(4, 100, 0);
    pulse_half(3, 2, 9);
    pulse_half(5, 256, 256);
    pulse_half(0, 1, 1);
    pulse_half(1, 0, 4);
    pulse_half(2, 6, 0);
    idle(2);
    snapshot_now();
    expect_count(CNT_FAIL_ITER5, 103);
    expect_count(CNT_FAIL_ITER6, 263);
    expect_count(CNT_VETO_ITER5, 5);
    expect_count(CNT_VETO_ITER6, 267);
    expect_count(8, 1);
    expect_count(9, 0);
    expect_count(10, 6);
    expect_count(11, 2);
    expect_count(12, 1);
    expect_count(13, 4);
    expect_count(14, 0);
    expect_count(15, 9);
    expect_count(17, 0);
    check_all();
    for (int iter = 0; iter < ITERATIONS; iter++) begin
      hook_at_access(1'b0, EVENT_KINDS'(1 << EV_HALF));
      write_reg(ADDR_SNAPSHOT, 32'h1, 4'h1);
      check_all();
    end

    // Clear the saturation bit around the cycle a counter saturates
    $display("tb_regs: saturation beside an IRQ_STATUS clear");
    for (int gap = 0; gap < 6; gap++) begin
      apply_reset(2);
      idle(2);
      write_reg(ADDR_IRQ_ENABLE, 32'h8);
      deposit(0, COUNT_MAX - 48'd1, 1'b0);
      hook_at_access(1'b0, EVENT_KINDS'(1 << EV_FRAME_IN));
      write_reg(ADDR_THRESH, $urandom);
      idle(gap);
      write_reg(ADDR_IRQ_STATUS, 32'h8);
      idle(4);
      check_all();
    end

    // Access phase in the first cycle after release
    @(posedge clk);
    #2;
    presetn = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ADDR_IRQ_ENABLE;
    pwdata = 32'h5;
    pstrb = 4'hF;
    @(posedge clk);
    #2;
    presetn = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    ev_frame_in = 1'b1;
    #1;
    if (pready !== 1'b0) $fatal(1, "pready high in the first cycle after reset");
    @(negedge clk);
    ev_frame_in = 1'b0;
    #1;
    if (pready !== 1'b1) $fatal(1, "pready low in the second cycle after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    ev_frame_in = 1'b0;
    read_reg(ADDR_IRQ_ENABLE, rdata);
    if (rdata !== 32'h5) $fatal(1, "write in the first cycle after reset reads 0x%08h", rdata);
    snapshot_now();
    read_reg(ADDR_COUNTER_BASE, rdata);
    if (rdata !== 32'h1) $fatal(1, "event in the first cycle after reset counted %0d", rdata);

    // Setup phase in the first cycle after release
    apply_reset(2);
    write_reg(ADDR_CTRL, 32'h0000_0003);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== 32'h0000_0003) $fatal(1, "CTRL after reset write reads 0x%08h", rdata);
    apply_reset(2);
    read_reg(ADDR_CTRL, rdata);
    if (rdata !== RESET_CTRL) $fatal(1, "read in the first cycle after reset gave 0x%08h", rdata);
    check_all();

    $display("tb_regs: %0d writes, %0d reads checked, %0d cycles", writes_done, reads_checked,
             cycle);
    $display("PASS tb_regs");
    $finish;
  end

endmodule
