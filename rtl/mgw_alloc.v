// Frame set allocator

`include "mgw_defs.vh"

module mgw_alloc (
    input                   clk,
    input                   rst_n,
    input                   fill_start,
    input                   fill_abort,
    output [`MGW_SET_W-1:0] fill_set,
    output                  fill_free,
    input                   dec_start,
    input  [`MGW_SET_W-1:0] dec_start_set,
    input                   dec_drop,
    input  [`MGW_SET_W-1:0] dec_drop_set,
    input                   eg_launch,
    input  [`MGW_SET_W-1:0] eg_launch_set,
    input                   eg_drain,
    input  [`MGW_SET_W-1:0] eg_drain_set,
    output [ `MGW_SETS-1:0] st_busy
);

  reg [`MGW_SET_W-1:0] fill_ptr_reg;
  reg [`MGW_SET_W-1:0] fill_ptr_next;
  reg [`MGW_SETS-1:0] occupied_reg;
  reg [`MGW_SETS-1:0] occupied_next;
  reg [`MGW_SETS-1:0] st_busy_reg;
  reg [`MGW_SETS-1:0] st_busy_next;
  reg fill_free_reg;
  reg [`MGW_SET_W-1:0] abort_set;

  // Apply the events of one cycle
  // An abort is applied before a start in the same cycle, so a start of frame that cuts the
  // previous frame short reuses that frame's set.
  always @* begin
    fill_ptr_next = fill_ptr_reg;
    occupied_next = occupied_reg;
    st_busy_next  = st_busy_reg;
    abort_set     = fill_ptr_reg - 1'b1;

    if (dec_drop) begin
      occupied_next[dec_drop_set] = 1'b0;
    end
    if (eg_launch) begin
      occupied_next[eg_launch_set] = 1'b0;
    end

    if (fill_abort) begin
      occupied_next[abort_set] = 1'b0;
      fill_ptr_next = abort_set;
    end
    if (fill_start) begin
      occupied_next[fill_ptr_next] = 1'b1;
      fill_ptr_next = fill_ptr_next + 1'b1;
    end

    if (eg_drain) begin
      st_busy_next[eg_drain_set] = 1'b0;
    end
    if (dec_start) begin
      st_busy_next[dec_start_set] = 1'b1;
    end
  end

  // Update state
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr_reg  <= {`MGW_SET_W{1'b0}};
      occupied_reg  <= {`MGW_SETS{1'b0}};
      st_busy_reg   <= {`MGW_SETS{1'b0}};
      fill_free_reg <= 1'b1;
    end else begin
      fill_ptr_reg  <= fill_ptr_next;
      occupied_reg  <= occupied_next;
      st_busy_reg   <= st_busy_next;
      fill_free_reg <= !occupied_next[fill_ptr_next];
    end
  end

  assign fill_set  = fill_ptr_reg;
  assign fill_free = fill_free_reg;
  assign st_busy   = st_busy_reg;

endmodule
