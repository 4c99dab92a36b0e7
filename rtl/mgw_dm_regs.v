// Demapper register file
`include "mgw_dm_defs.vh"

module mgw_dm_regs #(
    parameter HARD = 0
) (
    input                                clk,
    input                                presetn,
    input                                psel,
    input                                penable,
    input                                pwrite,
    input      [     `MGW_DM_ADDR_W-1:0] paddr,
    input      [                   31:0] pwdata,
    input      [                    3:0] pstrb,
    input      [                    2:0] pprot,
    output reg [                   31:0] prdata,
    output                               pready,
    output                               pslverr,
    output                               irq,
    input                                group_start,
    input                                group_resync,
    input                                group_discard,
    input      [`MGW_DM_SAT_COUNT_W-1:0] sat_count,
    output                               table_ready,
    output     [     `MGW_DM_MAGS_W-1:0] act_mag,
    output     [    `MGW_DM_PICKS_W-1:0] act_pick,
    output     [  `MGW_DM_PART_ES_W-1:0] act_part_energy,
    output     [    `MGW_DM_SHIFT_W-1:0] act_shift,
    output                               act_stair,
    output                               dec_commit
);

  // Register addresses
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_BUILD = 12'h004;
  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_COMMIT = 12'h00C;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam [11:0] ADDR_SNAPSHOT = 12'h018;
  localparam [6:0] PAGE_COUNTER = 7'h01;
  localparam [6:0] PAGE_MAG = 7'h02;
  localparam [3:0] PAGE_POINT = 4'h1;

  // Constant fields
  localparam [31:0] ID_VALUE = 32'h4D47_444D;
  localparam [15:0] VERSION = 16'h0002;

  // Field widths
  localparam DIMS = `MGW_DM_DIMS;
  localparam MAGS = `MGW_DM_MAGS;
  localparam MAG_W = `MGW_DM_MAG_W;
  localparam IDX_W = `MGW_DM_IDX_W;
  localparam POINTS = `MGW_DM_POINTS;
  localparam ENTRY_W = `MGW_DM_ENTRY_W;
  localparam FIELD_W = ENTRY_W / DIMS;
  localparam PICK_W = `MGW_DM_PICK_W;
  localparam ENERGY_W = `MGW_DM_ENERGY_W;
  localparam PART_E_W = `MGW_DM_PART_E_W;
  localparam CUT = `MGW_DM_CUT;
  localparam SHIFT_W = `MGW_DM_SHIFT_W;
  localparam IRQ_W = `MGW_DM_IRQ_W;
  localparam COUNTERS = `MGW_DM_COUNTERS;
  localparam COUNT_W = `MGW_DM_COUNTER_W;
  localparam AMOUNT_W = `MGW_DM_SAT_COUNT_W;
  localparam KEEP_ONES = `MGW_DM_KEEP_ONES;

  // IRQ bits
  localparam IRQ_RESYNC = 0;
  localparam IRQ_DISCARD = 1;
  localparam IRQ_LLR_SAT = 2;
  localparam IRQ_CNT_SAT = 3;
  localparam IRQ_COMMIT = 4;

  // Counter indexes
  localparam CNT_GROUPS = 0;
  localparam CNT_RESYNCS = 1;
  localparam CNT_DISCARDED = 2;
  localparam CNT_SAT_LLRS = 3;

  // Shadow and applied table
  reg  [   `MGW_DM_MAGS_W-1:0] mag_reg;
  reg  [    `MGW_DM_TAB_W-1:0] tab_reg;
  reg  [          SHIFT_W-1:0] shift_reg;
  reg  [   `MGW_DM_MAGS_W-1:0] act_mag_reg;
  reg  [    `MGW_DM_TAB_W-1:0] act_tab_reg;
  reg  [          SHIFT_W-1:0] act_shift_reg;
  reg                          stair_reg;
  reg                          act_stair_reg;
  wire [POINTS*DIMS*IDX_W-1:0] act_index;
  wire [  POINTS*ENERGY_W-1:0] act_energy;

  // Commit state
  reg                          pending_reg;
  reg                          system_reg;
  reg                          valid_reg;
  reg                          dec_commit_reg;
  reg                          pending_next;
  reg                          system_next;
  wire                         apply;

  // Interrupts
  reg  [            IRQ_W-1:0] irq_status_reg;
  reg  [            IRQ_W-1:0] irq_enable_reg;
  reg  [            IRQ_W-1:0] irq_status_next;
  reg  [            IRQ_W-1:0] irq_events;

  // Counters
  reg  [COUNTERS*AMOUNT_W-1:0] amount;
  wire                         sat_event;
  wire [ COUNTERS*COUNT_W-1:0] snap_counters;

  // APB decode
  reg                          ready_reg;
  wire                         access;
  wire                         write_access;
  wire                         counter_hit;
  wire                         mag_hit;
  wire                         point_hit;
  wire [                  1:0] counter_index;
  wire [                  1:0] mag_dim;
  wire [                  5:0] point_index;
  wire [          COUNT_W-1:0] counter_value;
  wire [          4*MAG_W-1:0] mag_word;
  reg  [                 31:0] read_data;
  reg  [                 31:0] fixed_data;
  reg  [                 31:0] mag_data;
  reg  [                 31:0] point_data;
  reg  [                 31:0] counter_data;
  reg                          fixed_hit;
  reg                          mapped;
  wire                         commit_write;
  wire                         irq_clear_write;
  wire                         snapshot_write;

  // Decode the access
  assign access = psel && penable && ready_reg;
  assign write_access = access && pwrite;

  // Locate the counter, magnitude and point words
  assign counter_hit = (paddr[11:5] == PAGE_COUNTER) && (paddr[1:0] == 2'd0);
  assign mag_hit = (paddr[11:5] == PAGE_MAG) && (paddr[1:0] == 2'd0);
  assign point_hit = (paddr[11:8] == PAGE_POINT) && (paddr[1:0] == 2'd0);
  assign counter_index = paddr[4:3];
  assign mag_dim = paddr[4:3];
  assign point_index = paddr[7:2];
  assign counter_value = snap_counters[counter_index*COUNT_W+:COUNT_W];
  assign mag_word = mag_reg[(2*mag_dim+paddr[2])*4*MAG_W+:4*MAG_W];

  // Select the read word
  // The pages are decoded side by side and ORed, so that paddr reaches prdata through one
  // level of selection.
  always @(*) begin
    fixed_data = 32'd0;
    fixed_hit  = 1'b1;
    case (paddr)
      ADDR_ID: fixed_data = ID_VALUE;
      ADDR_BUILD: begin
        fixed_data[0] = (HARD != 0);
        fixed_data[31:16] = VERSION;
      end
      ADDR_CTRL: begin
        fixed_data[SHIFT_W-1:0] = shift_reg;
        fixed_data[`MGW_DM_CTRL_STAIR] = stair_reg;
      end
      ADDR_COMMIT: begin
        fixed_data[0] = pending_reg;
        fixed_data[1] = system_reg;
        fixed_data[2] = valid_reg;
      end
      ADDR_IRQ_STATUS: fixed_data[IRQ_W-1:0] = irq_status_reg;
      ADDR_IRQ_ENABLE: fixed_data[IRQ_W-1:0] = irq_enable_reg;
      ADDR_SNAPSHOT: fixed_data = 32'd0;
      default: fixed_hit = 1'b0;
    endcase
  end

  always @(*) begin
    mag_data = 32'd0;
    mag_data[5:0] = mag_word[0*MAG_W+:MAG_W];
    mag_data[13:8] = mag_word[1*MAG_W+:MAG_W];
    mag_data[21:16] = mag_word[2*MAG_W+:MAG_W];
    mag_data[29:24] = mag_word[3*MAG_W+:MAG_W];
    point_data = 32'd0;
    point_data[ENTRY_W-1:0] = tab_reg[point_index*ENTRY_W+:ENTRY_W];
    counter_data = paddr[2] ? {16'd0, counter_value[47:32]} : counter_value[31:0];
    read_data = fixed_data | ({32{counter_hit}} & counter_data) | ({32{mag_hit}} & mag_data)
        | ({32{point_hit}} & point_data);
    mapped = fixed_hit || counter_hit || mag_hit || point_hit;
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

  assign pready = ready_reg;
  assign pslverr = access && !mapped;

  // Decode the control writes
  assign commit_write = write_access && (paddr == ADDR_COMMIT) && pstrb[0] && (pwdata[0] || pwdata[1]);
  assign irq_clear_write = write_access && (paddr == ADDR_IRQ_STATUS) && pstrb[0];
  assign snapshot_write = write_access && (paddr == ADDR_SNAPSHOT) && pstrb[0] && pwdata[0];

  // Write the output shift, the framing and the interrupt enables
  always @(posedge clk) begin
    if (!presetn) begin
      shift_reg <= {SHIFT_W{1'b0}};
      stair_reg <= 1'b0;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else if (write_access && pstrb[0]) begin
      if (paddr == ADDR_CTRL) begin
        shift_reg <= pwdata[SHIFT_W-1:0];
        stair_reg <= pwdata[`MGW_DM_CTRL_STAIR];
      end
      if (paddr == ADDR_IRQ_ENABLE) irq_enable_reg <= pwdata[IRQ_W-1:0];
    end
  end

  // Write the shadow magnitudes, one byte lane each
  genvar mag_index;
  generate
    for (mag_index = 0; mag_index < DIMS * MAGS; mag_index = mag_index + 1) begin : g_mag
      localparam integer WORD = mag_index / 4;
      localparam integer LANE = mag_index % 4;
      wire hit = write_access && mag_hit && ({mag_dim, paddr[2]} == WORD[2:0]) && pstrb[LANE];
      wire [MAG_W-1:0] kept;

      // Keep the three leading one bits
      mgw_keep_ones #(
          .WIDTH(MAG_W),
          .ONES (KEEP_ONES)
      ) u_keep (
          .value(pwdata[8*LANE+:MAG_W]),
          .kept (kept)
      );

      always @(posedge clk) begin
        if (!presetn) begin
          mag_reg[mag_index*MAG_W+:MAG_W] <= {MAG_W{1'b0}};
        end else if (hit) begin
          mag_reg[mag_index*MAG_W+:MAG_W] <= kept;
        end
      end
    end
  endgenerate

  // Write the shadow points, two byte lanes each
  genvar point;
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_point
      wire hit = write_access && point_hit && (point_index == point);

      always @(posedge clk) begin
        if (!presetn) begin
          tab_reg[point*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        end else if (hit) begin
          if (pstrb[0]) tab_reg[point*ENTRY_W+:8] <= pwdata[7:0];
          if (pstrb[1]) tab_reg[point*ENTRY_W+8+:8] <= pwdata[15:8];
        end
      end
    end
  endgenerate

  // Apply a pending commit at a group start. A commit written in the same cycle stays pending.
  assign apply = group_start && pending_reg && presetn;

  always @(*) begin
    pending_next = pending_reg;
    system_next  = system_reg;
    if (apply) begin
      pending_next = 1'b0;
      system_next  = 1'b0;
    end
    if (commit_write) begin
      pending_next = 1'b1;
      if (pwdata[1]) system_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!presetn) begin
      pending_reg <= 1'b0;
      system_reg <= 1'b0;
      valid_reg <= 1'b0;
      dec_commit_reg <= 1'b0;
    end else begin
      pending_reg <= pending_next;
      system_reg <= system_next;
      valid_reg <= valid_reg || apply;
      dec_commit_reg <= apply && system_reg;
    end
  end

  // Copy the shadow table on an applied commit
  // The copy has no reset, because the datapath may still be taking it for the group in flight
  // while presetn is asserted.
  always @(posedge clk) begin
    if (apply) begin
      act_mag_reg   <= mag_reg;
      act_tab_reg   <= tab_reg;
      act_shift_reg <= shift_reg;
      act_stair_reg <= stair_reg;
    end
  end

  // Gather the magnitude indexes of the applied points
  genvar entry;
  genvar dim;
  generate
    for (entry = 0; entry < POINTS; entry = entry + 1) begin : g_index
      for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_dim
        assign act_index[(entry*DIMS+dim)*IDX_W+:IDX_W] = act_tab_reg[entry*ENTRY_W+4*dim+:IDX_W];
      end
    end
  endgenerate

  // Square the magnitudes as they are applied and sum them for each point
  mgw_dm_energy u_energy (
      .clk       (clk),
      .apply     (apply),
      .mag       (mag_reg),
      .act_index (act_index),
      .act_energy(act_energy)
  );

  // Decode the applied table into picks and cut the energies to the metric's scale
  // Decoding once here lets all 24 table copies hold ready selects for their units.
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_pick
      // The energy bits below the metric's scale are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENERGY_W-1:0] energy = act_energy[point*ENERGY_W+:ENERGY_W];
      /* verilator lint_on UNUSEDSIGNAL */

      for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_dim
        wire [IDX_W-1:0] index = act_tab_reg[point*ENTRY_W+FIELD_W*dim+:IDX_W];
        wire sign = act_tab_reg[point*ENTRY_W+FIELD_W*dim+IDX_W];

        assign act_pick[(point*DIMS+dim)*PICK_W+:PICK_W] = {
          sign, {{(MAGS - 1) {1'b0}}, 1'b1} << index
        };
      end

      assign act_part_energy[point*PART_E_W+:PART_E_W] = energy[CUT+1+:PART_E_W];
    end
  endgenerate

  assign act_mag = act_mag_reg;
  assign act_shift = act_shift_reg;
  assign act_stair = act_stair_reg;
  assign dec_commit = dec_commit_reg;

  // Report the table of the edge before a reset
  // A group that starts at the edge that first samples presetn low keeps an applied table, but a
  // commit still pending there is cleared, not applied. Later starts find no valid table.
  assign table_ready = valid_reg || (pending_reg && presetn);

  // Route events to counter increments
  always @(*) begin
    amount = {COUNTERS * AMOUNT_W{1'b0}};
    amount[CNT_GROUPS*AMOUNT_W] = group_start && !group_discard;
    amount[CNT_RESYNCS*AMOUNT_W] = group_start && group_resync;
    amount[CNT_DISCARDED*AMOUNT_W] = group_start && group_discard;
    amount[CNT_SAT_LLRS*AMOUNT_W+:AMOUNT_W] = sat_count;
  end

  // Count events and take snapshots
  mgw_sat_counters #(
      .COUNTERS(COUNTERS),
      .COUNT_W (COUNT_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_counters (
      .clk          (clk),
      .rst_n        (presetn),
      .amount       (amount),
      .snapshot     (snapshot_write),
      .snap_counters(snap_counters),
      .sat_event    (sat_event)
  );

  // Collect interrupt events
  always @(*) begin
    irq_events = {IRQ_W{1'b0}};
    irq_events[IRQ_RESYNC] = group_start && group_resync;
    irq_events[IRQ_DISCARD] = group_start && group_discard;
    irq_events[IRQ_LLR_SAT] = |sat_count;
    irq_events[IRQ_CNT_SAT] = sat_event;
    irq_events[IRQ_COMMIT] = apply;
  end

  // Clear written ones, then let events win
  always @(*) begin
    irq_status_next = irq_status_reg;
    if (irq_clear_write) irq_status_next = irq_status_next & ~pwdata[IRQ_W-1:0];
    irq_status_next = irq_status_next | irq_events;
  end

  always @(posedge clk) begin
    if (!presetn) begin
      irq_status_reg <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

endmodule
