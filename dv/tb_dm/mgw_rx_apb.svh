// APB master of the system tests

class mgw_rx_apb extends mgw_dm_apb;

  function new(virtual mgw_dm_tb_if vif);
    super.new(vif);
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // Write and require an error-free response
  task write_ok(bit [12:0] address, bit [31:0] data);
    write(address, data);
    if (last_error) $fatal(1, "apb: write of 0x%08h to 0x%04h raised pslverr", data, address);
  endtask

  task read_expect(bit [12:0] address, bit [31:0] expected, string what);
    bit [31:0] data;
    read(address, data);
    if (last_error) $fatal(1, "apb: read of %s at 0x%04h raised pslverr", what, address);
    if (data !== expected)
      $fatal(1, "apb: %s at 0x%04h reads 0x%08h, expected 0x%08h", what, address, data, expected);
  endtask

  // Snapshot and read counters of either window
  task read_counters(bit demapper, output longint unsigned counters[`MGW_COUNTERS]);
    bit [31:0]  low;
    bit [31:0]  high;
    bit [12:0]  base = demapper ? 13'h1020 : 13'h0040;
    int         count = demapper ? `MGW_DM_COUNTERS : `MGW_COUNTERS;
    write_ok(demapper ? 13'h1018 : 13'h0038, 32'd1);
    counters = '{default: 0};
    for (int i = 0; i < count; i++) begin
      read(base + 13'(8 * i), low);
      read(base + 13'(8 * i + 4), high);
      counters[i] = {high[15:0], low};
    end
  endtask
endclass
