// APB register file
`include "mgw_defs.vh"

module mgw_regs #(
    parameter HARD = 0
) (
    input                                         clk,
    input                                         presetn,
    input                                         psel,
    input                                         penable,
    input                                         pwrite,
    input      [                            11:0] paddr,
    input      [                            31:0] pwdata,
    input      [                             3:0] pstrb,
    input      [                             2:0] pprot,
    output reg [                            31:0] prdata,
    output                                        pready,
    output                                        pslverr,
    output     [                  `MGW_CFG_W-1:0] cfg_next,
    input                                         cfg_take,
    input                                         commit_in,
    output                                        snapshot,
    input      [`MGW_COUNTERS*`MGW_COUNTER_W-1:0] snap_counters,
    input                                         ev_drop,
    input                                         ev_framing,
    input                                         ev_uncorr,
    input                                         ev_sat,
    input                                         ev_enc_framing,
    input                                         ev_chain_break,
    output                                        enc_stair,
    output                                        irq
);

  // Register addresses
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
  localparam [11:0] ADDR_ENC_CTRL = 12'h100;

  // Constant fields
  localparam [31:0] ID_VALUE = 32'h4D47_5746;
  localparam [15:0] VERSION = 16'h0003;
  localparam [4:0] LANES = 5'd16;

  // Field widths and limits
  localparam ITERS_W = 3;
  localparam WINDOW_W = 3;
  localparam IRQ_W = `MGW_IRQ_W;
  localparam COUNT_W = `MGW_COUNTER_W;
  localparam COUNTERS = `MGW_COUNTERS;
  localparam INDEX_W = 5;
  localparam [ITERS_W-1:0] ITERS_MIN = 3'd1;
  localparam [ITERS_W-1:0] ITERS_MAX = `MGW_ITERS_MAX;
  localparam [ITERS_W-1:0] ITERS_MAX_6 = `MGW_ITERS_MAX_6;
  localparam [WINDOW_W-1:0] WINDOW_MAX = `MGW_ITERS_MAX;
  localparam [WINDOW_W-1:0] WINDOW_MAX_6 = `MGW_ITERS_MAX_6;
  localparam KEEP_ONES = 3;
  localparam WEIGHTS = 4;
  localparam WEIGHT_W = `MGW_WEIGHT_W;
  localparam BYTE_W = 8;

  // IRQ bits
  localparam IRQ_DROP = 0;
  localparam IRQ_FRAMING = 1;
  localparam IRQ_UNCORR = 2;
  localparam IRQ_SAT = 3;
  localparam IRQ_ENC_FRAMING = 4;
  localparam IRQ_CHAIN_BREAK = 5;

  // Shadow and active configuration
  reg [`MGW_CFG_W-1:0] shadow_reg;
  reg [`MGW_CFG_W-1:0] shadow_next;
  reg [`MGW_CFG_W-1:0] active_reg;
  reg [`MGW_CFG_W-1:0] active_next;
  reg pending_reg;
  reg pending_next;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_status_next;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [IRQ_W-1:0] irq_enable_next;
  reg enc_stair_reg;
  reg enc_stair_next;

  wire [`MGW_CFG_W-1:0] reset_cfg;
  wire access;
  reg ready_reg;
  wire write_access;
  wire [11:0] counter_offset;
  wire counter_hit;
  wire [INDEX_W-1:0] counter_index;
  wire [COUNT_W-1:0] counter_value;

  // Pad the counters to every index the address can form, so no read runs past the end
  wire [(1<<INDEX_W)*COUNT_W-1:0] counter_words = {
    {((1 << INDEX_W) - COUNTERS) * COUNT_W{1'b0}}, snap_counters
  };
  reg [31:0] read_data;
  reg mapped;
  reg commit_write;
  reg irq_clear_write;
  reg [IRQ_W-1:0] irq_events;
  wire [`MGW_SCALE_W-1:0] scale_kept;
  wire [WEIGHTS*WEIGHT_W-1:0] weights_kept;

  // Clamp the iteration count to 1..4, or 1..6 with the six-iteration limit
  function [ITERS_W-1:0] clamp_iters;
    input [ITERS_W-1:0] value;
    input mode;
    reg [ITERS_W-1:0] limit;
    begin
      limit = mode ? ITERS_MAX_6 : ITERS_MAX;
      if (value < ITERS_MIN) clamp_iters = ITERS_MIN;
      else if (value > limit) clamp_iters = limit;
      else clamp_iters = value;
    end
  endfunction

  // Clamp the window to 0..4, or 0..6 with the six-iteration limit
  function [WINDOW_W-1:0] clamp_window;
    input [WINDOW_W-1:0] value;
    input mode;
    reg [WINDOW_W-1:0] limit;
    begin
      limit = mode ? WINDOW_MAX_6 : WINDOW_MAX;
      if (value > limit) clamp_window = limit;
      else clamp_window = value;
    end
  endfunction

  // Build the reset configuration
  assign reset_cfg[`MGW_CFG_ITERS] = `MGW_RST_ITERS;
  assign reset_cfg[`MGW_CFG_WINDOW] = `MGW_RST_WINDOW;
  assign reset_cfg[`MGW_CFG_ES] = `MGW_RST_ES;
  assign reset_cfg[`MGW_CFG_SCALE] = `MGW_RST_SCALE;
  assign reset_cfg[`MGW_CFG_W1] = `MGW_RST_W1;
  assign reset_cfg[`MGW_CFG_W2] = `MGW_RST_W2;
  assign reset_cfg[`MGW_CFG_W3] = `MGW_RST_W3;
  assign reset_cfg[`MGW_CFG_W4] = `MGW_RST_W4;
  assign reset_cfg[`MGW_CFG_T1] = `MGW_RST_T1;
  assign reset_cfg[`MGW_CFG_T2] = `MGW_RST_T2;
  assign reset_cfg[`MGW_CFG_T3] = `MGW_RST_T3;
  assign reset_cfg[`MGW_CFG_T4] = `MGW_RST_T4;
  assign reset_cfg[`MGW_CFG_MODE] = `MGW_RST_MODE;
  assign reset_cfg[`MGW_CFG_W5] = `MGW_RST_W5;
  assign reset_cfg[`MGW_CFG_W6] = `MGW_RST_W6;
  assign reset_cfg[`MGW_CFG_T5] = `MGW_RST_T5;
  assign reset_cfg[`MGW_CFG_T6] = `MGW_RST_T6;
  assign reset_cfg[`MGW_CFG_STAIR] = `MGW_RST_STAIR;

  // Keep the leading one bits of written scale and weights
  mgw_keep_ones #(
      .WIDTH(`MGW_SCALE_W),
      .ONES (KEEP_ONES)
  ) u_scale_ones (
      .value(pwdata[`MGW_SCALE_W-1:0]),
      .kept (scale_kept)
  );

  genvar weight;
  generate
    for (weight = 0; weight < WEIGHTS; weight = weight + 1) begin : g_weight
      mgw_keep_ones #(
          .WIDTH(WEIGHT_W),
          .ONES (KEEP_ONES)
      ) u_weight_ones (
          .value(pwdata[weight*BYTE_W+:WEIGHT_W]),
          .kept (weights_kept[weight*WEIGHT_W+:WEIGHT_W])
      );
    end
  endgenerate

  // Decode the access
  assign access = psel && penable && ready_reg;
  assign write_access = access && pwrite;

  // Locate the counter words
  assign counter_offset = paddr - ADDR_COUNTER_BASE;
  assign counter_hit = (counter_offset < COUNTERS * 8) && (counter_offset[1:0] == 2'd0);
  assign counter_index = counter_offset[INDEX_W+2:3];
  assign counter_value = counter_words[counter_index*COUNT_W+:COUNT_W];

  // Select the read word
  always @(*) begin
    read_data = 32'd0;
    mapped = 1'b1;
    case (paddr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_BUILD: begin
        read_data[0] = (HARD != 0);
        read_data[12:8] = LANES;
        read_data[31:16] = VERSION;
      end
      ADDR_CTRL: begin
        read_data[2:0] = shadow_reg[`MGW_CFG_ITERS];
        read_data[3]   = shadow_reg[`MGW_CFG_STAIR];
        read_data[6:4] = shadow_reg[`MGW_CFG_WINDOW];
        read_data[7]   = shadow_reg[`MGW_CFG_MODE];
        read_data[8]   = shadow_reg[`MGW_CFG_ES];
      end
      ADDR_SCALE: read_data[7:0] = shadow_reg[`MGW_CFG_SCALE];
      ADDR_WEIGHTS: begin
        read_data[4:0]   = shadow_reg[`MGW_CFG_W1];
        read_data[12:8]  = shadow_reg[`MGW_CFG_W2];
        read_data[20:16] = shadow_reg[`MGW_CFG_W3];
        read_data[28:24] = shadow_reg[`MGW_CFG_W4];
      end
      ADDR_THRESH: begin
        read_data[5:0]   = shadow_reg[`MGW_CFG_T1];
        read_data[13:8]  = shadow_reg[`MGW_CFG_T2];
        read_data[21:16] = shadow_reg[`MGW_CFG_T3];
        read_data[29:24] = shadow_reg[`MGW_CFG_T4];
      end
      ADDR_COMMIT: read_data[0] = pending_reg;
      ADDR_ITER56: begin
        read_data[4:0]   = shadow_reg[`MGW_CFG_W5];
        read_data[12:8]  = shadow_reg[`MGW_CFG_W6];
        read_data[21:16] = shadow_reg[`MGW_CFG_T5];
        read_data[29:24] = shadow_reg[`MGW_CFG_T6];
      end
      ADDR_ACT_CTRL: begin
        read_data[2:0] = active_reg[`MGW_CFG_ITERS];
        read_data[3]   = active_reg[`MGW_CFG_STAIR];
        read_data[6:4] = active_reg[`MGW_CFG_WINDOW];
        read_data[7]   = active_reg[`MGW_CFG_MODE];
        read_data[8]   = active_reg[`MGW_CFG_ES];
      end
      ADDR_ACT_SCALE: read_data[7:0] = active_reg[`MGW_CFG_SCALE];
      ADDR_ACT_WEIGHTS: begin
        read_data[4:0]   = active_reg[`MGW_CFG_W1];
        read_data[12:8]  = active_reg[`MGW_CFG_W2];
        read_data[20:16] = active_reg[`MGW_CFG_W3];
        read_data[28:24] = active_reg[`MGW_CFG_W4];
      end
      ADDR_ACT_THRESH: begin
        read_data[5:0]   = active_reg[`MGW_CFG_T1];
        read_data[13:8]  = active_reg[`MGW_CFG_T2];
        read_data[21:16] = active_reg[`MGW_CFG_T3];
        read_data[29:24] = active_reg[`MGW_CFG_T4];
      end
      ADDR_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      ADDR_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_reg;
      ADDR_SNAPSHOT: read_data = 32'd0;
      ADDR_ACT_ITER56: begin
        read_data[4:0]   = active_reg[`MGW_CFG_W5];
        read_data[12:8]  = active_reg[`MGW_CFG_W6];
        read_data[21:16] = active_reg[`MGW_CFG_T5];
        read_data[29:24] = active_reg[`MGW_CFG_T6];
      end
      ADDR_ENC_CTRL: read_data[0] = enc_stair_reg;
      default: begin
        if (counter_hit && counter_offset[2]) begin
          read_data[15:0] = counter_value[47:32];
        end else if (counter_hit) begin
          read_data = counter_value[31:0];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Drive the APB response
  always @(*) begin
    prdata = 32'd0;
    if (access && !pwrite) prdata = read_data;
  end

  // Hold transfers off until the first edge out of reset
  always @(posedge clk) begin
    if (!presetn) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  assign pready  = ready_reg;
  assign pslverr = access && !mapped;

  // Apply shadow writes
  always @(*) begin
    shadow_next = shadow_reg;
    commit_write = 1'b0;
    irq_clear_write = 1'b0;
    irq_enable_next = irq_enable_reg;
    enc_stair_next = enc_stair_reg;

    if (write_access) begin
      case (paddr)
        ADDR_CTRL: begin
          // Clear the six-iteration bit and keep the limit of 4 when the staircase bit is set
          if (pstrb[0]) begin
            shadow_next[`MGW_CFG_STAIR]  = pwdata[3];
            shadow_next[`MGW_CFG_MODE]   = pwdata[7] && !pwdata[3];
            shadow_next[`MGW_CFG_ITERS]  = clamp_iters(pwdata[2:0], pwdata[7] && !pwdata[3]);
            shadow_next[`MGW_CFG_WINDOW] = clamp_window(pwdata[6:4], pwdata[7] && !pwdata[3]);
          end
          if (pstrb[1]) shadow_next[`MGW_CFG_ES] = pwdata[8];
        end
        ADDR_SCALE: begin
          if (pstrb[0]) shadow_next[`MGW_CFG_SCALE] = scale_kept;
        end
        ADDR_WEIGHTS: begin
          if (pstrb[0]) shadow_next[`MGW_CFG_W1] = weights_kept[0*WEIGHT_W+:WEIGHT_W];
          if (pstrb[1]) shadow_next[`MGW_CFG_W2] = weights_kept[1*WEIGHT_W+:WEIGHT_W];
          if (pstrb[2]) shadow_next[`MGW_CFG_W3] = weights_kept[2*WEIGHT_W+:WEIGHT_W];
          if (pstrb[3]) shadow_next[`MGW_CFG_W4] = weights_kept[3*WEIGHT_W+:WEIGHT_W];
        end
        ADDR_THRESH: begin
          if (pstrb[0]) shadow_next[`MGW_CFG_T1] = pwdata[5:0];
          if (pstrb[1]) shadow_next[`MGW_CFG_T2] = pwdata[13:8];
          if (pstrb[2]) shadow_next[`MGW_CFG_T3] = pwdata[21:16];
          if (pstrb[3]) shadow_next[`MGW_CFG_T4] = pwdata[29:24];
        end
        ADDR_COMMIT: commit_write = pstrb[0] && pwdata[0];
        ADDR_ITER56: begin
          // Share the converters of w_1 and w_2, which sit in the same byte lanes
          if (pstrb[0]) shadow_next[`MGW_CFG_W5] = weights_kept[0*WEIGHT_W+:WEIGHT_W];
          if (pstrb[1]) shadow_next[`MGW_CFG_W6] = weights_kept[1*WEIGHT_W+:WEIGHT_W];
          if (pstrb[2]) shadow_next[`MGW_CFG_T5] = pwdata[21:16];
          if (pstrb[3]) shadow_next[`MGW_CFG_T6] = pwdata[29:24];
        end
        ADDR_IRQ_STATUS: irq_clear_write = pstrb[0];
        ADDR_IRQ_ENABLE: begin
          if (pstrb[0]) irq_enable_next = pwdata[IRQ_W-1:0];
        end
        ADDR_ENC_CTRL: begin
          if (pstrb[0]) enc_stair_next = pwdata[0];
        end
        default: ;
      endcase
    end
  end

  // Hand the pending set to the next start of frame
  assign cfg_next = pending_reg ? shadow_reg : active_reg;

  // Copy shadow to active on a taken commit
  always @(*) begin
    active_next  = active_reg;
    pending_next = pending_reg;
    if (cfg_take && pending_reg) begin
      active_next  = shadow_reg;
      pending_next = 1'b0;
    end
    if (commit_write || commit_in) pending_next = 1'b1;
  end

  // Collect interrupt events
  always @(*) begin
    irq_events = {IRQ_W{1'b0}};
    irq_events[IRQ_DROP] = ev_drop;
    irq_events[IRQ_FRAMING] = ev_framing;
    irq_events[IRQ_UNCORR] = ev_uncorr;
    irq_events[IRQ_SAT] = ev_sat;
    irq_events[IRQ_ENC_FRAMING] = ev_enc_framing;
    irq_events[IRQ_CHAIN_BREAK] = ev_chain_break;
  end

  // Clear written ones, then let events win
  always @(*) begin
    irq_status_next = irq_status_reg;
    if (irq_clear_write) irq_status_next = irq_status_next & ~pwdata[IRQ_W-1:0];
    irq_status_next = irq_status_next | irq_events;
  end

  assign irq = |(irq_status_reg & irq_enable_reg);
  assign enc_stair = enc_stair_reg;

  // Pulse a snapshot in the write cycle. It is not registered, so that a read right
  // after the write already sees the new snapshot.
  assign snapshot = write_access && (paddr == ADDR_SNAPSHOT) && pstrb[0] && pwdata[0];

  // Update state
  always @(posedge clk) begin
    if (!presetn) begin
      shadow_reg <= reset_cfg;
      active_reg <= reset_cfg;
      pending_reg <= 1'b0;
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      enc_stair_reg <= 1'b0;
    end else begin
      shadow_reg <= shadow_next;
      active_reg <= active_next;
      pending_reg <= pending_next;
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      enc_stair_reg <= enc_stair_next;
    end
  end

endmodule
