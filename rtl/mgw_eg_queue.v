// Egress frame queue

`include "mgw_defs.vh"

module mgw_eg_queue (
    input                     clk,
    input                     rst_n,
    input  [`MGW_STAMP_W-1:0] time_now,
    input                     store,
    input                     push,
    input                     push_due,
    input                     push_mode,
    input  [  `MGW_SET_W-1:0] push_set,
    input  [  `MGW_SEQ_W-1:0] push_seq,
    input  [`MGW_STAMP_W-1:0] push_stamp,
    input                     pop,
    output                    head_valid,
    output                    head_due,
    output [  `MGW_SET_W-1:0] head_set,
    output [  `MGW_SEQ_W-1:0] head_seq,
    output                    full
);

  localparam integer DEPTH = `MGW_SETS;
  localparam integer PTR_W = `MGW_SET_W;
  localparam integer RECORD_W = `MGW_SET_W + `MGW_SEQ_W;
  localparam integer LEAD_N = `MGW_EG_ROT_LAT;
  localparam integer START_N = `MGW_LAUNCH - LEAD_N;
  localparam integer START_6_N = `MGW_LAUNCH_6 - LEAD_N;
  localparam [`MGW_STAMP_W-1:0] START = START_N[`MGW_STAMP_W-1:0];
  localparam [`MGW_STAMP_W-1:0] START_6 = START_6_N[`MGW_STAMP_W-1:0];

  reg [RECORD_W-1:0] record_reg[0:DEPTH-1];
  reg [`MGW_STAMP_W-1:0] target_reg[0:DEPTH-1];
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] due_reg;
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;

  // Fall due at the first read of the frame, two cycles ahead of its launch
  // Both offsets are added and the mode selects the sum.
  wire [`MGW_STAMP_W-1:0] time_next = time_now + 1'b1;
  wire [`MGW_STAMP_W-1:0] target_4 = push_stamp + START;
  wire [`MGW_STAMP_W-1:0] target_6 = push_stamp + START_6;
  wire [`MGW_STAMP_W-1:0] push_target = push_mode ? target_6 : target_4;
  wire push_due_next = push_mode ? (time_next == target_6) : (time_next == target_4);
  wire [DEPTH-1:0] due_next;

  // Mark entries due from the next cycle
  // The flags are set a cycle ahead, so that the first read never waits on a stamp compare.
  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_due
      assign due_next[i] = due_reg[i] || (time_next == target_reg[i]);
    end
  endgenerate

  // Update pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      due_reg   <= {DEPTH{1'b0}};
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
    end else begin
      due_reg <= due_next & valid_reg;
      if (pop) begin
        valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
      if (push) begin
        valid_reg[tail_reg] <= 1'b1;
        due_reg[tail_reg] <= push_due || push_due_next;
        tail_reg <= tail_reg + 1'b1;
      end
    end
  end

  // Store the record
  // Every offered record is stored in the tail slot, also one that bypasses an empty queue,
  // because only push marks the slot valid. This keeps the start decision off the enables of
  // the record bits.
  always @(posedge clk) begin
    if (store) begin
      record_reg[tail_reg] <= {push_set, push_seq};
      target_reg[tail_reg] <= push_target;
    end
  end

  assign head_valid = valid_reg[head_reg];
  assign head_due = due_reg[head_reg];
  assign {head_set, head_seq} = record_reg[head_reg];
  assign full = valid_reg[tail_reg];

endmodule
